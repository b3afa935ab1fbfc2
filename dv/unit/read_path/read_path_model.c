/* Reference model of one direction of the read path, checked cycle by cycle */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "read_path.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Cycles of slack where the outcome depends on which of two nearby events the unit saw
   first (a completion and a timeout, containment or a reset). Either order is accepted. */
#define RACE 24
#define EVENT_DEADLINE 64
#define ABORT_DEADLINE 16
#define RELEASE_LATENCY 32
#define OFFER_SLACK 8
#define BUSY_RISE 2
#define BUSY_FALL 32
#define TIMEOUT_LATE 64
#define MAX_ERRORS 40

#define READS 1024
#define PIECES 4096
#define CPLS 4096
#define MAX_FAILURES 8

enum { P_LIVE, P_COMPLETE, P_STATUS, P_TIMED_OUT, P_KILLED };
enum { F_STATUS, F_TIMEOUT, F_CONTAIN, F_YRESET, F_BME };
enum { EV_NONE = 1, EV_UNEXPECTED = 2, EV_POISONED = 4 };

typedef struct {
  long long cycle;
  int status;
  int bridge;
  int kind;
} failure_t;

typedef struct {
  long long id;
  int used;
  uint64_t addr;
  int length;
  int first_be, last_be, rid, tag, tc, attr, window, epoch;
  long long stamp;
  long long push_cycle;
  int xgen;
  uint64_t start, end, dw_end;
  int total;
  uint64_t next_issue;
  int issued_all;
  int split_done;
  long long first_piece;
  int pieces;
  int pieces_done;
  long long all_got_cycle;
  int discarded;
  long long discard_cycle;
  failure_t failures[MAX_FAILURES];
  int nfailures;
  int returned;
  long long first_stamp;
  int final_accepted;
  long long final_cycle;
  int closed;
  int release_possible;
  int released;
  uint32_t data[1024];
  long long got[1024];
  unsigned char poison[1024];
  long long dw_stamp[1024];
} read_t;

typedef struct {
  long long id;
  long long read_id;
  uint64_t addr;
  int length, first_be, last_be, tag, tc, attr, epoch;
  uint64_t first_byte, end_byte, next_byte;
  int left;
  int granules;
  int state;
  int lenient;
  int overdue_reported;
  long long issue_cycle, first_offer, done_cycle;
  long long completing_cpl;
  int timeout_us;
  uint32_t header[4];
} piece_t;

typedef struct {
  long long id;
  long long cycle;
  uint32_t header[4];
  long long piece;
  int mask;
  int base_mask;
  int epoch_any;
  int epoch;
  long long finalize;
  int matched;
  long long read_id;
  int dw_lo, dw_hi;
} cpl_t;

typedef struct {
  uint32_t header[4];
  int epoch;
  int optional;
  long long deadline;
} abort_t;

typedef struct {
  int row;
  uint32_t dw[16];
  unsigned lanes;
} rowcheck_t;

typedef struct {
  long long read_id;
  int final;
  int has_data;
} sendq_t;

static sendq_t make_send(long long read_id, int final, int has_data) {
  sendq_t s;
  s.read_id = read_id;
  s.final = final;
  s.has_data = has_data;
  return s;
}

static read_t reads[READS];
static piece_t pieces[PIECES];
static cpl_t cpls[CPLS];

static long long read_next, read_head, split_head;
static long long piece_next, piece_low;
static long long cpl_next, cpl_head;
static long long tag_owner[256];
static long long tag_quarantine[256];

/* What the model knows of each tag's place in the unit's pool, for the rule that an issue
   under Extended Tag Field Enable takes a long tag when one is free. A tag is certainly
   free when it was never issued since the global reset, when a completion freed it a while
   ago, or when its quarantine ended long enough ago for every release to have happened. */
enum { T_FRESH, T_LIVE, T_FREED, T_QUARANTINED, T_UNSURE };
#define FREE_SETTLE 64
static int tag_state[256];
static long long tag_freed_at[256];
static int long_due;
static int ext_low_seen;
static long long last_flush = -1000000;

static uint32_t seen_cpl[64][4];
static int seen_cpl_type[64], seen_cpl_reason[64], seen_cpl_epoch[64];
static int seen_cpl_count;

static abort_t aborts[256];
static int abort_head, abort_count;

static rowcheck_t rowq[4096];
static int rowq_head, rowq_count;
static rowcheck_t row_pending;
static int row_pending_valid;

static sendq_t sendq[1024];
static int sendq_head, sendq_count;

/* History of the configuration inputs, one entry per cycle */
static unsigned char *hist_mrrs, *hist_bme, *hist_mps, *hist_contain, *hist_ext;
static long long hist_size;

static long long cycle_now;
static int trace;
static long long max_timeout_late = -1000000;
static long long errors;
static int xgen;
static long long contain_cycle = -1000000;
static long long gen_possible, gen_released;
static long long sure_cycles[8192];
static int sure_head, sure_count, sure_reported;
static long long fwd_arrival_abs, fwd_retire_abs, ret_arrival_abs, ret_retire_abs;
static int last_fwd_arrival, last_fwd_retire, last_ret_arrival, last_ret_retire;
static long long last_tick = -1, tick_period = 64;
static int last_in[IN_COUNT], last_out[OUT_COUNT];
static int last_valid;
static int live_now, granules_now, max_live, max_granules;
static long long busy_last_maybe[2];
static int beat_dws[1200];
static int beat_count;
static int tlp_dws[8][1200];
static int tlp_len[8];
static long long tlp_start[8];
static long long beat_start;
static int tlp_head, tlp_count;

/* Counts for the summary */
static long long n_reads, n_pieces, n_cpls, n_accepted, n_unexpected, n_poisoned, n_timeouts;
static long long n_rcpl, n_rcpl_status, n_aborts, n_releases, n_rows, n_orphan_cpls;
static long long counts[COUNT_KINDS];
static unsigned char tag_timed_out[256];

void model_fail(long long cycle, const char *format, ...) {
  va_list args;
  errors++;
  if (errors > MAX_ERRORS) return;
  printf("ERROR cycle %lld: ", cycle);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

/* Shared helpers */
uint32_t rp_hash(uint32_t a, uint32_t b) {
  uint32_t h = a * 0x9E3779B1u ^ (b + 0x7F4A7C15u) * 0x85EBCA77u;
  h ^= h >> 15;
  h *= 0x2C1B3C6Du;
  h ^= h >> 12;
  return h;
}

int rp_first_offset(int first_be) {
  if (first_be & 1) return 0;
  if (first_be & 2) return 1;
  if (first_be & 4) return 2;
  if (first_be & 8) return 3;
  return 0;
}

/* Byte count of a memory read, PCI Express Base Specification section 2.2.9 */
int rp_byte_count(int length, int first_be, int last_be) {
  if (length == 0) length = 1024;
  if (length == 1) {
    int low, high;
    if (first_be == 0) return 1;
    low = rp_first_offset(first_be);
    high = (first_be & 8) ? 3 : (first_be & 4) ? 2 : (first_be & 2) ? 1 : 0;
    return high - low + 1;
  }
  {
    int trail = (last_be & 8) ? 0 : (last_be & 4) ? 1 : (last_be & 2) ? 2 : 3;
    return length * 4 - rp_first_offset(first_be) - trail;
  }
}

int rp_mrrs_bytes(int code) { return 128 << (code > 5 ? 5 : code); }
int rp_mps_bytes(int code) { return code == 0 ? 128 : 256; }

static read_t *read_of(long long id) {
  if (id < 0 || id >= read_next) return NULL;
  read_t *r = &reads[id % READS];
  return (r->used && r->id == id) ? r : NULL;
}

static piece_t *piece_of(long long id) {
  if (id < 0 || id >= piece_next) return NULL;
  piece_t *p = &pieces[id % PIECES];
  return p->id == id ? p : NULL;
}

static long long unwrap(long long abs_value, int old_low, int new_low) {
  return abs_value + ((new_low - old_low) & 0xFF);
}

/* A stamp is allowed once the retire count has reached it */
static int stamp_allowed(long long stamp, long long retire) { return retire >= stamp; }

static void hist_grow(long long cycle) {
  if (cycle < hist_size) return;
  long long size = hist_size ? hist_size : 65536;
  while (size <= cycle) size *= 2;
  hist_mrrs = (unsigned char *)realloc(hist_mrrs, (size_t)size);
  hist_bme = (unsigned char *)realloc(hist_bme, (size_t)size);
  hist_mps = (unsigned char *)realloc(hist_mps, (size_t)size);
  hist_contain = (unsigned char *)realloc(hist_contain, (size_t)size);
  hist_ext = (unsigned char *)realloc(hist_ext, (size_t)size);
  memset(hist_mrrs + hist_size, 0, size - hist_size);
  memset(hist_bme + hist_size, 0, size - hist_size);
  memset(hist_mps + hist_size, 0, size - hist_size);
  memset(hist_contain + hist_size, 0, size - hist_size);
  memset(hist_ext + hist_size, 0, size - hist_size);
  hist_size = size;
}

static int read_has_failure(const read_t *r) { return r->nfailures > 0; }

static long long first_failure(const read_t *r) {
  long long first = -1;
  for (int i = 0; i < r->nfailures; i++)
    if (first < 0 || r->failures[i].cycle < first) first = r->failures[i].cycle;
  return first;
}

static long long first_definite(const read_t *r) {
  long long first = -1;
  for (int i = 0; i < r->nfailures; i++)
    if (r->failures[i].kind != F_BME && (first < 0 || r->failures[i].cycle < first))
      first = r->failures[i].cycle;
  return first;
}

/* Last cycle in which data of the read may arrive and still be returned, or -1 while the
   read has not certainly ended. A completer's status commits in record order, so data
   recorded after it is never returned. Containment and a reset of Y still take the
   completions already in intake. */
static long long prefix_limit(const read_t *r) {
  long long limit = -1;
  for (int i = 0; i < r->nfailures; i++) {
    const failure_t *f = &r->failures[i];
    long long at = f->cycle;
    if (f->kind == F_BME) continue;
    if (f->kind == F_CONTAIN || f->kind == F_YRESET) at += RACE;
    if (limit < 0 || at < limit) limit = at;
  }
  return limit;
}

static void add_failure(read_t *r, long long cycle, int status, int bridge, int kind) {
  if (!r || r->discarded || r->final_accepted) return;
  for (int i = 0; i < r->nfailures; i++)
    if (r->failures[i].kind == kind && kind != F_STATUS && kind != F_TIMEOUT) return;
  if (r->nfailures == MAX_FAILURES) return;
  r->failures[r->nfailures].cycle = cycle;
  r->failures[r->nfailures].status = status;
  r->failures[r->nfailures].bridge = bridge;
  r->failures[r->nfailures].kind = kind;
  r->nfailures++;
  if (!r->release_possible) {
    r->release_possible = 1;
    if (r->xgen == xgen) gen_possible++;
  }
}

/* A tag goes to quarantine, from a timeout or a flush */
static void quarantine_tag(int tag, long long until) {
  if (until > tag_quarantine[tag]) tag_quarantine[tag] = until;
  tag_state[tag] = T_QUARANTINED;
}

/* Piece ends its life with the tag either free at once or quarantined */
static void piece_retire_tag(piece_t *p, long long quarantine_until) {
  if (tag_owner[p->tag] == p->id) tag_owner[p->tag] = -1;
  if (quarantine_until > 0) {
    quarantine_tag(p->tag, quarantine_until);
  } else if (tag_state[p->tag] == T_LIVE) {
    tag_state[p->tag] = T_FREED;
    tag_freed_at[p->tag] = cycle_now;
  }
}

/* A long tag, other than the one just issued, that the pool certainly holds free */
static int long_free_certain(long long cycle, int exclude) {
  long long settle = 2 * tick_period + 2 * TAGS + FREE_SETTLE;
  for (int t = SHORT_TAGS; t < TAGS; t++) {
    if (t == exclude || tag_owner[t] >= 0) continue;
    if (tag_state[t] == T_FRESH) return 1;
    if (tag_state[t] == T_FREED && cycle - tag_freed_at[t] >= FREE_SETTLE) return 1;
    if (tag_state[t] == T_QUARANTINED && cycle >= tag_quarantine[t] + settle) return 1;
  }
  return 0;
}

static long long quarantine_end(long long from, int timeout_us) {
  return from + (long long)(timeout_us - 1) * tick_period - 16;
}

static int read_orphan_at(const read_t *r, long long cycle) {
  if (!r || r->discarded) return 1;
  long long first = first_definite(r);
  return first >= 0 && first < cycle;
}

/* Expected data completion events */
static cpl_t *new_cpl(long long cycle, const uint32_t *header) {
  cpl_t *c = &cpls[cpl_next % CPLS];
  memset(c, 0, sizeof(*c));
  c->id = cpl_next++;
  c->cycle = cycle;
  memcpy(c->header, header, sizeof(c->header));
  c->piece = -1;
  c->read_id = -1;
  c->finalize = cycle + RACE;
  if (cpl_next - cpl_head > CPLS) model_fail(cycle, "model: completion ring overflow");
  return c;
}

/* Reset of everything */
static void model_global_reset(void) {
  for (int t = 0; t < 256; t++) {
    tag_owner[t] = -1;
    tag_quarantine[t] = 0;
    tag_state[t] = T_FRESH;
  }
  long_due = 0;
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (r) r->used = 0;
  }
  read_head = split_head = read_next;
  cpl_head = cpl_next;
  seen_cpl_count = 0;
  abort_head = abort_count = 0;
  rowq_head = rowq_count = 0;
  row_pending_valid = 0;
  sendq_head = sendq_count = 0;
  for (long long id = piece_low; id < piece_next; id++) {
    piece_t *p = piece_of(id);
    if (p) p->state = P_KILLED, p->lenient = 1;
  }
  xgen++;
  gen_possible = gen_released = 0;
  sure_head = sure_count = sure_reported = 0;
  beat_count = 0;
  tlp_head = tlp_count = 0;
  busy_last_maybe[0] = busy_last_maybe[1] = -1000000;
}

