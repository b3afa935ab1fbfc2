/* Stimulus of the read path testbench: requester and builder on X, completer on Y */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "read_path.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LINK_TLPS 4096
#define MAX_CYCLES 1000000

typedef struct {
  const char *name;
  int reads;
  int push_rate;       /* percent per cycle */
  int length_mode;     /* 0 any, 1 small, 2 whole 4 KB, 3 one DW */
  int addr64;          /* percent of reads above 4 GB */
  int mrrs;            /* code, or -1 to change at random */
  int mps;             /* code, or -1 to change at random */
  int mps_shrink;      /* MPS 256 until the middle of the run, then 128 */
  int split64;         /* percent of pieces split at 64-byte boundaries */
  int delay_max;       /* completion delay after issue */
  int poison, ur, ca, partial, silent, late, tie, bad; /* percent of pieces */
  int piece_ready;     /* percent */
  int rcpl_ready;      /* percent */
  int timeout_us;
  int tick;            /* cycles per microsecond */
  int x_resets, y_resets, global_resets, containments, bme_lows;
  int fill;            /* hold every answer until this many pieces are live */
  int fill_granules;   /* or until this many granules are held */
  int relaxed;         /* percent of reads with Relaxed Ordering */
  int retire_stalls;   /* posted retirement stalls */
  int record_lag;      /* most cycles from an end beat to its record, 1 when left out */
  int stale_lead;      /* percent of split pieces led by a malformed first completion */
  int ext_lows;        /* windows with Extended Tag Field Enable clear */
  int ext_low_max;     /* longest of them, in cycles */
} profile_t;