/* X's reset: reads are discarded, their pieces turn into orphans */
static void model_x_reset(long long cycle) {
  /* A poisoned completion still in intake may find its piece an orphan */
  for (long long id = cpl_head; id < cpl_next; id++) {
    cpl_t *c = &cpls[id % CPLS];
    if (c->cycle >= cycle - RACE && (c->mask & EV_POISONED)) c->mask |= EV_NONE;
  }
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (!r || r->discarded || r->closed) continue;
    r->discarded = 1;
    r->discard_cycle = cycle;
  }
  xgen++;
  gen_possible = gen_released = 0;
  sure_head = sure_count = sure_reported = 0;
  rowq_head = rowq_count = 0;
  row_pending_valid = 0;
  sendq_head = sendq_count = 0;
  for (int i = 0; i < abort_count; i++) aborts[(abort_head + i) % 256].optional = 1;
}

/* Y's reset or containment: queued reads and live pieces end with CA from the bridge */
static void model_end_all(long long cycle, int kind) {
  /* A tag freed just before may have been flushed into quarantine instead */
  for (int t = 0; t < TAGS; t++)
    if (tag_state[t] == T_FREED && tag_freed_at[t] >= cycle - 2 * RACE) tag_state[t] = T_UNSURE;
  last_flush = cycle;
  /* Completions still in the intake pipeline may be dropped, or lost with the parser */
  for (long long id = cpl_head; id < cpl_next; id++) {
    cpl_t *c = &cpls[id % CPLS];
    if (c->cycle < cycle - RACE) continue;
    if (c->piece >= 0) {
      piece_t *p = piece_of(c->piece);
      c->mask |= EV_UNEXPECTED | EV_NONE;
      if (p && p->completing_cpl == c->id)
        add_failure(read_of(p->read_id), cycle, ST_CA, 1, kind);
    }
    if (kind == F_YRESET) c->mask |= EV_NONE;
  }
  for (long long id = piece_low; id < piece_next; id++) {
    piece_t *p = piece_of(id);
    if (!p || p->state != P_LIVE) continue;
    p->state = P_KILLED;
    p->done_cycle = cycle;
    piece_retire_tag(p, quarantine_end(cycle, p->timeout_us));
    add_failure(read_of(p->read_id), cycle, ST_CA, 1, kind);
  }
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (!r || r->discarded || r->final_accepted) continue;
    if (!r->issued_all) add_failure(r, cycle, ST_CA, 1, kind);
  }
}

/* Pieces */
static void check_piece(long long cycle, const int *in, const int *out, long long first_offer) {
  uint64_t addr = ((uint64_t)(uint32_t)out[OUT_PIECE_ADDR_HI] << 32) |
                  (uint32_t)out[OUT_PIECE_ADDR_LO];
  int length = out[OUT_PIECE_LENGTH] & 0x3FF;
  int dws = length ? length : 1024;
  int first_be = out[OUT_PIECE_FIRST_BE] & 15, last_be = out[OUT_PIECE_LAST_BE] & 15;
  int tag = out[OUT_PIECE_TAG] & 0xFF;
  read_t *r = NULL;
  long long id;

  n_pieces++;
  if (trace)
    printf("trace %lld: piece %llx length %d be %x/%x tag %d offered %lld\n", cycle,
           (unsigned long long)addr, dws, first_be, last_be, tag, first_offer);

  /* The piece belongs to the oldest read still being split; reads before it must
     have been ended by the splitter or discarded */
  for (id = split_head; id < read_next; id++) {
    read_t *c = read_of(id);
    if (!c || c->split_done) continue;
    if (c->next_issue == addr && c->tc == (out[OUT_PIECE_TC] & 7) &&
        c->attr == (out[OUT_PIECE_ATTR] & 7) &&
        (!c->discarded || cycle <= c->discard_cycle + 1)) {
      r = c;
      break;
    }
  }
  if (!r) {
    model_fail(cycle, "piece at %llx (%d DWs, tag %d) belongs to no read being split", addr, dws,
               tag);
    return;
  }
  for (long long skip = split_head; skip < r->id; skip++) {
    read_t *c = read_of(skip);
    if (!c || c->split_done) continue;
    if (!c->discarded && !read_has_failure(c)) {
      model_fail(cycle, "piece of read %lld issued while read %lld is neither issued nor ended",
                 r->id, c->id);
    }
    c->split_done = 1;
  }
  if (!r->discarded && first_definite(r) >= 0 && first_offer > first_definite(r) + RACE) {
    model_fail(cycle, "piece of read %lld offered %lld cycles after the read ended", r->id,
               first_offer - first_definite(r));
  }
  if (first_offer >= 2 && hist_contain[first_offer] && hist_contain[first_offer - 1] &&
      hist_contain[first_offer - 2])
    model_fail(cycle, "piece offered in containment");

  /* Cut at the Max Read Request Size seen while the piece was prepared */
  {
    int remaining = (int)((r->dw_end - addr) / 4);
    int ok = 0;
    long long from = first_offer - OFFER_SLACK < 0 ? 0 : first_offer - OFFER_SLACK;
    for (long long c = from; c <= cycle && !ok; c++) {
      int mrrs = rp_mrrs_bytes(hist_mrrs[c]);
      int cut = (int)((mrrs - (addr % mrrs)) / 4);
      if ((remaining < cut ? remaining : cut) == dws) ok = 1;
    }
    if (!ok) model_fail(cycle, "piece at %llx of read %lld has %d DWs, %d DWs left, MRRS %d", addr,
                        r->id, dws, remaining, rp_mrrs_bytes(hist_mrrs[cycle]));
  }

  /* Byte enables */
  {
    int is_first = addr == r->addr;
    int is_last = addr + (uint64_t)dws * 4 == r->dw_end;
    int want_first, want_last;
    if (dws == 1) {
      want_first = is_first ? r->first_be : is_last ? r->last_be : 15;
      want_last = 0;
    } else {
      want_first = is_first ? r->first_be : 15;
      want_last = is_last ? r->last_be : 15;
    }
    if (first_be != want_first || last_be != want_last)
      model_fail(cycle, "piece at %llx byte enables %x/%x, expected %x/%x", addr, first_be, last_be,
                 want_first, want_last);
  }

  /* Gates: stamp, Bus Master Enable, tags, ring and buffer space */
  if (!stamp_allowed(r->stamp, fwd_retire_abs))
    model_fail(cycle, "piece of read %lld issued before its stamp %lld (retired %lld)", r->id,
               r->stamp, fwd_retire_abs);
  {
    int bme_seen = 0;
    for (long long c = first_offer - 2 < 0 ? 0 : first_offer - 2; c <= first_offer; c++)
      bme_seen |= hist_bme[c];
    if (!bme_seen) model_fail(cycle, "piece offered while Bus Master Enable was clear");
  }
  if (tag_owner[tag] >= 0)
    model_fail(cycle, "tag %d issued while piece %lld still holds it", tag, tag_owner[tag]);
  if (tag_timed_out[tag]) {
    counts[COUNT_TAG_REUSE]++;
    tag_timed_out[tag] = 0;
  }
  if (tag_quarantine[tag] > cycle)
    model_fail(cycle, "tag %d reused %lld cycles before its quarantine ends", tag,
               tag_quarantine[tag] - cycle);

  /* Tag class and cap of the Extended Tag Field Enable, registered a cycle before the issue.
     A short tag under the enable follows only an issue that left no long tag free. */
  {
    int ext = cycle > 0 && hist_ext[cycle - 1];
    int cap = ext ? MAX_LIVE_PIECES : SHORT_MAX_LIVE;
    if (!ext && tag >= SHORT_TAGS)
      model_fail(cycle, "tag %d issued with Extended Tag Field Enable clear", tag);
    if (live_now + 1 > cap)
      model_fail(cycle, "piece issued with %d pieces live, %d allowed", live_now, cap);
    if (ext && tag < SHORT_TAGS && long_due && !ext_low_seen)
      model_fail(cycle, "short tag %d issued while a long tag was free at the issue before", tag);
    counts[tag < SHORT_TAGS ? COUNT_ISSUE_SHORT : COUNT_ISSUE_LONG]++;
    if (ext && tag < SHORT_TAGS) counts[COUNT_ISSUE_SHORT_EXTENDED]++;
    if (tag_state[tag] == T_QUARANTINED)
      counts[tag < SHORT_TAGS ? COUNT_REUSE_SHORT : COUNT_REUSE_LONG]++;
    long_due = ext && long_free_certain(cycle, tag);
    ext_low_seen = 0;
    tag_state[tag] = T_LIVE;
  }

  {
    int granules = (int)(((addr % 256) + (uint64_t)dws * 4 + 255) / 256);
    if (granules_now + granules > GRANULES)
      model_fail(cycle, "piece of %d granules issued with %d granules held", granules,
                 granules_now);
  }

  /* Record the piece */
  {
    piece_t *p = &pieces[piece_next % PIECES];
    int bus = in[IN_BUS] & 0xFF, device = in[IN_DEVICE] & 0x1F;
    memset(p, 0, sizeof(*p));
    p->id = piece_next++;
    p->read_id = r->id;
    p->addr = addr;
    p->length = dws;
    p->first_be = first_be;
    p->last_be = last_be;
    p->tag = tag;
    p->tc = r->tc;
    p->attr = r->attr;
    p->epoch = r->epoch;
    p->first_byte = addr + ((dws == 1 && first_be == 0) ? 0 : rp_first_offset(first_be));
    p->left = rp_byte_count(dws, first_be, last_be);
    p->end_byte = p->first_byte + p->left;
    p->next_byte = p->first_byte;
    p->granules = (int)(((addr % 256) + (uint64_t)dws * 4 + 255) / 256);
    p->state = P_LIVE;
    p->issue_cycle = cycle;
    p->first_offer = first_offer;
    p->completing_cpl = -1;
    p->timeout_us = in[IN_TIMEOUT_US] & 0xFFFF;
    p->header[0] = ((addr >> 32) ? 0x20000000u : 0) | ((uint32_t)p->tc << 20) |
                   ((uint32_t)((p->attr >> 2) & 1) << 18) | ((uint32_t)(p->attr & 3) << 12) |
                   (uint32_t)(dws & 0x3FF);
    p->header[1] = ((uint32_t)((bus << 8) | (device << 3)) << 16) | ((uint32_t)tag << 8) |
                   ((uint32_t)last_be << 4) | (uint32_t)first_be;
    if (addr >> 32) {
      p->header[2] = (uint32_t)(addr >> 32);
      p->header[3] = (uint32_t)addr & ~3u;
    } else {
      p->header[2] = (uint32_t)addr & ~3u;
      p->header[3] = 0;
    }
    p->lenient = hist_contain[cycle] || hist_contain[first_offer];
    if (p->lenient) {
      /* Offered before containment and held: killed on the spot or left to time out */
      p->state = P_KILLED;
      p->done_cycle = cycle;
      tag_quarantine[tag] = quarantine_end(cycle, p->timeout_us);
      tag_state[tag] = T_QUARANTINED;
      add_failure(r, cycle, ST_CA, 1, F_CONTAIN);
    } else {
      tag_owner[tag] = p->id;
    }
    if (r->pieces == 0) r->first_piece = p->id;
    r->pieces++;
    r->next_issue = addr + (uint64_t)dws * 4;
    if (r->next_issue == r->dw_end) {
      r->issued_all = 1;
      r->split_done = 1;
      if (!r->discarded && r->xgen == xgen) {
        if (!r->release_possible) {
          r->release_possible = 1;
          gen_possible++;
        }
        if (sure_count < 8192) sure_cycles[(sure_head + sure_count++) % 8192] = cycle;
      }
    }
  }
}

/* Beat stream of the Y parser, gathered into whole TLPs */
static void take_beat(long long cycle, const int *in, const int *beat) {
  uint64_t valid = ((uint64_t)(uint32_t)in[IN_BEAT_BV_HI] << 32) | (uint32_t)in[IN_BEAT_BV_LO];
  int lanes = 16;
  if (in[IN_BEAT_SOP]) {
    beat_count = 0;
    beat_start = cycle;
  }
  if (in[IN_BEAT_EOP]) {
    lanes = 0;
    while (lanes < 16 && ((valid >> (4 * lanes)) & 0xF) == 0xF) lanes++;
  }
  for (int i = 0; i < lanes && beat_count < 1200; i++) beat_dws[beat_count++] = beat[i];
  if (in[IN_BEAT_EOP]) {
    if (tlp_count == 8) {
      model_fail(cycle, "testbench: completion records fell behind the beats");
      return;
    }
    int slot = (tlp_head + tlp_count++) % 8;
    memcpy(tlp_dws[slot], beat_dws, sizeof(int) * (size_t)beat_count);
    tlp_len[slot] = beat_count;
    tlp_start[slot] = beat_start;
  }
}

/* One completion record and its intake checks */
static void judge_record(long long cycle, const int *in, const int *header_in);

static void take_record(long long cycle, const int *in, const int *header_in) {
  long long id = cpl_next;
  judge_record(cycle, in, header_in);
  if (id < cpl_next) cpls[id % CPLS].base_mask = cpls[id % CPLS].mask;
}