static const profile_t profiles[] = {
    /* name       reads rate len a64 mrrs mps shr s64 dly poi ur ca par sil late tie bad prdy rrdy tmo tick xr yr gr con bme fill fg ro st lag */
    {"random",      900, 20, 0, 30, -1, -1, 0, 40, 400, 4, 3, 3, 3, 2, 2, 0, 6, 70, 60, 60, 24, 1, 1, 1, 1, 2, 0, 0, 20, 4, 0, 0, 2, 400},
    {"sizes",       700, 25, 0, 50, -1, -1, 0, 30, 200, 0, 0, 0, 0, 0, 0, 0, 0, 80, 80, 200, 16, 0, 0, 0, 0, 0, 0, 0, 10, 2},
    {"fill",        400, 60, 3, 20, 0, 0, 0, 0, 40, 0, 0, 0, 0, 0, 0, 0, 0, 100, 70, 400, 16, 0, 0, 0, 0, 0, 128, 0, 0, 0},
    {"buffer",       60, 30, 2, 20, 5, 1, 0, 50, 60, 0, 0, 0, 0, 0, 0, 0, 0, 100, 50, 400, 16, 0, 0, 0, 0, 0, 0, 128, 0, 0},
    {"split",       600, 20, 0, 30, 1, 1, 0, 60, 800, 0, 0, 0, 0, 0, 0, 0, 0, 80, 40, 200, 16, 0, 0, 0, 0, 0, 0, 0, 30, 4},
    {"lag",         600, 20, 0, 30, 2, 1, 0, 100, 10, 0, 0, 0, 0, 0, 0, 0, 0, 80, 40, 200, 16, 0, 0, 0, 0, 0, 0, 0, 30, 4, 5},
    {"poison",      400, 20, 0, 30, -1, -1, 0, 40, 300, 25, 0, 0, 0, 0, 0, 0, 0, 80, 60, 200, 16, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {"status",      500, 20, 0, 30, 0, 1, 0, 40, 300, 0, 12, 12, 10, 0, 0, 0, 0, 80, 60, 200, 16, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {"timeout",     300, 10, 0, 30, 1, 1, 0, 30, 300, 0, 0, 0, 0, 12, 12, 0, 0, 80, 60, 50, 20, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {"bad",         500, 20, 0, 30, -1, -1, 0, 40, 300, 3, 0, 0, 0, 0, 0, 0, 40, 80, 60, 200, 16, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {"tie",         300, 10, 1, 30, 1, 1, 0, 0, 0, 0, 0, 0, 0, 5, 0, 60, 0, 100, 80, 50, 20, 0, 0, 0, 0, 0, 0, 0, 0, 0},
    {"mps",         500, 20, 0, 30, 3, -1, 1, 40, 300, 0, 0, 0, 0, 0, 0, 0, 0, 80, 30, 200, 16, 0, 0, 0, 0, 0, 0, 0, 20, 0},
    {"reset_y",     600, 20, 0, 30, -1, -1, 0, 40, 400, 2, 2, 2, 0, 0, 0, 0, 4, 80, 60, 80, 16, 0, 4, 0, 0, 0, 0, 0, 10, 0},
    {"reset_x",     600, 20, 0, 30, -1, -1, 0, 40, 400, 2, 2, 2, 0, 0, 0, 0, 4, 80, 60, 80, 16, 4, 0, 0, 0, 0, 0, 0, 10, 0},
    {"reset_all",   600, 20, 0, 30, -1, -1, 0, 40, 400, 2, 2, 2, 0, 0, 0, 0, 4, 80, 60, 80, 16, 0, 0, 3, 0, 0, 0, 0, 10, 0},
    {"containment", 500, 20, 0, 30, -1, -1, 0, 40, 500, 0, 0, 0, 0, 0, 0, 0, 0, 80, 60, 80, 16, 0, 0, 0, 4, 0, 0, 0, 0, 0},
    {"bme",         500, 20, 0, 30, -1, -1, 0, 40, 300, 0, 0, 0, 0, 0, 0, 0, 0, 80, 60, 200, 16, 0, 0, 0, 0, 6, 0, 0, 0, 0},
    {"soak",       4000, 20, 0, 30, -1, -1, 0, 40, 400, 4, 3, 3, 3, 2, 2, 2, 6, 70, 60, 60, 24, 4, 4, 2, 4, 6, 0, 0, 20, 8, 0, 0, 6, 600},
    {"backpressure", 400, 30, 0, 30, -1, -1, 0, 40, 300, 2, 1, 1, 1, 0, 0, 0, 2, 30, 5, 400, 16, 0, 0, 0, 0, 0, 0, 0, 20, 2},
    {"fast",        1500, 90, 1, 30, -1, -1, 0, 50, 20, 2, 1, 1, 1, 0, 0, 0, 2, 100, 100, 400, 16, 0, 0, 0, 0, 0, 0, 0, 20, 0},
    {"stamps",      500, 20, 1, 30, 0, 0, 0, 20, 100, 0, 0, 0, 0, 0, 0, 0, 0, 90, 90, 200, 16, 0, 0, 0, 0, 0, 0, 0, 30, 20},
    {"stale",       300, 20, 0, 30, 2, 1, 0, 30, 200, 0, 0, 0, 0, 0, 0, 0, 0, 80, 60, 200, 16, 0, 0, 0, 0, 0, 0, 0, 20, 0, 0, 50},
    {"ext_tag",    1500, 30, 0, 30, -1, -1, 0, 40, 300, 2, 2, 2, 2, 2, 2, 0, 4, 30, 60, 60, 16, 1, 1, 0, 2, 2, 0, 0, 20, 4, 0, 0, 40, 1500},
    {"prefix",       10, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 100, 100, 400, 16, 0, 0, 0, 0, 0, 0, 0, 0, 0},
};

typedef struct {
  uint32_t dw[80];
  int ndw;          /* header, payload and digest */
  int poisoned;
  int malformed;
  long long due;
  long long piece;  /* issue serial of the piece, -1 for a stray TLP */
  int yreset_gen;
  int stale_lead;   /* malformed first completion with the second one right behind it */
} tlp_t;

static const profile_t *prof;
static uint64_t rng_state;
static long long cycle_now;
static int finished;

/* Links and timers */
static tlp_t link_q[LINK_TLPS];
static int link_count;
static tlp_t current;
static int current_beat, current_active;
typedef struct {
  long long due;
  long long piece;
  int poisoned, malformed, stamp;
  uint32_t header[3];
} record_t;
#define RECORDS 8
static record_t records[RECORDS];
static int record_head, record_count;
static int current_stamp;
static long long stacked_starts;  /* start beats behind two or more records of their piece */
static long long last_end = -1000;
static long long stale_leads;

/* Counts and state */
static long long abs_fwd_arrival, abs_fwd_retire, abs_ret_arrival, abs_ret_retire;
static int x_credits = 32;
static int reads_pushed;
static long long piece_serial;
static int time_us;
static int mrrs = 1, mps = 1, bme = 1, containment;
static int x_reset_left, y_reset_left, global_reset_left, contain_left, bme_low_left;
static int x_resets_done, y_resets_done, global_resets_done, containments_done, bme_lows_done;
static int ext_low_left, ext_lows_done;
static long long next_ext_event;
static long long next_event;
static int after_x_reset, after_y_reset;
static int retire_stall;
static int contain_age;
static int yreset_gen;
static int held_answers;
static long long fill_reached = -1;
static long long drain_start = -1;
static int stim_errors;
static int bus, device;

/* Cycles from the tick that makes a piece due to its timeout event, learnt from the unit */
static long long tag_issue[256];
static long long tag_serial[256];
static long long timeout_latency = -1;

/* Builder stand-in on X */
typedef struct {
  int row, lane, length;
} accepted_t;
static accepted_t accepted[1024];
static int accepted_head, accepted_count;
static int rows_left, read_row, sending;
static long long sent_at = -1;

static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}
static int range(int low, int high) { return low + (int)(rnd() % (uint32_t)(high - low + 1)); }
static int chance(int percent) { return (int)(rnd() % 100) < percent; }


void stim_init(const char *test, unsigned seed) {
  prof = &profiles[0];
  for (size_t i = 0; i < sizeof(profiles) / sizeof(profiles[0]); i++)
    if (strcmp(test, profiles[i].name) == 0) prof = &profiles[i];
  if (strcmp(prof->name, test) != 0) {
    printf("ERROR unknown test %s\n", test);
    stim_errors++;
  }
  rng_state = 0x2545F4914F6CDD1Dull ^ ((uint64_t)seed * 0x9E3779B97F4A7C15ull);
  if (!rng_state) rng_state = 1;
  bus = range(0, 255);
  device = range(0, 31);
  next_event = range(1000, 3000);
  next_ext_event = range(500, 2000);
  global_reset_left = 4;
}

/* Completions of one piece, as a completer would send them */
static void queue_tlp(const tlp_t *t) {
  int at = link_count;
  if (link_count == LINK_TLPS) return;
  /* Keep the queue ordered by due cycle, stable for equal cycles */
  while (at > 0 && link_q[at - 1].due > t->due) {
    link_q[at] = link_q[at - 1];
    at--;
  }
  link_q[at] = *t;
  link_count++;
}

static void make_cpl(tlp_t *t, int status, int byte_count, int lower, int tag, int tc, int attr,
                     int dws, uint64_t first_dw, long long serial, int requester) {
  memset(t, 0, sizeof(*t));
  t->dw[0] = ((dws ? 2u : 0u) << 29) | (0x0Au << 24) | ((uint32_t)tc << 20) |
             ((uint32_t)((attr >> 2) & 1) << 18) | ((uint32_t)(attr & 3) << 12) |
             (uint32_t)(dws & 0x3FF);
  t->dw[1] = ((uint32_t)rnd() & 0xFFFF0000u) | ((uint32_t)status << 13) |
             (uint32_t)(byte_count & 0xFFF);
  t->dw[2] = ((uint32_t)requester << 16) | ((uint32_t)tag << 8) | (uint32_t)(lower & 0x7F);
  for (int j = 0; j < dws; j++) t->dw[3 + j] = rp_hash((uint32_t)serial, (uint32_t)(first_dw + j));
  t->ndw = 3 + dws;
  t->piece = serial;
  t->yreset_gen = yreset_gen;
}

static void plan_piece(long long cycle, uint64_t addr, int dws, int first_be, int last_be,
                       int tag, int tc, int attr) {
  long long serial = piece_serial++;
  uint64_t first_byte = addr + ((dws == 1 && first_be == 0) ? 0 : rp_first_offset(first_be));
  int total = rp_byte_count(dws, first_be, last_be);
  uint64_t end_byte = first_byte + total;
  uint64_t end_dw = addr / 4 + dws;
  int requester = (bus << 8) | (device << 3);
  long long due = cycle + range(8, prof->delay_max + 8);
  int draw = range(0, 99);
  int silent = 0, status = ST_SC, partial = 0, late = 0, tie = 0, poison_at = -1;
  int split64 = chance(prof->split64);
  int stale_lead = prof->stale_lead && chance(prof->stale_lead);
  int have_lead = 0;
  long long lead_due = 0;
  tlp_t lead;
  tlp_t t;

  if (draw < prof->silent) silent = 1;
  else if ((draw -= prof->silent) < prof->late) late = 1;
  else if ((draw -= prof->late) < prof->ur) status = ST_UR;
  else if ((draw -= prof->ur) < prof->ca) status = ST_CA;
  else if ((draw -= prof->ca) < prof->tie) tie = 1;
  if (status != ST_SC && chance(prof->partial * 4)) partial = 1;
  if (chance(prof->poison)) poison_at = range(0, 3);
  if (held_answers) due += 100000000LL;
  if (late) due = cycle + (long long)prof->timeout_us * prof->tick + range(prof->tick, 4 * prof->tick);
  if (silent) return;

  /* Cut into completions at 64-byte or RCB boundaries, at most 256 bytes each */
  uint64_t next = first_byte;
  int left = total;
  int index = 0;
  while (left > 0) {
    uint64_t start_dw = next / 4;
    uint64_t stop;
    int block = split64 ? 64 : 128;
    int blocks = range(1, split64 ? 4 : 2);
    stop = (next / block + blocks) * block;
    if ((stop - start_dw * 4) > 256) stop = (start_dw * 4 / 64 + 4) * 64;
    if (stop >= end_byte) stop = end_byte;
    if (status != ST_SC && (!partial || index > 0 || stop == end_byte)) break;
    {
      uint64_t stop_dw = (stop + 3) / 4;
      int count = (int)(stop_dw - start_dw);
      if (stop_dw > end_dw) count = (int)(end_dw - start_dw);
      make_cpl(&t, ST_SC, left, (int)(next & 0x7F), tag, tc, attr, count, start_dw, serial,
               requester);
      t.due = due;
      if (index == poison_at || (poison_at >= 0 && stop == end_byte && index < poison_at)) {
        t.poisoned = 1;
        if (chance(50)) t.dw[0] |= 1u << 14;
      }
      if (tie && stop == end_byte) {
        /* Aim the record at the cycle the timeout fires, once that is known */
        long long target = cycle + (long long)prof->timeout_us * prof->tick - range(-prof->tick, prof->tick) - 4;
        if (timeout_latency >= 0)
          target = (cycle / prof->tick + prof->timeout_us) * prof->tick + timeout_latency - 1 +
                   range(-3, 2);
        t.due = target > due ? target : due;
      }
      /* Faults ahead of the good completion */
      if (chance(prof->bad)) {
        tlp_t bad = t;
        int kind = range(0, 9);
        bad.due = t.due;
        switch (kind) {
          case 0: bad.dw[2] ^= 0x01000000u; break;                     /* requester ID */
          case 1: bad.dw[2] = (bad.dw[2] & ~0xFF00u) | ((uint32_t)range(0, 255) << 8); break;
          case 2: bad.dw[1] = (bad.dw[1] & ~0xFFFu) | (uint32_t)((left + 4) & 0xFFF); break;
          case 3: bad.dw[2] ^= 0x04u; break;                           /* lower address */
          case 4:                                                      /* overrun */
            if (bad.ndw < 3 + 64) {
              bad.dw[bad.ndw] = rnd();
              bad.ndw++;
              bad.dw[0] = (bad.dw[0] & ~0x3FFu) | (uint32_t)(bad.ndw - 3);
            }
            break;
          case 5: bad.dw[0] = (bad.dw[0] & ~(0x1Fu << 24)) | (0x0Bu << 24); break; /* locked */
          case 6: bad.dw[0] &= ~(7u << 29); bad.ndw = 3; bad.dw[1] = (bad.dw[1] & ~(7u << 13)) | (ST_CRS << 13); break;
          case 7: bad.malformed = 1; bad.ndw = bad.ndw > 4 ? bad.ndw - 1 : bad.ndw; break;
          case 8: {                                                    /* T9 or T8 */
            int high = range(1, 3);
            bad.dw[0] |= ((uint32_t)(high >> 1) << 23) | ((uint32_t)(high & 1) << 19);
            break;
          }
          default: bad.dw[1] = (bad.dw[1] & ~(7u << 13)) | (ST_SC << 13); bad.dw[0] &= ~(7u << 29); bad.ndw = 3; break;
        }
        queue_tlp(&bad);
      }
      /* A malformed copy of the first completion goes ahead with the second one right
         behind it, and the good completions follow later */
      if (stale_lead && index == 0 && stop < end_byte) {
        lead = t;
        lead.malformed = 1;
        lead.stale_lead = 1;
        lead.ndw = lead.ndw > 4 ? lead.ndw - 1 : lead.ndw;
        lead_due = t.due;
        have_lead = 1;
        t.due += range(20, 60);
      } else if (have_lead && index == 1) {
        tlp_t second = t;
        lead.due = lead_due;
        second.due = lead_due;
        queue_tlp(&lead);
        queue_tlp(&second);
        stale_leads++;
      }
      queue_tlp(&t);
      if (chance(prof->bad / 2)) {
        tlp_t dup = t;
        dup.due = t.due + range(0, 40);
        queue_tlp(&dup);
      }
      left -= (int)(stop - next);
      next = stop;
      due = t.due + range(0, prof->delay_max / 4 + 1);
      index++;
    }
  }
  if (status != ST_SC && left > 0) {
    make_cpl(&t, status, left, (int)(next & 0x7F), tag, tc, attr, 0, 0, serial, requester);
    t.due = due;
    queue_tlp(&t);
  }
  if (late || (prof->timeout_us < 100 && chance(prof->bad))) {
    /* A stale copy of the first completion, long after the timeout */
    make_cpl(&t, ST_SC, total, (int)(first_byte & 0x7F), tag, tc, attr,
             (int)((((first_byte / 64 + 1) * 64 < end_byte ? (first_byte / 64 + 1) * 64 : end_byte) + 3) / 4 - first_byte / 4),
             first_byte / 4, serial, requester);
    t.due = cycle + (long long)prof->timeout_us * prof->tick + range(1, 3) * prof->tick;
    queue_tlp(&t);
  }
}

/* One beat of the completion link, and the records in completion order, one cycle after
   the end beat or up to the profile's lag later */
static void drive_link(long long cycle, int *in, int *beat, int *header) {
  in[IN_BEAT_VALID] = 0;
  in[IN_CPL_VALID] = 0;
  if (record_count > 0 && cycle >= records[record_head].due) {
    const record_t *r = &records[record_head];
    in[IN_CPL_VALID] = 1;
    in[IN_CPL_POISONED] = r->poisoned;
    in[IN_CPL_MALFORMED] = r->malformed;
    in[IN_CPL_STAMP] = r->stamp;
    for (int i = 0; i < 3; i++) header[i] = (int)r->header[i];
    header[3] = 0;
    record_head = (record_head + 1) % RECORDS;
    record_count--;
  }
  /* A stray completion on a tag just issued again would arrive before any completer could
     answer the new piece, so it waits */
  if (!current_active && link_count > 0 && link_q[0].due <= cycle) {
    int tag = (link_q[0].dw[2] >> 8) & 0xFF;
    if (link_q[0].piece != tag_serial[tag] && cycle - tag_issue[tag] < 16) {
      tlp_t t = link_q[0];
      memmove(link_q, link_q + 1, sizeof(tlp_t) * (size_t)(link_count - 1));
      link_count--;
      t.due = cycle + 16;
      queue_tlp(&t);
    }
  }
  /* The lead completion starts on an idle link with no record pending, so it is the only
     completion in intake when its record fails it */
  if (!current_active && link_count > 0 && link_q[0].due <= cycle && link_q[0].stale_lead &&
      (record_count > 0 || cycle - last_end < 4))
    return;
  if (!current_active && link_count > 0 && link_q[0].due <= cycle) {
    current = link_q[0];
    memmove(link_q, link_q + 1, sizeof(tlp_t) * (size_t)(link_count - 1));
    link_count--;
    current_active = 1;
    current_beat = 0;
  }
  if (!current_active) return;
  if (current_beat > 0 && chance(10)) return;

  {
    int beats = (current.ndw + 15) / 16;
    uint64_t valid = ~0ull;
    in[IN_BEAT_VALID] = 1;
    in[IN_BEAT_SOP] = current_beat == 0;
    in[IN_BEAT_EOP] = current_beat == beats - 1;
    for (int lane = 0; lane < 16; lane++) {
      int index = current_beat * 16 + lane;
      beat[lane] = index < current.ndw ? (int)current.dw[index] : (int)rnd();
    }
    if (current_beat == 0) {
      int same = 0;
      for (int i = 0; i < record_count; i++)
        if (current.piece >= 0 && records[(record_head + i) % RECORDS].piece == current.piece)
          same++;
      if (same >= 2) stacked_starts++;
      current_stamp = (int)(abs_ret_arrival & 0xFF);
    }
    if (in[IN_BEAT_EOP]) {
      int lanes = current.ndw - current_beat * 16;
      record_t *r = &records[(record_head + record_count) % RECORDS];
      valid = lanes >= 16 ? ~0ull : ((1ull << (4 * lanes)) - 1);
      r->due = cycle + (prof->record_lag > 1 ? range(1, prof->record_lag) : 1);
      /* The second completion's start beat is then in stage 2 when the lead's record
         fails the lead */
      if (current.stale_lead) r->due = cycle + 2;
      if (record_count > 0 && r->due <= records[(record_head + record_count - 1) % RECORDS].due)
        r->due = records[(record_head + record_count - 1) % RECORDS].due + 1;
      r->piece = current.piece;
      r->poisoned = current.poisoned && ((current.dw[0] >> 30) & 1);
      r->malformed = current.malformed;
      r->stamp = current_stamp;
      for (int i = 0; i < 3; i++) r->header[i] = current.dw[i];
      if (record_count < RECORDS) {
        record_count++;
      } else {
        printf("ERROR cycle %lld: more than %d completion records pending\n", cycle, RECORDS);
        stim_errors++;
      }
      current_active = 0;
      last_end = cycle;
    }
    in[IN_BEAT_BV_LO] = (int)(uint32_t)valid;
    in[IN_BEAT_BV_HI] = (int)(uint32_t)(valid >> 32);
    current_beat++;
  }
}

/* A new read from X's translator */
static void push_read(int *in) {
  int length, offset, first_be, last_be;
  uint64_t addr;
  switch (prof->length_mode) {
    case 1: length = range(1, 40); break;
    case 2: length = 1024; break;
    case 3: length = 1; break;
    default:
      length = chance(15) ? 1 : chance(20) ? 1024 : chance(50) ? range(1, 64) : range(1, 1024);
  }
  offset = length == 1024 ? 0 : range(0, 1024 - length);
  if (chance(20)) offset = (offset / 32) * 32;
  if (offset + length > 1024) offset = 1024 - length;
  addr = ((uint64_t)rnd() << 12) & 0xFFFFF000ull;
  if (chance(prof->addr64)) addr |= (uint64_t)range(1, 0x7FFFFFFF) << 32;
  addr += (uint64_t)offset * 4;
  if (length == 1) {
    first_be = range(0, 15);
    last_be = 0;
  } else if (chance(70)) {
    static const int firsts[4] = {15, 14, 12, 8}, lasts[4] = {15, 7, 3, 1};
    first_be = firsts[range(0, 3)];
    last_be = lasts[range(0, 3)];
  } else {
    /* The parser only refuses zero byte enables, so any other pattern can reach us */
    first_be = range(1, 15);
    last_be = range(1, 15);
  }
  in[IN_NP_VALID] = 1;
  in[IN_NP_ADDR_LO] = (int)(uint32_t)addr;
  in[IN_NP_ADDR_HI] = (int)(uint32_t)(addr >> 32);
  in[IN_NP_LENGTH] = length & 0x3FF;
  in[IN_NP_FIRST_BE] = first_be;
  in[IN_NP_LAST_BE] = last_be;
  in[IN_NP_RID] = range(0, 0xFFFF);
  in[IN_NP_TAG] = range(0, 1023);
  in[IN_NP_TC] = range(0, 7);
  in[IN_NP_ATTR] = range(0, 7) & (chance(prof->relaxed) ? 7 : 5);
  in[IN_NP_STAMP] = (int)((abs_fwd_arrival - (chance(30) ? range(0, 2) : 0)) & 0xFF);
  in[IN_NP_WINDOW] = range(0, 1);
  in[IN_NP_EPOCH] = range(0, 1);
  x_credits--;
  reads_pushed++;
}

/* Directed rounds of the prefix test. Each round pushes a one-DW read A and then a read B,
   and answers B's pieces so that B ends while A still waits for its data. Data of B that
   arrives after B has ended must not be returned. Answers count from A's issue. */
#define SCRIPT_ROUNDS 5
#define SCRIPT_PIECES 5
#define SCRIPT_NONE (-1)
#define SCRIPT_BME_AT 8
#define SCRIPT_BME_LOW 30

typedef struct {
  uint64_t b_addr;
  int b_length;
  int mrrs, mps;
  int bme_low;
  int hold_from, hold_to;  /* X's ready low in this window, after A's issue */
  int answer[SCRIPT_PIECES];
  int second[SCRIPT_PIECES]; /* the second half of a piece answered in two, or 0 */
  int status[SCRIPT_PIECES];
  int poisoned[SCRIPT_PIECES];
  int expect_count;
  int expect_status[2];
  int expect_length[2];
  int expect_byte_count[2];
  int expect_lower[2];
} script_round_t;

static const script_round_t script_rounds[SCRIPT_ROUNDS] = {
    /* B1's data comes 100 cycles after B2's UR */
    {0x1000, 64, 0, 1, 0, 0, 0, {210, 110, 10}, {0}, {ST_SC, ST_SC, ST_UR}, {0}, 1,
     {ST_UR}, {0}, {256}, {0}},
    /* The same with B1's completion poisoned */
    {0x1000, 64, 0, 1, 0, 0, 0, {210, 110, 10}, {0}, {ST_SC, ST_SC, ST_UR}, {0, 1, 0}, 1,
     {ST_UR}, {0}, {256}, {0}},
    /* Bus Master Enable is clear when B2 is due, so B ends with a dead entry */
    {0x1000, 64, 0, 1, 1, 0, 0, {210, 110, SCRIPT_NONE}, {0}, {ST_SC, ST_SC, ST_SC}, {0}, 1,
     {ST_CA}, {0}, {256}, {0}},
    /* B1 arrives before B3's UR and is returned, B2 and B4 arrive after it */
    {0x2000, 128, 0, 1, 0, 0, 0, {210, 5, 110, 10, 120}, {0},
     {ST_SC, ST_SC, ST_SC, ST_UR, ST_SC}, {0}, 2, {ST_SC, ST_UR}, {32, 0}, {512, 384}, {0, 0}},
    /* With 256-byte pieces and MPS 128, the first half of B1 is offered while X holds off,
       B2's UR ends B, and the second half of B1 arrives while the engine still sits on B1 */
    {0x3000, 128, 1, 0, 0, 15, 150, {5, 20, 40}, {0, 100}, {ST_SC, ST_SC, ST_UR}, {0}, 2,
     {ST_SC, ST_UR}, {32, 0}, {512, 384}, {0, 0}},
};

static int script_started;
static int script_push;
static int script_issued;
static long long script_base = -1;
static long long script_next = 300;
static long long script_push_at;
static int script_returns;
static int script_status[4], script_length[4], script_byte_count[4], script_lower[4];

static int scripted(void) { return strcmp(prof->name, "prefix") == 0; }

static int script_tag(int round, int read_b) {
  return ((round & 3) << 8) | (read_b ? 0x0F : 0x0B);
}

/* X's ready is held low in the round's window */
static int script_hold(long long cycle) {
  const script_round_t *r;
  if (!script_started || script_base < 0) return 0;
  r = &script_rounds[script_started - 1];
  return r->hold_to > 0 && cycle >= script_base + r->hold_from && cycle < script_base + r->hold_to;
}

/* B's completions of the round just finished against what the round expects */
static void script_check(void) {
  int round = script_started - 1;
  const script_round_t *r = &script_rounds[round];
  int ok = script_returns == r->expect_count;

  for (int i = 0; ok && i < r->expect_count; i++)
    ok = script_status[i] == r->expect_status[i] && script_length[i] == r->expect_length[i] &&
         script_byte_count[i] == r->expect_byte_count[i] && script_lower[i] == r->expect_lower[i];
  if (ok) {
    printf("prefix round %d: read B returned as expected\n", round);
    return;
  }
  printf("ERROR prefix round %d: read B returned %d completions, expected %d\n", round,
         script_returns, r->expect_count);
  for (int i = 0; i < script_returns && i < 4; i++)
    printf("  seen status %d length %d byte count %d lower address %02x\n", script_status[i],
           script_length[i], script_byte_count[i], script_lower[i]);
  for (int i = 0; i < r->expect_count; i++)
    printf("  expected status %d length %d byte count %d lower address %02x\n",
           r->expect_status[i], r->expect_length[i], r->expect_byte_count[i], r->expect_lower[i]);
  stim_errors++;
}

static void script_push_read(int *in, uint64_t addr, int length, int last_be, int tag) {
  in[IN_NP_VALID] = 1;
  in[IN_NP_ADDR_LO] = (int)(uint32_t)addr;
  in[IN_NP_ADDR_HI] = 0;
  in[IN_NP_LENGTH] = length & 0x3FF;
  in[IN_NP_FIRST_BE] = 15;
  in[IN_NP_LAST_BE] = last_be;
  in[IN_NP_RID] = 0x0100;
  in[IN_NP_TAG] = tag;
  in[IN_NP_STAMP] = (int)(abs_fwd_arrival & 0xFF);
  x_credits--;
  reads_pushed++;
}

static void script_drive(long long cycle, int *in, int x_down) {
  const script_round_t *r;

  /* A round starts once the one before has drained */
  if (!script_push && script_started < SCRIPT_ROUNDS && cycle >= script_next && link_count == 0 &&
      !current_active && record_count == 0 && accepted_count == 0 && !sending && model_quiet()) {
    if (script_started > 0) script_check();
    script_started++;
    script_push = 2;
    script_issued = 0;
    script_base = -1;
    script_returns = 0;
    script_next = cycle + 400;
    script_push_at = cycle + 16;
  }
  if (!script_started) return;
  r = &script_rounds[script_started - 1];
  mrrs = r->mrrs;
  mps = r->mps;
  in[IN_MRRS] = mrrs;
  in[IN_MPS] = mps;

  /* The sizes settle before A is pushed */
  if (script_push && cycle >= script_push_at && !x_down && x_credits > 0) {
    if (script_push == 2)
      script_push_read(in, 0x800, 1, 0, script_tag(script_started - 1, 0));
    else
      script_push_read(in, r->b_addr, r->b_length, 15, script_tag(script_started - 1, 1));
    script_push--;
  }

  /* Y's egress stops after B1 until Bus Master Enable has been low */
  in[IN_PIECE_READY] = 1;
  if (r->bme_low && script_issued >= 2) {
    long long low_at = script_base + SCRIPT_BME_AT;
    if (cycle == low_at) bme_low_left = SCRIPT_BME_LOW;
    if (cycle <= low_at + SCRIPT_BME_LOW + 8) in[IN_PIECE_READY] = 0;
  }
}

/* Answers of the round's pieces, A first */
static void script_plan(long long cycle, uint64_t addr, int dws, int first_be, int last_be,
                        int tag, int tc, int attr) {
  const script_round_t *r = &script_rounds[script_started - 1];
  long long serial = piece_serial++;
  int index = script_issued++;
  int total = rp_byte_count(dws, first_be, last_be);
  uint64_t first_byte = addr + ((dws == 1 && first_be == 0) ? 0 : rp_first_offset(first_be));
  int requester = (bus << 8) | (device << 3);
  tlp_t t;

  if (index == 0) script_base = cycle;
  if (index >= SCRIPT_PIECES || r->answer[index] == SCRIPT_NONE) return;
  if (r->second[index] > 0) {
    int half = dws / 2;
    make_cpl(&t, ST_SC, total, (int)(first_byte & 0x7F), tag, tc, attr, half, addr / 4, serial,
             requester);
    t.due = script_base + r->answer[index];
    queue_tlp(&t);
    make_cpl(&t, ST_SC, total - 4 * half, (int)((first_byte + 4 * half) & 0x7F), tag, tc, attr,
             dws - half, addr / 4 + half, serial, requester);
    t.due = script_base + r->second[index];
    queue_tlp(&t);
    return;
  }
  if (r->status[index] == ST_SC)
    make_cpl(&t, ST_SC, total, (int)(first_byte & 0x7F), tag, tc, attr, dws, addr / 4, serial,
             requester);
  else
    make_cpl(&t, r->status[index], total, (int)(first_byte & 0x7F), tag, tc, attr, 0, 0, serial,
             requester);
  if (r->poisoned[index]) {
    t.poisoned = 1;
    t.dw[0] |= 1u << 14;
  }
  t.due = script_base + r->answer[index];
  queue_tlp(&t);
}

/* What the round sees toward X and on the event outputs */
static void script_observe(long long cycle, const int *in, const int *out) {
  if (!script_started) return;
  if (out[OUT_RCPL_VALID] && in[IN_RCPL_READY] && in[IN_REQ_RST_N] &&
      (out[OUT_RCPL_TAG] & 0x3FF) == script_tag(script_started - 1, 1)) {
    if (script_returns < 4) {
      script_status[script_returns] = out[OUT_RCPL_STATUS] & 7;
      script_length[script_returns] = out[OUT_RCPL_LENGTH] & 0x7F;
      script_byte_count[script_returns] = out[OUT_RCPL_BYTE_COUNT] & 0xFFF;
      script_lower[script_returns] = out[OUT_RCPL_LOWER_ADDR] & 0x7F;
    }
    script_returns++;
  }
  /* Data that arrives after its read has ended is dropped without any report */
  if (out[OUT_EV_CPL_VALID]) {
    printf("ERROR cycle %lld: completion event of type %d in prefix round %d\n", cycle,
           out[OUT_EV_CPL_TYPE], script_started - 1);
    stim_errors++;
  }
}

/* Posted queue counts of both directions */
static void drive_counts(int *in, int x_down, int y_down) {
  if (retire_stall > 0) retire_stall--;
  else if (prof->retire_stalls && chance(1) && chance(10)) retire_stall = range(50, 600);

  if (!x_down && !y_down) {
    if (chance(8) && abs_fwd_arrival - abs_fwd_retire < 64 &&
        abs_fwd_arrival - model_oldest_fwd_stamp() < 150)
      abs_fwd_arrival++;
    if (chance(8) && abs_ret_arrival - abs_ret_retire < 64 &&
        abs_ret_arrival - model_oldest_ret_stamp() < 150)
      abs_ret_arrival++;
    if (!retire_stall && abs_fwd_retire < abs_fwd_arrival && chance(12)) abs_fwd_retire++;
    if (!retire_stall && abs_ret_retire < abs_ret_arrival && chance(12)) abs_ret_retire++;
  } else {
    /* Records of a port in reset are discarded, which retires them */
    abs_fwd_retire = abs_fwd_arrival;
    abs_ret_retire = abs_ret_arrival;
  }
  in[IN_FWD_ARRIVAL] = (int)(abs_fwd_arrival & 0xFF);
  in[IN_FWD_RETIRE] = (int)(abs_fwd_retire & 0xFF);
  in[IN_RET_ARRIVAL] = (int)(abs_ret_arrival & 0xFF);
  in[IN_RET_RETIRE] = (int)(abs_ret_retire & 0xFF);
}

static void drop_link(int keep_stale) {
  int kept = 0;
  for (int i = 0; i < link_count; i++) {
    if (keep_stale && kept < 3 && chance(30)) {
      link_q[kept] = link_q[i];
      link_q[kept].due = cycle_now + range(40, 400);
      kept++;
    }
  }
  link_count = kept;
  current_active = 0;
  record_count = 0;
}

int stim_drive(long long cycle, int *in, int *beat, int *header) {
  int x_down, y_down, global_down;
  cycle_now = cycle;
  memset(in, 0, sizeof(int) * IN_COUNT);
  memset(beat, 0, sizeof(int) * 16);
  memset(header, 0, sizeof(int) * 4);

  /* Resets, containment and Bus Master Enable windows */
  /* A reset of Y mostly lands inside a completion on the link */
  if (cycle >= next_event && drain_start < 0 && !x_reset_left && !y_reset_left &&
      !global_reset_left && !contain_left && !bme_low_left &&
      (current_active || chance(5))) {
    int wanted[5], count = 0, choice;
    next_event = cycle + range(500, 2500);
    if (x_resets_done < prof->x_resets) wanted[count++] = 0;
    if (y_resets_done < prof->y_resets) wanted[count++] = 1;
    if (global_resets_done < prof->global_resets) wanted[count++] = 2;
    if (containments_done < prof->containments) wanted[count++] = 3;
    if (bme_lows_done < prof->bme_lows) wanted[count++] = 4;
    choice = count ? wanted[range(0, count - 1)] : -1;
    if (choice == 0) {
      x_reset_left = range(1, 12);
      x_resets_done++;
    } else if (choice == 1) {
      y_reset_left = range(1, 12);
      y_resets_done++;
    } else if (choice == 2) {
      global_reset_left = range(1, 6);
      global_resets_done++;
    } else if (choice == 3) {
      contain_left = range(50, 1200);
      containments_done++;
    } else if (choice == 4) {
      bme_low_left = range(1, 200);
      bme_lows_done++;
    }
  }
  global_down = global_reset_left > 0;
  x_down = global_down || x_reset_left > 0;
  y_down = global_down || y_reset_left > 0;
  in[IN_RST_N] = !global_down;
  in[IN_REQ_RST_N] = !x_down;
  in[IN_CPL_RST_N] = !y_down;
  containment = contain_left > 0;
  bme = bme_low_left == 0;

  /* Extended Tag Field Enable windows, apart from the others so that they overlap them.
     Some are a few cycles long, to fall while a piece waits at the arbiter. */
  if (ext_lows_done < prof->ext_lows && !ext_low_left && cycle >= next_ext_event) {
    ext_low_left = chance(40) ? range(1, 8) : range(50, prof->ext_low_max);
    next_ext_event = cycle + ext_low_left + range(300, 3000);
    ext_lows_done++;
  }
  in[IN_EXT_TAG] = ext_low_left == 0;
  if (global_down) {
    drop_link(0);
    x_credits = 32;
    accepted_count = 0;
    rows_left = 0;
    sending = 0;
    sent_at = -1;
  }
  if (y_down && !global_down) drop_link(1);
  if (x_down) {
    x_credits = 32;
    accepted_count = 0;
    rows_left = 0;
    sending = 0;
    sent_at = -1;
  }

  /* Configuration */
  if (prof->mrrs >= 0) mrrs = prof->mrrs;
  else if (chance(1) && chance(20)) mrrs = range(0, 5);
  if (prof->mps_shrink) mps = reads_pushed < prof->reads / 2 ? 1 : 0;
  else if (prof->mps >= 0) mps = prof->mps;
  else if (chance(1) && chance(20)) mps = chance(20) ? range(2, 7) : range(0, 1);
  in[IN_MRRS] = mrrs;
  in[IN_MPS] = mps;
  in[IN_BME] = bme;
  in[IN_BUS] = bus;
  in[IN_DEVICE] = device;
  in[IN_CONTAINMENT] = containment;
  in[IN_TIMEOUT_US] = prof->timeout_us;
  if (cycle % prof->tick == 0) {
    time_us = (time_us + 1) & 0xFFFF;
    in[IN_US_TICK] = 1;
  }
  in[IN_TIME_US] = time_us;

  drive_counts(in, x_down, y_down);

  /* Egress of Y and the completer */
  in[IN_PIECE_READY] = !y_down && (after_y_reset || chance(prof->piece_ready));
  if (!y_down) drive_link(cycle, in, beat, header);

  /* Reads from X: one in the first cycle after a reset of either port */
  if (scripted()) {
    if (!y_down) script_drive(cycle, in, x_down);
  } else if (!x_down && !containment && x_credits > 0 && reads_pushed < prof->reads &&
      (after_x_reset || after_y_reset || chance(prof->push_rate)))
    push_read(in);
  else if (!x_down && containment && contain_age < 8 && x_credits > 0 &&
           reads_pushed < prof->reads && chance(25))
    push_read(in);
  contain_age = containment ? contain_age + 1 : 0;
  after_x_reset = 0;
  after_y_reset = 0;

  /* X's arbiter and builder */
  in[IN_RCPL_READY] = !x_down && chance(prof->rcpl_ready) && !(scripted() && script_hold(cycle));
  if (!x_down) {
    if (sending && rows_left > 0 && chance(70)) {
      in[IN_CBUF_RD_EN] = 1;
      in[IN_CBUF_RD_ROW] = read_row;
      read_row = (read_row + 1) % CBUF_ROWS;
      rows_left--;
      if (rows_left == 0) sent_at = cycle + 1 + range(0, 3);
    }
    if (sending && rows_left == 0 && sent_at >= 0 && cycle >= sent_at) {
      in[IN_RCPL_SENT] = 1;
      sending = 0;
      sent_at = -1;
    }
  }

  /* Timers of the windows */
  if (x_reset_left > 0 && --x_reset_left == 0) after_x_reset = 1;
  if (y_reset_left > 0 && --y_reset_left == 0) {
    after_y_reset = 1;
    yreset_gen++;
  }
  if (global_reset_left > 0 && --global_reset_left == 0 && cycle > 8) {
    after_x_reset = 1;
    after_y_reset = 1;
  }
  if (contain_left > 0) contain_left--;
  if (bme_low_left > 0) bme_low_left--;
  if (ext_low_left > 0) ext_low_left--;

  if (cycle >= MAX_CYCLES) {
    printf("ERROR cycle %lld: watchdog, the run did not drain\n", cycle);
    stim_errors++;
    return 1;
  }
  return finished;
}

/* Outputs of the cycle: pieces to answer, completions to read out, credits back */
void stim_observe(long long cycle, const int *in, const int *out, const int *event_header) {
  if (!in[IN_RST_N]) return;
  if (out[OUT_NP_RELEASE] && in[IN_REQ_RST_N]) x_credits++;
  if (x_credits > 32) {
    printf("ERROR cycle %lld: more than 32 non-posted credits returned\n", cycle);
    stim_errors++;
    x_credits = 32;
  }

  if (out[OUT_EV_TIMEOUT_VALID]) {
    int tag = (event_header[EVH_TIMEOUT + 1] >> 8) & 0xFF;
    long long due = (tag_issue[tag] / prof->tick + prof->timeout_us) * prof->tick;
    if (cycle - due >= 0 && cycle - due < 4 * prof->tick) timeout_latency = cycle - due;
  }
  if (out[OUT_PIECE_VALID] && in[IN_PIECE_READY] && in[IN_CPL_RST_N]) {
    tag_issue[out[OUT_PIECE_TAG] & 0xFF] = cycle;
    tag_serial[out[OUT_PIECE_TAG] & 0xFF] = piece_serial;
  }
  if (out[OUT_PIECE_VALID] && in[IN_PIECE_READY] && in[IN_CPL_RST_N]) {
    uint64_t addr = ((uint64_t)(uint32_t)out[OUT_PIECE_ADDR_HI] << 32) |
                    (uint32_t)out[OUT_PIECE_ADDR_LO];
    int dws = out[OUT_PIECE_LENGTH] & 0x3FF ? out[OUT_PIECE_LENGTH] & 0x3FF : 1024;
    if (in[IN_CONTAINMENT]) {
      piece_serial++;
    } else if (scripted()) {
      script_plan(cycle, addr, dws, out[OUT_PIECE_FIRST_BE] & 15, out[OUT_PIECE_LAST_BE] & 15,
                  out[OUT_PIECE_TAG] & 0xFF, out[OUT_PIECE_TC] & 7, out[OUT_PIECE_ATTR] & 7);
    } else {
      plan_piece(cycle, addr, dws, out[OUT_PIECE_FIRST_BE] & 15, out[OUT_PIECE_LAST_BE] & 15,
                 out[OUT_PIECE_TAG] & 0xFF, out[OUT_PIECE_TC] & 7, out[OUT_PIECE_ATTR] & 7);
    }
  }

  /* Held answers are released once the unit has filled up */
  if ((prof->fill || prof->fill_granules) && !held_answers && fill_reached < 0) held_answers = 1;
  if (held_answers && fill_reached < 0 &&
      ((prof->fill && model_max_live() >= prof->fill) ||
       (prof->fill_granules && model_max_granules() >= prof->fill_granules) ||
       (reads_pushed >= prof->reads && cycle > 50000)))
    fill_reached = cycle;
  if (held_answers && fill_reached >= 0 && cycle > fill_reached + 300) {
    held_answers = 0;
    for (int i = 0; i < link_count; i++)
      if (link_q[i].due > 50000000LL) link_q[i].due -= 100000000LL - 300;
    for (int i = 1; i < link_count; i++) {
      tlp_t t = link_q[i];
      int at = i;
      while (at > 0 && link_q[at - 1].due > t.due) {
        link_q[at] = link_q[at - 1];
        at--;
      }
      link_q[at] = t;
    }
  }

  if (scripted()) script_observe(cycle, in, out);

  if (out[OUT_RCPL_VALID] && in[IN_RCPL_READY] && in[IN_REQ_RST_N] && accepted_count < 1024) {
    accepted_t *a = &accepted[(accepted_head + accepted_count++) % 1024];
    a->row = out[OUT_RCPL_ROW] & (CBUF_ROWS - 1);
    a->lane = out[OUT_RCPL_DW] & 15;
    a->length = out[OUT_RCPL_LENGTH] & 0x7F;
  }
  if (!sending && accepted_count > 0 && in[IN_REQ_RST_N]) {
    accepted_t *a = &accepted[accepted_head];
    accepted_head = (accepted_head + 1) % 1024;
    accepted_count--;
    sending = 1;
    read_row = a->row;
    rows_left = a->length ? (a->lane + a->length + 15) / 16 : 0;
    /* A completion without data is also reported sent, once */
    sent_at = a->length ? -1 : cycle + 1 + range(0, 2);
  }

  /* Finish once everything has drained and the quarantines have run out */
  if (reads_pushed >= prof->reads && !held_answers && link_count == 0 && !current_active &&
      !record_count && !x_reset_left && !y_reset_left && !global_reset_left && !contain_left &&
      !bme_low_left && ext_lows_done >= prof->ext_lows && !ext_low_left && accepted_count == 0 &&
      !sending && model_quiet()) {
    /* The unit may take a while to retire orphans and dead entries before it is empty */
    if (drain_start < 0) drain_start = cycle;
    if (!finished && cycle > drain_start + 64 && ((out[OUT_EMPTY] && !out[OUT_WIN_BUSY]) ||
                                     cycle > drain_start + 4000)) {
      finished = 1;
      printf("drained %lld cycles after the last outcome\n", cycle - drain_start);
    }
  } else {
    drain_start = -1;
  }
}

/* What each test must have hit to count */
typedef struct {
  const char *test;
  int kind;
  const char *what;
} need_t;

static const need_t needs[] = {
    {"random", COUNT_TIMEOUTS, "timeouts"},
    {"random", COUNT_UNEXPECTED, "unexpected completions"},
    {"random", COUNT_POISONED, "poisoned completions"},
    {"random", COUNT_STATUS_UR, "UR outcomes"},
    {"random", COUNT_ABORTS, "aborts"},
    {"random", COUNT_ORPHAN_CPLS, "completions of orphans"},
    {"soak", COUNT_TIMEOUTS, "timeouts"},
    {"soak", COUNT_POISONED, "poisoned completions"},
    {"soak", COUNT_STATUS_UR, "UR outcomes"},
    {"soak", COUNT_ABORTS, "aborts"},
    {"sizes", COUNT_RETURN_256, "completions above 128 bytes"},
    {"poison", COUNT_RETURN_POISON, "poisoned completions returned"},
    {"status", COUNT_STATUS_UR, "UR outcomes"},
    {"status", COUNT_STATUS_CA, "CA outcomes"},
    {"status", COUNT_ORPHAN_CPLS, "completions of orphans"},
    {"timeout", COUNT_TIMEOUTS, "timeouts"},
    {"timeout", COUNT_UNEXPECTED, "stale completions"},
    {"timeout", COUNT_TAG_REUSE, "tags reused after a timeout"},
    {"timeout", COUNT_ABORTS, "aborts"},
    {"bad", COUNT_UNEXPECTED, "unexpected completions"},
    {"bad", COUNT_HIGH_TAG_CPLS, "completions with T9 or T8 set"},
    {"random", COUNT_HIGH_TAG_CPLS, "completions with T9 or T8 set"},
    {"tie", COUNT_TIE_WON, "completions that beat their timeout"},
    {"tie", COUNT_TIE_LOST, "completions that lost to their timeout"},
    {"mps", COUNT_RETURN_256, "completions above 128 bytes"},
    {"mps", COUNT_RETURN_128, "completions of 128 bytes or less"},
    {"reset_y", COUNT_ABORTS, "aborts"},
    {"reset_x", COUNT_ORPHAN_CPLS, "completions of orphans"},
    {"containment", COUNT_ABORTS, "aborts"},
    {"containment", COUNT_UNEXPECTED, "completions in containment"},
    {"stale", COUNT_UNEXPECTED, "completions behind a malformed one"},
    {"bme", COUNT_STATUS_CA, "CA outcomes"},
    {"ext_tag", COUNT_ISSUE_SHORT, "short tags issued"},
    {"ext_tag", COUNT_ISSUE_LONG, "long tags issued"},
    {"ext_tag", COUNT_REUSE_SHORT, "short tags issued again after quarantine"},
    {"ext_tag", COUNT_REUSE_LONG, "long tags issued again after quarantine"},
    {"ext_tag", COUNT_EXT_WITHDRAW, "offers withdrawn by the Extended Tag Field Enable"},
    {"ext_tag", COUNT_CAP_HELD, "reads held by the short cap"},
    {"ext_tag", COUNT_TIMEOUTS, "timeouts"},
    {"prefix", COUNT_STATUS_UR, "UR outcomes"},
    {"prefix", COUNT_STATUS_CA, "CA outcomes"},
};

int stim_finish(void) {
  for (size_t i = 0; i < sizeof(needs) / sizeof(needs[0]); i++) {
    if (strcmp(needs[i].test, prof->name) == 0 && model_count(needs[i].kind) == 0) {
      printf("ERROR the test saw no %s\n", needs[i].what);
      stim_errors++;
    }
  }
  printf("returned completions by T9 and T8: %lld, %lld, %lld, %lld; completions with T9 or T8 "
         "set %lld\n",
         model_count(COUNT_RETURN_TAG_00), model_count(COUNT_RETURN_TAG_01),
         model_count(COUNT_RETURN_TAG_10), model_count(COUNT_RETURN_TAG_11),
         model_count(COUNT_HIGH_TAG_CPLS));
  for (int high = 0; high < 4; high++) {
    if (model_count(COUNT_RETURN_TAG_00 + high) == 0) {
      printf("ERROR no completion returned for a tag with T9 and T8 of %d\n", high);
      stim_errors++;
    }
  }
  if (prof->record_lag > 1)
    printf("%lld completions started behind two pending records of their piece\n", stacked_starts);
  if (prof->record_lag > 1 && stacked_starts == 0) {
    printf("ERROR no completion started behind two pending records of its piece\n");
    stim_errors++;
  }
  if (prof->stale_lead) {
    printf("%lld pieces led by a malformed completion\n", stale_leads);
    if (stale_leads == 0) {
      printf("ERROR no piece was led by a malformed completion\n");
      stim_errors++;
    }
  }
  if (scripted()) {
    if (script_started < SCRIPT_ROUNDS) {
      printf("ERROR only %d of %d prefix rounds ran\n", script_started, SCRIPT_ROUNDS);
      stim_errors++;
    } else {
      script_check();
    }
  }
  if (reads_pushed < prof->reads) {
    printf("ERROR only %d of %d reads pushed\n", reads_pushed, prof->reads);
    stim_errors++;
  }
  if (prof->fill && model_max_live() != prof->fill) {
    printf("ERROR at most %d pieces were live, the unit should fill to %d\n", model_max_live(),
           prof->fill);
    stim_errors++;
  }
  if (prof->fill_granules && model_max_granules() != prof->fill_granules) {
    printf("ERROR at most %d granules were held, the unit should fill to %d\n",
           model_max_granules(), prof->fill_granules);
    stim_errors++;
  }
  if (x_resets_done < prof->x_resets || y_resets_done < prof->y_resets ||
      global_resets_done < prof->global_resets || containments_done < prof->containments ||
      bme_lows_done < prof->bme_lows || ext_lows_done < prof->ext_lows) {
    printf("ERROR not every reset, containment, Bus Master Enable or Extended Tag Field Enable "
           "window was applied\n");
    stim_errors++;
  }
  return stim_errors;
}

#ifdef __cplusplus
}
#endif