static void judge_record(long long cycle, const int *in, const int *header_in) {
  uint32_t header[4];
  int dws[1200];
  int ndw = 0;
  long long start = cycle;
  for (int i = 0; i < 4; i++) header[i] = (uint32_t)header_in[i];
  if (tlp_count == 0) {
    model_fail(cycle, "testbench: completion record without beats");
  } else {
    ndw = tlp_len[tlp_head];
    start = tlp_start[tlp_head];
    memcpy(dws, tlp_dws[tlp_head], sizeof(int) * (size_t)ndw);
    tlp_head = (tlp_head + 1) % 8;
    tlp_count--;
  }
  n_cpls++;
  if (trace)
    printf("trace %lld: completion %08x %08x %08x poisoned %d malformed %d\n", cycle, header[0],
           header[1], header[2], in[IN_CPL_POISONED], in[IN_CPL_MALFORMED]);
  if (in[IN_CPL_MALFORMED]) return;

  int fmt = (header[0] >> 29) & 7, type = (header[0] >> 24) & 0x1F;
  int length = header[0] & 0x3FF;
  int status = (header[1] >> 13) & 7;
  int byte_count = header[1] & 0xFFF;
  int requester = header[2] >> 16, tag = (header[2] >> 8) & 0xFF, lower = header[2] & 0x7F;
  /* The bridge issues 8-bit tags, so a completion with T9 or T8 set belongs to no piece,
     whatever piece holds its low byte */
  int tag_high = (int)((((header[0] >> 23) & 1) << 1) | ((header[0] >> 19) & 1));
  int poisoned = in[IN_CPL_POISONED];
  int own_id = ((in[IN_BUS] & 0xFF) << 8) | ((in[IN_DEVICE] & 0x1F) << 3);
  cpl_t *c = new_cpl(cycle, header);
  piece_t *p = (tag_high == 0 && tag_owner[tag] >= 0) ? piece_of(tag_owner[tag]) : NULL;
  int edge_race = 0;
  int too_early = 0;

  /* A stray completion whose start beat came before its tag was issued again cannot belong
     to the new piece, whichever way the unit decides */
  if (p && p->issue_cycle >= start) {
    p = NULL;
    too_early = 1;
  }
  if (!p && tag_high == 0) {
    /* Completions whose end beat meets the first cycle of containment may still be taken */
    for (long long id = piece_next - 1; id >= piece_low; id--) {
      piece_t *q = piece_of(id);
      if (q && q->tag == tag && q->state == P_KILLED && !q->lenient &&
          q->done_cycle == contain_cycle && cycle - contain_cycle <= 2) {
        p = q;
        edge_race = 1;
        break;
      }
    }
  }
  if (!p && tag_high == 0) {
    for (long long id = piece_next - 1; id >= piece_low; id--) {
      piece_t *q = piece_of(id);
      if (q && q->tag == tag) {
        if (q->state == P_TIMED_OUT && cycle - q->done_cycle <= 4) counts[COUNT_TIE_LOST]++;
        break;
      }
    }
  }
  int ok = p != NULL && type == 0x0A && requester == own_id;

  if (byte_count == 0) byte_count = 4096;
  if (p) {
    c->epoch_any = 1;
    c->epoch = p->epoch;
  } else {
    /* An unexpected completion may carry the epoch of the last piece that used its tag, or
       its low byte when T9 or T8 is set */
    for (long long id = piece_next - 1; id >= 0 && id >= piece_next - PIECES; id--) {
      piece_t *q = piece_of(id);
      if (q && q->tag == tag) {
        c->epoch_any = 1;
        c->epoch = q->epoch;
        break;
      }
    }
  }
  if (ok && fmt == 2) {
    uint64_t start_dw = p->next_byte / 4;
    uint64_t end_dw = start_dw + (uint64_t)(length ? length : 1024);
    uint64_t piece_end_dw = p->addr / 4 + (uint64_t)p->length;
    ok = status == ST_SC && byte_count == p->left && lower == (int)(p->next_byte & 0x7F) &&
         end_dw <= piece_end_dw && (end_dw == piece_end_dw || (end_dw * 4) % 64 == 0);
    if (ok) {
      uint64_t next = end_dw == piece_end_dw ? p->end_byte : end_dw * 4;
      read_t *r = read_of(p->read_id);
      int orphan = read_orphan_at(r, cycle);
      c->piece = p->id;
      if (r && !r->discarded) {
        int base = (int)(start_dw - r->addr / 4);
        for (int j = 0; j < (int)(end_dw - start_dw); j++) {
          int index = base + j;
          if (index < 0 || index >= 1024 || 3 + j >= ndw) continue;
          r->data[index] = (uint32_t)dws[3 + j];
          r->got[index] = cycle;
          r->poison[index] = (unsigned char)poisoned;
          r->dw_stamp[index] = ret_arrival_abs - ((last_ret_arrival - in[IN_CPL_STAMP]) & 0xFF);
          if (r->first_stamp < 0) r->first_stamp = r->dw_stamp[index];
        }
        c->read_id = r->id;
        c->dw_lo = base;
        c->dw_hi = base + (int)(end_dw - start_dw);
      }
      if (orphan) n_orphan_cpls++;
      p->left -= (int)(next - p->next_byte);
      p->next_byte = next;
      if (edge_race) {
        c->mask = EV_NONE | EV_UNEXPECTED | EV_POISONED;
        n_accepted++;
        return;
      }
      if (p->left == 0) {
        if (cycle - p->issue_cycle >= (long long)(p->timeout_us - 1) * tick_period)
          counts[COUNT_TIE_WON]++;
        p->state = P_COMPLETE;
        p->done_cycle = cycle;
        p->completing_cpl = c->id;
        piece_retire_tag(p, 0);
        if (r && !r->discarded) r->pieces_done++;
        if (r && r->issued_all && r->pieces_done == r->pieces && !orphan) r->all_got_cycle = cycle;
      }
      if (poisoned) {
        /* A poisoned completion of an orphan may be reported or discarded silently */
        c->mask = orphan ? EV_NONE | EV_POISONED : EV_POISONED;
        if (r && !orphan && first_failure(r) >= 0 && first_failure(r) <= cycle + RACE)
          c->mask |= EV_NONE;
        n_poisoned++;
      } else {
        c->mask = EV_NONE;
      }
      n_accepted++;
      return;
    }
  } else if (ok && fmt == 0) {
    ok = (status == ST_UR || status == ST_CA) && byte_count == p->left &&
         lower == (int)(p->next_byte & 0x7F);
    if (ok && edge_race) {
      c->mask = EV_NONE | EV_UNEXPECTED;
      return;
    }
    if (ok) {
      read_t *r = read_of(p->read_id);
      c->piece = p->id;
      p->state = P_STATUS;
      p->done_cycle = cycle;
      p->completing_cpl = c->id;
      piece_retire_tag(p, 0);
      if (!read_orphan_at(r, cycle)) add_failure(r, cycle, status, 0, F_STATUS);
      c->mask = EV_NONE;
      n_accepted++;
      return;
    }
  } else {
    ok = 0;
  }

  /* Unexpected */
  if (tag_high) counts[COUNT_HIGH_TAG_CPLS]++;
  c->mask = too_early ? EV_UNEXPECTED | EV_NONE : EV_UNEXPECTED;
  if (hist_contain[cycle] && cycle - contain_cycle <= 2) c->mask |= EV_NONE;
  n_unexpected++;
}

/* Returned completions toward X */
static long long piece_first_offer;
static long long rcpl_first_offer, rcpl_first_offer_retire;

static void check_rcpl(long long cycle, const int *out) {
  read_t *r = NULL;
  long long id;
  int status = out[OUT_RCPL_STATUS] & 7;
  int length = out[OUT_RCPL_LENGTH] & 0x7F;
  int byte_count = out[OUT_RCPL_BYTE_COUNT] & 0xFFF;
  int lower = out[OUT_RCPL_LOWER_ADDR] & 0x7F;
  long long offered = rcpl_first_offer;

  n_rcpl++;

  /* Every accepted completion is read out by the builder and sent, matched or not */
  int first_row = (rowq_head + rowq_count) % 4096;
  int nrows = length ? ((out[OUT_RCPL_DW] & 15) + length + 15) / 16 : 0;
  int send_slot = (sendq_head + sendq_count) % 1024;
  if (rowq_count + nrows > 4096 || sendq_count == 1024) {
    model_fail(cycle, "model: row or send queue full");
    return;
  }
  for (int i = 0; i < nrows; i++) {
    rowcheck_t *rc = &rowq[(first_row + i) % 4096];
    rc->row = ((out[OUT_RCPL_ROW] & (CBUF_ROWS - 1)) + i) % CBUF_ROWS;
    rc->lanes = 0;
  }
  rowq_count += nrows;
  sendq[send_slot] = make_send(-1, 0, length > 0);
  sendq_count++;
  if (trace)
    printf("trace %lld: returned status %d length %d byte count %d lower %02x tag %d row %d dw %d poison %d\n",
           cycle, status, length, byte_count, lower, out[OUT_RCPL_TAG] & 0x3FF, out[OUT_RCPL_ROW],
           out[OUT_RCPL_DW], out[OUT_RCPL_POISON]);
  for (id = read_head; id < read_next; id++) {
    r = read_of(id);
    if (r && !r->discarded && !r->final_accepted) break;
    r = NULL;
  }
  if (!r) {
    model_fail(cycle, "returned completion (tag %d) with no read waiting",
               out[OUT_RCPL_TAG] & 0x3FF);
    return;
  }
  if ((out[OUT_RCPL_RID] & 0xFFFF) != r->rid || (out[OUT_RCPL_TAG] & 0x3FF) != r->tag ||
      (out[OUT_RCPL_TC] & 7) != r->tc || (out[OUT_RCPL_ATTR] & 7) != r->attr) {
    model_fail(cycle, "returned completion for %04x/%d TC %d attr %d, oldest read %lld is %04x/%d TC %d attr %d",
               out[OUT_RCPL_RID] & 0xFFFF, out[OUT_RCPL_TAG] & 0x3FF, out[OUT_RCPL_TC] & 7,
               out[OUT_RCPL_ATTR] & 7, r->id, r->rid, r->tag, r->tc, r->attr);
    return;
  }
  counts[COUNT_RETURN_TAG_00 + (r->tag >> 8)]++;

  {
    uint64_t a0 = r->start + (uint64_t)r->returned;
    int expect_count = (r->total - r->returned) & 0xFFF;
    if (lower != (int)(a0 & 0x7F) || byte_count != expect_count)
      model_fail(cycle, "read %lld completion lower address %02x byte count %d, expected %02x and %d",
                 r->id, lower, byte_count, (int)(a0 & 0x7F), expect_count);

    if (status == ST_SC && length > 0) {
      uint64_t start_dw = a0 / 4, end_dw = start_dw + (uint64_t)length;
      uint64_t a1 = end_dw * 4 < r->end ? end_dw * 4 : r->end;
      int mps_max = 0;
      int poison = 0;
      long long stamp = -1;
      if (end_dw > (r->end + 3) / 4) {
        model_fail(cycle, "read %lld completion of %d DWs runs past the request", r->id, length);
        a1 = r->end;
        end_dw = (r->end + 3) / 4;
      }
      if (a1 < r->end && a1 % 128 != 0)
        model_fail(cycle, "read %lld completion ends at %llx, neither a 128-byte boundary nor the end",
                   r->id, a1);
      for (long long c = offered - 2 * OFFER_SLACK < 0 ? 0 : offered - 2 * OFFER_SLACK;
           c <= offered; c++)
        if (rp_mps_bytes(hist_mps[c]) > mps_max) mps_max = rp_mps_bytes(hist_mps[c]);
      {
        /* The completion may have been built as soon as its last DW arrived */
        long long built = -1;
        for (uint64_t d = start_dw; d < end_dw; d++) {
          int index = (int)(d - r->addr / 4);
          if (index >= 0 && index < 1024 && r->got[index] > built) built = r->got[index];
        }
        for (long long c = built < 0 ? offered : built; c <= offered; c++)
          if (rp_mps_bytes(hist_mps[c]) > mps_max) mps_max = rp_mps_bytes(hist_mps[c]);
      }
      if (length * 4 > mps_max)
        model_fail(cycle, "read %lld completion of %d DWs exceeds MPS %d", r->id, length, mps_max);
      if ((out[OUT_RCPL_CREDITS] & 0x1F) != (length + 3) / 4)
        model_fail(cycle, "completion of %d DWs asks %d data credits", length,
                   out[OUT_RCPL_CREDITS] & 0x1F);

      /* Data, poison and stamp of the DWs it carries */
      {
        int row_index = 0, lane = out[OUT_RCPL_DW] & 15;
        long long limit = prefix_limit(r);
        rowcheck_t *rc = &rowq[first_row];
        for (uint64_t d = start_dw; d < end_dw; d++) {
          int index = (int)(d - r->addr / 4);
          if (d > start_dw && lane == 0 && row_index + 1 < nrows)
            rc = &rowq[(first_row + ++row_index) % 4096];
          if (index < 0 || index >= 1024 || r->got[index] < 0 || r->got[index] > offered) {
            model_fail(cycle, "read %lld completion offered at cycle %lld carries DW %d that has not arrived",
                       r->id, offered, index);
          } else if (limit >= 0 && r->got[index] > limit) {
            model_fail(cycle, "read %lld completion carries DW %d, which arrived at cycle %lld, after the read ended (cycle %lld)",
                       r->id, index, r->got[index], limit);
          } else {
            rc->dw[lane] = r->data[index];
            rc->lanes |= 1u << lane;
            poison |= r->poison[index];
            if (r->dw_stamp[index] > stamp) stamp = r->dw_stamp[index];
          }
          lane = (lane + 1) % 16;
        }
      }
      counts[length > 32 ? COUNT_RETURN_256 : COUNT_RETURN_128]++;
      if (poison) counts[COUNT_RETURN_POISON]++;
      if ((out[OUT_RCPL_POISON] & 1) != poison)
        model_fail(cycle, "read %lld completion poison %d, expected %d", r->id,
                   out[OUT_RCPL_POISON] & 1, poison);
      if (!((r->attr >> 1) & 1) && stamp >= 0) {
        /* Retire count as it was at the first offer */
        if (!stamp_allowed(stamp, rcpl_first_offer_retire))
          model_fail(cycle, "read %lld completion offered before its stamp %lld (retired %lld)",
                     r->id, stamp, rcpl_first_offer_retire);
      }
      r->returned += (int)(a1 - a0);
      sendq[send_slot].read_id = r->id;
      if (r->returned >= r->total) {
        r->final_accepted = 1;
        sendq[send_slot].final = 1;
      }
      return;
    }

    /* Status completion: the read ends early */
    n_rcpl_status++;
    counts[status == ST_UR ? COUNT_STATUS_UR : COUNT_STATUS_CA]++;
    if (length != 0 || (out[OUT_RCPL_CREDITS] & 0x1F) != 0 || status == ST_SC) {
      model_fail(cycle, "read %lld completion status %d with %d DWs", r->id, status, length);
    }
    {
      long long first = first_failure(r);
      int allowed_ur = 0, allowed_ca_bridge = 0, allowed_ca_completer = 0;
      int lower_bytes = 0, upper_bytes = 0;
      if (first < 0) {
        model_fail(cycle, "read %lld ended with status %d but nothing failed", r->id, status);
      } else {
        long long definite = first_definite(r);
        for (int i = 0; i < r->nfailures; i++) {
          if (definite >= 0 && r->failures[i].cycle > definite + RACE) continue;
          if (r->failures[i].status == ST_UR) allowed_ur = 1;
          if (r->failures[i].status == ST_CA && r->failures[i].bridge) allowed_ca_bridge = 1;
          if (r->failures[i].status == ST_CA && !r->failures[i].bridge) allowed_ca_completer = 1;
        }
        if (!((status == ST_UR && allowed_ur) ||
              (status == ST_CA && (allowed_ca_bridge || allowed_ca_completer))))
          model_fail(cycle, "read %lld ended with status %d; the first failure at cycle %lld allows %s%s%s",
                     r->id, status, first, allowed_ur ? "UR " : "",
                     allowed_ca_bridge ? "CA(bridge) " : "", allowed_ca_completer ? "CA " : "");

        /* Pieces complete before the failure come back; data that never arrived cannot */
        for (long long pid = r->first_piece; pid < r->first_piece + r->pieces; pid++) {
          piece_t *p = piece_of(pid);
          if (!p || p->state != P_COMPLETE || p->done_cycle > first - RACE) break;
          lower_bytes = (int)(p->end_byte - r->start);
        }
        long long limit = prefix_limit(r);
        for (int index = (int)(r->start / 4 - r->addr / 4); index < 1024; index++) {
          if (r->got[index] < 0 || r->got[index] > offered) break;
          if (limit >= 0 && r->got[index] > limit) break;
          upper_bytes = (int)((uint64_t)(index + 1) * 4 - (r->start - r->addr / 4 * 4));
        }
        if (upper_bytes > r->total) upper_bytes = r->total;
        if (r->returned < lower_bytes || r->returned > upper_bytes)
          model_fail(cycle, "read %lld ended after %d bytes, expected %d to %d", r->id,
                     r->returned, lower_bytes, upper_bytes);
        if (r->returned > 0 && (r->start + (uint64_t)r->returned) % 128 != 0)
          model_fail(cycle, "read %lld ended at %llx, off a 128-byte boundary", r->id,
                     r->start + (uint64_t)r->returned);
      }
      if (status == ST_CA && allowed_ca_bridge) {
        abort_t *a = &aborts[(abort_head + abort_count) % 256];
        if (abort_count < 256) abort_count++;
        a->header[0] = 0x0A000000u | ((uint32_t)((r->tag >> 9) & 1) << 23) |
                       ((uint32_t)r->tc << 20) | ((uint32_t)((r->tag >> 8) & 1) << 19) |
                       ((uint32_t)((r->attr >> 2) & 1) << 18) | ((uint32_t)(r->attr & 3) << 12);
        a->header[1] = (ST_CA << 13) | (uint32_t)expect_count;
        a->header[2] = ((uint32_t)r->rid << 16) | ((uint32_t)(r->tag & 0xFF) << 8) |
                       (uint32_t)(a0 & 0x7F);
        a->header[3] = 0;
        a->epoch = r->epoch;
        a->optional = allowed_ca_completer;
        a->deadline = cycle + ABORT_DEADLINE;
      }
    }
    r->final_accepted = 1;
    r->final_cycle = cycle;
    sendq[send_slot].read_id = r->id;
    sendq[send_slot].final = 1;
  }
}

/* Timeout events: the piece is found by its tag */
static void take_timeout(long long cycle, const int *out, const int *event_header) {
  int tag = (event_header[1] >> 8) & 0xFF;
  piece_t *p = NULL;
  n_timeouts++;
  for (long long id = piece_next - 1; id >= 0 && id >= piece_next - PIECES; id--) {
    piece_t *c = piece_of(id);
    if (c && c->tag == tag && c->state != P_TIMED_OUT) {
      p = c;
      break;
    }
  }
  if (!p) {
    model_fail(cycle, "timeout event for tag %d, which no piece holds", tag);
    return;
  }
  for (int i = 0; i < 4; i++) {
    if ((uint32_t)event_header[i] != p->header[i]) {
      model_fail(cycle, "timeout header DW%d %08x, piece %lld was issued as %08x", i,
                 (uint32_t)event_header[i], p->id, p->header[i]);
      break;
    }
  }
  if ((out[OUT_EV_TIMEOUT_EPOCH] & 1) != p->epoch)
    model_fail(cycle, "timeout epoch %d, piece epoch %d", out[OUT_EV_TIMEOUT_EPOCH] & 1, p->epoch);
  {
    long long early = (long long)(p->timeout_us - 1) * tick_period - 2;
    long long late = cycle - p->issue_cycle - (long long)p->timeout_us * tick_period;
    if (p->state == P_LIVE && late > max_timeout_late) max_timeout_late = late;
    if (cycle - p->issue_cycle < early)
      model_fail(cycle, "piece %lld timed out %lld cycles after issue, %d us at %lld cycles per us",
                 p->id, cycle - p->issue_cycle, p->timeout_us, tick_period);
  }

  if (p->state == P_COMPLETE || p->state == P_STATUS) {
    /* Only a completion that raced the timer may lose; it is then unexpected */
    cpl_t *c = p->completing_cpl >= cpl_head ? &cpls[p->completing_cpl % CPLS] : NULL;
    if (cycle - p->done_cycle > RACE || !c || c->id != p->completing_cpl) {
      model_fail(cycle, "timeout of piece %lld (tag %d), complete since cycle %lld", p->id, tag,
                 p->done_cycle);
    } else {
      read_t *r = read_of(c->read_id);
      c->mask = EV_UNEXPECTED;
      counts[COUNT_TIE_LOST]++;
      if (c->matched) model_fail(cycle, "completion that lost to the timeout was not reported");
      if (r) {
        for (int index = c->dw_lo; index < c->dw_hi; index++) r->got[index] = -1;
        if (r->returned > 0 && (uint64_t)r->returned + r->start > r->addr + (uint64_t)c->dw_lo * 4)
          model_fail(cycle, "data of a completion that lost to the timeout was returned");
        if (p->state == P_COMPLETE && r->pieces_done > 0) r->pieces_done--;
        r->all_got_cycle = 0;
      }
      n_accepted--;
      n_unexpected++;
    }
  } else if (p->state == P_KILLED) {
    if (!p->lenient && cycle - p->done_cycle > RACE)
      model_fail(cycle, "timeout of piece %lld (tag %d) ended at cycle %lld", p->id, tag,
                 p->done_cycle);
  }
  if (p->state == P_LIVE || p->state == P_COMPLETE || p->state == P_STATUS) {
    add_failure(read_of(p->read_id), cycle, ST_CA, 1, F_TIMEOUT);
  }
  p->state = P_TIMED_OUT;
  p->done_cycle = cycle;
  tag_timed_out[tag] = 1;
  if (tag_owner[tag] == p->id) tag_owner[tag] = -1;
  quarantine_tag(tag, quarantine_end(cycle, p->timeout_us));
}

static int header_equal(const uint32_t *a, const uint32_t *b) {
  return a[0] == b[0] && a[1] == b[1] && a[2] == b[2] && a[3] == b[3];
}

/* Completion events against the records, in record order */
static void match_cpl_events(long long cycle) {
  while (cpl_head < cpl_next) {
    cpl_t *c = &cpls[cpl_head % CPLS];
    if (seen_cpl_count > 0) {
      int type = seen_cpl_type[0];
      int kind = type == ERR_UNEXPECTED ? EV_UNEXPECTED : type == ERR_POISONED ? EV_POISONED : 0;
      /* A duplicate has the same header: an event that a later copy needs is not taken
         by an earlier copy that may go without one */
      if (header_equal(seen_cpl[0], c->header) && (c->mask & kind) && (c->mask & EV_NONE)) {
        int later = 0;
        for (long long id = cpl_head + 1; id < cpl_next && !later; id++) {
          cpl_t *d = &cpls[id % CPLS];
          if (header_equal(d->header, c->header) && (d->base_mask & kind) &&
              !(c->base_mask & kind))
            later = 1;
        }
        if (later) {
          cpl_head++;
          continue;
        }
      }
      if (header_equal(seen_cpl[0], c->header) && (c->mask & kind)) {
        int reason = kind == EV_UNEXPECTED ? REASON_UNEXPECTED : REASON_POISONED;
        if (seen_cpl_reason[0] != reason)
          model_fail(cycle, "completion event type %d with reason %d", type, seen_cpl_reason[0]);
        if (kind == EV_POISONED && seen_cpl_epoch[0] != c->epoch)
          model_fail(cycle, "poisoned completion event epoch %d, piece epoch %d", seen_cpl_epoch[0],
                     c->epoch);
        if (kind == EV_UNEXPECTED && seen_cpl_epoch[0] != 0 &&
            !(c->epoch_any && seen_cpl_epoch[0] == c->epoch))
          model_fail(cycle, "unexpected completion event epoch %d for %08x %08x %08x", seen_cpl_epoch[0],
                     c->header[0], c->header[1], c->header[2]);
        c->matched = 1;
        if (kind == EV_UNEXPECTED && c->piece >= 0) {
          /* The unit dropped a completion the model took in a race */
          read_t *r = read_of(c->read_id);
          if (trace)
            printf("trace %lld: completion of cycle %lld dropped by the unit\n", cycle, c->cycle);
          if (r)
            for (int index = c->dw_lo; index < c->dw_hi; index++) r->got[index] = -1;
        }
        seen_cpl_count--;
        memmove(seen_cpl, seen_cpl + 1, sizeof(seen_cpl[0]) * (size_t)seen_cpl_count);
        memmove(seen_cpl_type, seen_cpl_type + 1, sizeof(int) * (size_t)seen_cpl_count);
        memmove(seen_cpl_reason, seen_cpl_reason + 1, sizeof(int) * (size_t)seen_cpl_count);
        memmove(seen_cpl_epoch, seen_cpl_epoch + 1, sizeof(int) * (size_t)seen_cpl_count);
        cpl_head++;
        continue;
      }
    }
    if (cycle < c->finalize) break;
    if (c->mask & EV_NONE) {
      cpl_head++;
      continue;
    }
    if (seen_cpl_count > 0) {
      model_fail(cycle, "completion event type %d for header %08x %08x %08x, expected %s for %08x %08x %08x",
                 seen_cpl_type[0], seen_cpl[0][0], seen_cpl[0][1], seen_cpl[0][2],
                 c->mask & EV_UNEXPECTED ? "unexpected" : "poisoned", c->header[0], c->header[1],
                 c->header[2]);
      cpl_head++;
      seen_cpl_count--;
      memmove(seen_cpl, seen_cpl + 1, sizeof(seen_cpl[0]) * (size_t)seen_cpl_count);
      memmove(seen_cpl_type, seen_cpl_type + 1, sizeof(int) * (size_t)seen_cpl_count);
      memmove(seen_cpl_reason, seen_cpl_reason + 1, sizeof(int) * (size_t)seen_cpl_count);
      memmove(seen_cpl_epoch, seen_cpl_epoch + 1, sizeof(int) * (size_t)seen_cpl_count);
      continue;
    }
    if (cycle > c->finalize + EVENT_DEADLINE) {
      model_fail(cycle, "no %s event for the completion %08x %08x %08x of cycle %lld",
                 c->mask & EV_UNEXPECTED ? "unexpected completion" : "poisoned completion",
                 c->header[0], c->header[1], c->header[2], c->cycle);
      cpl_head++;
      continue;
    }
    break;
  }
  if (cpl_head == cpl_next && seen_cpl_count > 0) {
    model_fail(cycle, "completion event type %d for %08x %08x %08x matches no completion",
               seen_cpl_type[0], seen_cpl[0][0], seen_cpl[0][1], seen_cpl[0][2]);
    seen_cpl_count = 0;
  }
}

static void take_abort(long long cycle, const int *out, const int *event_header) {
  n_aborts++;
  while (abort_count > 0) {
    abort_t *a = &aborts[abort_head];
    int same = 1;
    for (int i = 0; i < 4; i++) {
      if ((uint32_t)event_header[i] != a->header[i]) same = 0;
    }
    if (same) {
      if ((out[OUT_EV_ABORT_EPOCH] & 1) != a->epoch)
        model_fail(cycle, "abort event epoch %d, read epoch %d", out[OUT_EV_ABORT_EPOCH] & 1,
                   a->epoch);
      abort_head = (abort_head + 1) % 256;
      abort_count--;
      return;
    }
    if (!a->optional) break;
    abort_head = (abort_head + 1) % 256;
    abort_count--;
  }
  model_fail(cycle, "abort event %08x %08x %08x matches no CA the bridge sent",
             (uint32_t)event_header[0], (uint32_t)event_header[1], (uint32_t)event_header[2]);
}

/* Live pieces and buffer granules the unit cannot have released yet */
static void count_live(void) {
  live_now = 0;
  granules_now = 0;
  for (long long id = piece_low; id < piece_next; id++) {
    piece_t *p = piece_of(id);
    if (!p) continue;
    int held = p->state == P_LIVE;
    if (p->state == P_COMPLETE) {
      read_t *r = read_of(p->read_id);
      if (r && !r->discarded && first_definite(r) < 0 &&
          (uint64_t)r->returned + r->start < p->end_byte)
        held = 1;
    }
    if (held) {
      live_now++;
      granules_now += p->granules;
    }
  }
  if (live_now > max_live) max_live = live_now;
  if (granules_now > max_granules) max_granules = granules_now;
}

/* Window busy and empty */
static void check_busy_empty(long long cycle, const int *out) {
  int must_busy[2] = {0, 0}, maybe_busy[2] = {0, 0}, must_not_empty = 0;
  long long busy_read[2] = {-1, -1};
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (!r) continue;
    long long first = first_failure(r);
    int all_got = r->issued_all && r->pieces_done >= r->pieces;
    int live_orphans = 0;
    for (long long pid = r->first_piece; r->pieces && pid < r->first_piece + r->pieces; pid++) {
      piece_t *p = piece_of(pid);
      if (p && p->state == P_LIVE) live_orphans = 1;
    }
    if (r->discarded) {
      if (live_orphans || cycle - r->discard_cycle <= BUSY_FALL) maybe_busy[r->window] = 1;
      continue;
    }
    if (!r->closed && cycle - r->push_cycle >= BUSY_RISE) must_not_empty = 1;
    long long definite = first_definite(r);
    if (!all_got && !r->final_accepted && (definite < 0 || cycle - definite <= BUSY_FALL))
      maybe_busy[r->window] = 1;
    if (all_got && cycle - r->all_got_cycle <= BUSY_FALL) maybe_busy[r->window] = 1;
    if (first >= 0 && cycle - first <= BUSY_FALL) maybe_busy[r->window] = 1;
    /* A read ended while still queued may count until its CA has been made */
    if (!r->issued_all && (!r->final_accepted || cycle - r->final_cycle <= BUSY_FALL))
      maybe_busy[r->window] = 1;
    if (!all_got && first < 0 && !r->final_accepted &&
        cycle - r->push_cycle >= BUSY_RISE) {
      must_busy[r->window] = 1;
      busy_read[r->window] = r->id;
    }
  }
  for (long long id = piece_low; id < piece_next; id++) {
    piece_t *p = piece_of(id);
    if (p && p->state == P_LIVE && cycle - p->issue_cycle >= BUSY_RISE) must_not_empty = 1;
  }
  if (sendq_count > 0) must_not_empty = 1;
  for (int w = 0; w < 2; w++) {
    int bit = (out[OUT_WIN_BUSY] >> w) & 1;
    if (maybe_busy[w]) busy_last_maybe[w] = cycle;
    if (must_busy[w] && !bit) {
      read_t *r = read_of(busy_read[w]);
      model_fail(cycle, "win_busy[%d] clear with read %lld of window %d open (pushed at cycle %lld, %d of %d pieces issued)",
                 w, busy_read[w], w, r ? r->push_cycle : -1, r ? r->pieces : 0, r ? r->length : 0);
    }
    if (bit && cycle - busy_last_maybe[w] > BUSY_FALL)
      model_fail(cycle, "win_busy[%d] set with no read of window %d open for %lld cycles", w, w,
                 cycle - busy_last_maybe[w]);
  }
  if ((out[OUT_EMPTY] & 1) && must_not_empty) model_fail(cycle, "empty set with reads or pieces live");
}

/* Credit releases toward X */
static void check_release(long long cycle, const int *in, const int *out) {
  if (out[OUT_NP_RELEASE] & 1) {
    n_releases++;
    if (!in[IN_RST_N] || !in[IN_REQ_RST_N]) {
      model_fail(cycle, "non-posted credit released while X is in reset");
      return;
    }
    gen_released++;
    if (gen_released > gen_possible)
      model_fail(cycle, "%lld non-posted credits released, only %lld reads issued or ended",
                 gen_released, gen_possible);
  }
  {
    int due = 0;
    for (int i = 0; i < sure_count; i++)
      if (sure_cycles[(sure_head + i) % 8192] <= cycle - RELEASE_LATENCY) due++;
    if (due > gen_released && due > sure_reported) {
      model_fail(cycle, "%d reads fully issued %d cycles ago, %lld credits released", due,
                 RELEASE_LATENCY, gen_released);
      sure_reported = due;
    }
  }
}

/* Rows read by X's builder */
static void check_rows(long long cycle, const int *in, const int *rd_data) {
  if (row_pending_valid) {
    n_rows++;
    for (int lane = 0; lane < 16; lane++) {
      if (!((row_pending.lanes >> lane) & 1)) continue;
      if ((uint32_t)rd_data[lane] != row_pending.dw[lane]) {
        model_fail(cycle, "buffer row %d lane %d holds %08x, expected %08x", row_pending.row, lane,
                   (uint32_t)rd_data[lane], row_pending.dw[lane]);
        break;
      }
    }
    row_pending_valid = 0;
  }
  if (in[IN_CBUF_RD_EN] && in[IN_REQ_RST_N] && in[IN_RST_N]) {
    if (rowq_count == 0) {
      model_fail(cycle, "testbench: buffer read with no row expected");
      return;
    }
    row_pending = rowq[rowq_head];
    rowq_head = (rowq_head + 1) % 4096;
    rowq_count--;
    if ((in[IN_CBUF_RD_ROW] & (CBUF_ROWS - 1)) != row_pending.row)
      model_fail(cycle, "testbench: builder read row %d, expected %d", in[IN_CBUF_RD_ROW],
                 row_pending.row);
    row_pending_valid = 1;
  }
}

static void take_sent(long long cycle) {
  if (sendq_count == 0) {
    model_fail(cycle, "testbench: completion sent with none accepted");
    return;
  }
  sendq_t s = sendq[sendq_head];
  sendq_head = (sendq_head + 1) % 1024;
  sendq_count--;
  if (s.final) {
    read_t *r = read_of(s.read_id);
    if (r) r->closed = 1;
  }
}

/* Held outputs: once valid, nothing moves until ready */
static void check_held(long long cycle, const int *in, const int *out) {
  int resets = !in[IN_RST_N] || !in[IN_REQ_RST_N] || !in[IN_CPL_RST_N] || !last_in[IN_RST_N] ||
               !last_in[IN_REQ_RST_N] || !last_in[IN_CPL_RST_N];
  /* Bus Master Enable clearing withdraws the offered piece, and so does Extended Tag Field
     Enable clearing, a cycle after the input */
  int withdrawn = !out[OUT_PIECE_VALID] && (!in[IN_BME] || !last_in[IN_BME]);
  int ext_withdrawn = !out[OUT_PIECE_VALID] && !last_in[IN_EXT_TAG];
  if (!last_valid || resets) return;
  if (out[OUT_PIECE_VALID] && !last_in[IN_EXT_TAG] && (out[OUT_PIECE_TAG] & 0xFF) >= SHORT_TAGS)
    model_fail(cycle, "piece offered with tag %d while Extended Tag Field Enable is clear",
               out[OUT_PIECE_TAG] & 0xFF);
  if (last_out[OUT_PIECE_VALID] && !last_in[IN_PIECE_READY] && !withdrawn && ext_withdrawn)
    counts[COUNT_EXT_WITHDRAW]++;
  withdrawn |= ext_withdrawn;
  if (last_out[OUT_PIECE_VALID] && !last_in[IN_PIECE_READY] && !withdrawn) {
    for (int i = OUT_PIECE_VALID; i <= OUT_PIECE_ATTR; i++)
      if (out[i] != last_out[i]) {
        model_fail(cycle, "piece output %d changed from %x to %x before ready", i, last_out[i],
                   out[i]);
        break;
      }
  }
  if (last_out[OUT_RCPL_VALID] && !last_in[IN_RCPL_READY]) {
    for (int i = OUT_RCPL_VALID; i <= OUT_RCPL_CREDITS; i++)
      if (out[i] != last_out[i]) {
        model_fail(cycle, "returned completion output %d changed from %x to %x before ready", i,
                   last_out[i], out[i]);
        break;
      }
  }
}

static void check_overdue(long long cycle) {
  for (long long id = piece_low; id < piece_next; id++) {
    piece_t *p = piece_of(id);
    if (!p || p->state != P_LIVE || p->overdue_reported) continue;
    if (cycle - p->issue_cycle > (long long)p->timeout_us * tick_period + TIMEOUT_LATE) {
      model_fail(cycle, "piece %lld (tag %d) issued at cycle %lld has not timed out", p->id, p->tag,
                 p->issue_cycle);
      p->overdue_reported = 1;
    }
  }
}

static void open_read(long long cycle, const int *in) {
  read_t *r = &reads[read_next % READS];
  if (r->used && !r->closed && !r->discarded)
    model_fail(cycle, "model: read ring overflow");
  memset(r, 0, sizeof(*r));
  r->used = 1;
  r->id = read_next++;
  r->addr = ((uint64_t)(uint32_t)in[IN_NP_ADDR_HI] << 32) | (uint32_t)in[IN_NP_ADDR_LO];
  r->length = in[IN_NP_LENGTH] & 0x3FF ? in[IN_NP_LENGTH] & 0x3FF : 1024;
  r->first_be = in[IN_NP_FIRST_BE] & 15;
  r->last_be = in[IN_NP_LAST_BE] & 15;
  r->rid = in[IN_NP_RID] & 0xFFFF;
  r->tag = in[IN_NP_TAG] & 0x3FF;
  r->tc = in[IN_NP_TC] & 7;
  r->attr = in[IN_NP_ATTR] & 7;
  r->window = in[IN_NP_WINDOW] & 1;
  r->epoch = in[IN_NP_EPOCH] & 1;
  r->stamp = fwd_arrival_abs - ((last_fwd_arrival - in[IN_NP_STAMP]) & 0xFF);
  r->push_cycle = cycle;
  r->xgen = xgen;
  r->total = rp_byte_count(r->length, r->first_be, r->last_be);
  r->start = r->addr + ((r->length == 1 && r->first_be == 0) ? 0 : rp_first_offset(r->first_be));
  r->end = r->start + (uint64_t)r->total;
  r->dw_end = r->addr + (uint64_t)r->length * 4;
  r->next_issue = r->addr;
  r->first_piece = piece_next;
  for (int i = 0; i < 1024; i++) r->got[i] = -1;
  r->first_stamp = -1;
  if (trace)
    printf("trace %lld: read %lld at %llx length %d be %x/%x tag %d bytes %d window %d epoch %d\n",
           cycle, r->id, (unsigned long long)r->addr, r->length, r->first_be, r->last_be, r->tag,
           r->total, r->window, r->epoch);
  n_reads++;
  if (!in[IN_CPL_RST_N]) add_failure(r, cycle, ST_CA, 1, F_YRESET);
  if (in[IN_CONTAINMENT]) add_failure(r, cycle, ST_CA, 1, F_CONTAIN);
  if (!in[IN_BME]) add_failure(r, cycle, ST_CA, 1, F_BME);
}

/* Interface of the testbench */
void rp_init(const char *test, int seed) {
  memset(reads, 0, sizeof(reads));
  memset(pieces, 0, sizeof(pieces));
  for (int i = 0; i < PIECES; i++) pieces[i].id = -1;
  for (int t = 0; t < 256; t++) tag_owner[t] = -1;
  hist_grow(1);
  trace = getenv("RP_TRACE") != NULL;
  busy_last_maybe[0] = busy_last_maybe[1] = -1000000;
  printf("read path test %s, seed %u\n", test, (unsigned)seed);
  stim_init(test, (unsigned)seed);
}

int rp_drive(long long cycle, int *in, int *beat, int *header) {
  cycle_now = cycle;
  return stim_drive(cycle, in, beat, header);
}

void rp_observe(long long cycle, const int *in, const int *beat, const int *header,
                const int *out, const int *rd_data, const int *event_header) {
  hist_grow(cycle + 1);
  hist_mrrs[cycle] = (unsigned char)(in[IN_MRRS] & 7);
  hist_bme[cycle] = (unsigned char)(in[IN_BME] & 1);
  hist_mps[cycle] = (unsigned char)(in[IN_MPS] & 7);
  hist_contain[cycle] = (unsigned char)(in[IN_CONTAINMENT] & 1);
  hist_ext[cycle] = (unsigned char)(in[IN_EXT_TAG] & 1);

  if (in[IN_US_TICK]) {
    if (last_tick >= 0) tick_period = cycle - last_tick;
    last_tick = cycle;
  }

  /* Posted counts, unwrapped */
  fwd_arrival_abs = unwrap(fwd_arrival_abs, last_fwd_arrival, in[IN_FWD_ARRIVAL] & 0xFF);
  fwd_retire_abs = unwrap(fwd_retire_abs, last_fwd_retire, in[IN_FWD_RETIRE] & 0xFF);
  ret_arrival_abs = unwrap(ret_arrival_abs, last_ret_arrival, in[IN_RET_ARRIVAL] & 0xFF);
  ret_retire_abs = unwrap(ret_retire_abs, last_ret_retire, in[IN_RET_RETIRE] & 0xFF);
  last_fwd_arrival = in[IN_FWD_ARRIVAL] & 0xFF;
  last_fwd_retire = in[IN_FWD_RETIRE] & 0xFF;
  last_ret_arrival = in[IN_RET_ARRIVAL] & 0xFF;
  last_ret_retire = in[IN_RET_RETIRE] & 0xFF;

  if (!in[IN_RST_N]) {
    if (last_valid && last_in[IN_RST_N]) model_global_reset();
    if (last_valid && !last_in[IN_RST_N]) {
      if (out[OUT_PIECE_VALID] || out[OUT_RCPL_VALID] || out[OUT_NP_RELEASE] ||
          out[OUT_EV_CPL_VALID] || out[OUT_EV_TIMEOUT_VALID] || out[OUT_EV_ABORT_VALID])
        model_fail(cycle, "outputs active in global reset");
    }
    stim_observe(cycle, in, out, event_header);
    memcpy(last_in, in, sizeof(last_in));
    memcpy(last_out, out, sizeof(last_out));
    last_valid = 1;
    return;
  }

  /* Port resets at their first cycle */
  if (!in[IN_REQ_RST_N] && (!last_valid || last_in[IN_REQ_RST_N])) {
    model_x_reset(cycle);
  }
  if (!in[IN_CPL_RST_N]) {
    beat_count = 0;
    tlp_head = tlp_count = 0;
  }
  if (!in[IN_CPL_RST_N] && (!last_valid || last_in[IN_CPL_RST_N])) {
    model_end_all(cycle, F_YRESET);
  }
  if (trace && last_valid && in[IN_CONTAINMENT] != last_in[IN_CONTAINMENT])
    printf("trace %lld: containment %d\n", cycle, in[IN_CONTAINMENT]);
  if (trace && last_valid && in[IN_REQ_RST_N] != last_in[IN_REQ_RST_N])
    printf("trace %lld: X reset %d\n", cycle, !in[IN_REQ_RST_N]);
  if (trace && last_valid && in[IN_CPL_RST_N] != last_in[IN_CPL_RST_N])
    printf("trace %lld: Y reset %d\n", cycle, !in[IN_CPL_RST_N]);
  if (trace && last_valid && in[IN_BME] != last_in[IN_BME])
    printf("trace %lld: Bus Master Enable %d\n", cycle, in[IN_BME]);
  if (in[IN_CONTAINMENT] && (!last_valid || !last_in[IN_CONTAINMENT])) {
    contain_cycle = cycle;
    model_end_all(cycle, F_CONTAIN);
  }
  if (!in[IN_BME]) {
    for (long long id = split_head; id < read_next; id++) {
      read_t *r = read_of(id);
      if (r && !r->issued_all && !r->discarded) add_failure(r, cycle, ST_CA, 1, F_BME);
    }
  }

  if (in[IN_NP_VALID]) open_read(cycle, in);
  if (out[OUT_EV_TIMEOUT_VALID]) take_timeout(cycle, out, event_header + EVH_TIMEOUT);

  count_live();
  check_held(cycle, in, out);
  if (trace && last_valid && in[IN_EXT_TAG] != last_in[IN_EXT_TAG])
    printf("trace %lld: Extended Tag Field Enable %d, %d pieces live\n", cycle, in[IN_EXT_TAG],
           live_now);

  /* Reads wait while the enable is clear and at least the short cap of pieces is live */
  if (last_valid && !last_in[IN_EXT_TAG] && live_now >= SHORT_MAX_LIVE) {
    for (long long id = split_head; id < read_next; id++) {
      read_t *r = read_of(id);
      if (r && !r->split_done && !r->discarded && !read_has_failure(r)) {
        counts[COUNT_CAP_HELD]++;
        break;
      }
    }
  }

  if (out[OUT_PIECE_VALID] && !(last_valid && last_out[OUT_PIECE_VALID] && !last_in[IN_PIECE_READY]))
    piece_first_offer = cycle;
  if (out[OUT_PIECE_VALID] && in[IN_PIECE_READY] && in[IN_CPL_RST_N])
    check_piece(cycle, in, out, piece_first_offer);

  if (trace && in[IN_BEAT_VALID] && (in[IN_BEAT_SOP] || in[IN_BEAT_EOP]))
    printf("trace %lld: beat%s%s %08x\n", cycle, in[IN_BEAT_SOP] ? " start" : "",
           in[IN_BEAT_EOP] ? " end" : "", beat[0]);
  if (in[IN_BEAT_VALID]) take_beat(cycle, in, beat);
  if (in[IN_CPL_VALID]) take_record(cycle, in, header);

  if (out[OUT_RCPL_VALID] &&
      !(last_valid && last_out[OUT_RCPL_VALID] && !last_in[IN_RCPL_READY] && last_in[IN_REQ_RST_N])) {
    rcpl_first_offer = cycle;
    rcpl_first_offer_retire = ret_retire_abs;
    if (trace)
      printf("trace %lld: offer status %d length %d byte count %d row %d ready %d\n", cycle,
             out[OUT_RCPL_STATUS], out[OUT_RCPL_LENGTH], out[OUT_RCPL_BYTE_COUNT], out[OUT_RCPL_ROW],
             in[IN_RCPL_READY]);
  }
  if (out[OUT_RCPL_VALID] && in[IN_RCPL_READY] && in[IN_REQ_RST_N]) check_rcpl(cycle, out);

  if (in[IN_RCPL_SENT] && in[IN_REQ_RST_N]) take_sent(cycle);
  check_rows(cycle, in, rd_data);

  if (trace && out[OUT_EV_CPL_VALID])
    printf("trace %lld: event type %d epoch %d for %08x %08x %08x\n", cycle, out[OUT_EV_CPL_TYPE],
           out[OUT_EV_CPL_EPOCH], event_header[0], event_header[1], event_header[2]);
  if (trace && out[OUT_EV_TIMEOUT_VALID])
    printf("trace %lld: timeout %08x %08x %08x %08x\n", cycle, event_header[4], event_header[5],
           event_header[6], event_header[7]);
  if (out[OUT_EV_CPL_VALID]) {
    if (seen_cpl_count == 64) {
      model_fail(cycle, "completion events pile up");
    } else {
      for (int i = 0; i < 4; i++) seen_cpl[seen_cpl_count][i] = (uint32_t)event_header[EVH_CPL + i];
      seen_cpl_type[seen_cpl_count] = out[OUT_EV_CPL_TYPE] & 31;
      seen_cpl_reason[seen_cpl_count] = out[OUT_EV_CPL_REASON] & 15;
      seen_cpl_epoch[seen_cpl_count] = out[OUT_EV_CPL_EPOCH] & 1;
      seen_cpl_count++;
    }
  }
  match_cpl_events(cycle);
  if (out[OUT_EV_ABORT_VALID]) take_abort(cycle, out, event_header + EVH_ABORT);
  while (abort_count > 0 && aborts[abort_head].deadline < cycle) {
    if (!aborts[abort_head].optional)
      model_fail(cycle, "no abort event for the CA accepted at cycle %lld",
                 aborts[abort_head].deadline - ABORT_DEADLINE);
    abort_head = (abort_head + 1) % 256;
    abort_count--;
  }

  check_release(cycle, in, out);
  check_overdue(cycle);
  check_busy_empty(cycle, out);

  /* Retire finished reads from the front */
  while (read_head < read_next) {
    read_t *r = read_of(read_head);
    if (r && !r->closed && !r->discarded) break;
    if (r && r->discarded) {
      int live = 0;
      for (long long pid = r->first_piece; r->pieces && pid < r->first_piece + r->pieces; pid++) {
        piece_t *p = piece_of(pid);
        if (p && p->state == P_LIVE) live = 1;
      }
      if (live) break;
    }
    read_head++;
  }
  while (split_head < read_next) {
    read_t *r = read_of(split_head);
    if (r && !r->split_done && !(r->discarded && cycle > r->discard_cycle + RACE)) break;
    split_head++;
  }

  /* Oldest piece that may still hold a tag, a ring slot or granules */
  if (piece_low < piece_next - PIECES) piece_low = piece_next - PIECES;
  while (piece_low < piece_next) {
    piece_t *p = piece_of(piece_low);
    if (p && p->state == P_LIVE) break;
    if (p && p->state == P_COMPLETE) {
      read_t *r = read_of(p->read_id);
      if (r && !r->discarded && !r->closed) break;
    }
    piece_low++;
  }

  if (!in[IN_EXT_TAG]) ext_low_seen = 1;

  stim_observe(cycle, in, out, event_header);
  memcpy(last_in, in, sizeof(last_in));
  memcpy(last_out, out, sizeof(last_out));
  last_valid = 1;
}

/* End of test: everything must have drained */
int rp_finish(const int *out) {
  long long open = 0;
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (r && !r->discarded && !r->closed) open++;
  }
  if (open) model_fail(cycle_now, "%lld reads never finished", open);
  if (gen_released != gen_possible)
    model_fail(cycle_now, "%lld non-posted credits released for %lld reads", gen_released,
               gen_possible);
  if (abort_count > 0 && !aborts[abort_head].optional) model_fail(cycle_now, "abort events missing");
  if (cpl_head != cpl_next) match_cpl_events(cycle_now + RACE + EVENT_DEADLINE + 1);
  if (out[OUT_PIECE_VALID] || out[OUT_RCPL_VALID]) model_fail(cycle_now, "outputs still valid at the end");
  if (out[OUT_WIN_BUSY]) model_fail(cycle_now, "win_busy %d at the end", out[OUT_WIN_BUSY]);
  if (!out[OUT_EMPTY]) model_fail(cycle_now, "empty is clear at the end");
  errors += stim_finish();
  printf("reads %lld, pieces %lld (most live %d, granules %d), completions %lld "
         "(accepted %lld, unexpected %lld, poisoned %lld, to orphans %lld)\n",
         n_reads, n_pieces, max_live, max_granules, n_cpls, n_accepted, n_unexpected, n_poisoned,
         n_orphan_cpls);
  printf("returned %lld (status %lld), aborts %lld, timeouts %lld, releases %lld, rows %lld, "
         "cycles %lld\n",
         n_rcpl, n_rcpl_status, n_aborts, n_timeouts, n_releases, n_rows, cycle_now);
  if (n_timeouts) printf("latest timeout %lld cycles after its due microsecond\n", max_timeout_late);
  printf("UR %lld, CA %lld, poisoned returns %lld, tags reused after a timeout %lld, "
         "completions that beat their timeout %lld and lost to it %lld\n",
         counts[COUNT_STATUS_UR], counts[COUNT_STATUS_CA], counts[COUNT_RETURN_POISON],
         counts[COUNT_TAG_REUSE], counts[COUNT_TIE_WON], counts[COUNT_TIE_LOST]);
  printf("tags issued short %lld (%lld under the enable), long %lld, back from quarantine "
         "short %lld, long %lld; offers withdrawn by the enable %lld, cycles held by the "
         "short cap %lld\n",
         counts[COUNT_ISSUE_SHORT], counts[COUNT_ISSUE_SHORT_EXTENDED], counts[COUNT_ISSUE_LONG],
         counts[COUNT_REUSE_SHORT], counts[COUNT_REUSE_LONG], counts[COUNT_EXT_WITHDRAW],
         counts[COUNT_CAP_HELD]);
  return (int)errors;
}

/* Services for the stimulus */
long long model_oldest_fwd_stamp(void) {
  long long oldest = fwd_arrival_abs;
  for (long long id = split_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (r && !r->split_done && r->stamp < oldest) oldest = r->stamp;
  }
  return oldest;
}

long long model_oldest_ret_stamp(void) {
  long long oldest = ret_arrival_abs;
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (!r || r->discarded || r->final_accepted) continue;
    if (r->first_stamp >= 0 && r->first_stamp < oldest) oldest = r->first_stamp;
  }
  return oldest;
}

long long model_count(int kind) {
  switch (kind) {
    case COUNT_TIMEOUTS: return n_timeouts;
    case COUNT_UNEXPECTED: return n_unexpected;
    case COUNT_POISONED: return n_poisoned;
    case COUNT_ABORTS: return n_aborts;
    case COUNT_ORPHAN_CPLS: return n_orphan_cpls;
    default: return kind >= 0 && kind < COUNT_KINDS ? counts[kind] : 0;
  }
}
int model_max_live(void) { return max_live; }
int model_max_granules(void) { return max_granules; }

int model_quiet(void) {
  for (long long id = read_head; id < read_next; id++) {
    read_t *r = read_of(id);
    if (r && !r->discarded && !r->closed) return 0;
  }
  for (long long id = piece_low; id < piece_next; id++) {
    piece_t *p = piece_of(id);
    if (p && p->state == P_LIVE) return 0;
  }
  for (int t = 0; t < 256; t++)
    if (tag_quarantine[t] > cycle_now) return 0;
  return sendq_count == 0 && cpl_head == cpl_next && abort_count == 0;
}

#ifdef __cplusplus
}
#endif
