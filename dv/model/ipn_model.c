/* Ipatinga-NTB transaction-level model and scoreboard */

#include "ipn_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NEVER (1LL << 62)

/* A decision is taken somewhere between the start beat and this many cycles after the
 * end beat. Config shadow changes reach the decisions within CFG_WINDOW cycles. */
#define DECIDE_SLACK 24
#define CFG_WINDOW 8
#define REVISIT_HORIZON (DECIDE_SLACK + CFG_WINDOW)
#define LOST_WINDOW 8
#define RESET_SLACK 4
#define EVENT_LATENCY 40
#define ORPHAN_RACE_CYCLES 8
#define CONTAIN_SLACK 8
#define COMMIT_LIMIT 2000

/* A commit's hold takes effect within HOLD_ONSET cycles of the COMMIT write, after the check,
 * which may scan all 128 host segments. The requests it held are decided within HELD_SLACK
 * cycles of the flip, because posted writes received meanwhile go first. */
#define HOLD_ONSET 300
#define HELD_SLACK 400
#define HELD_TAG_BASE 0x20000000
#define HOLD_HISTORY 8
#define HOLD_OPEN (NEVER / 2)
#define MAX_ALTS 8
#define CFG_HISTORY 16
#define ERR_QUEUE_DEPTH 16
#define MAX_TLP_DW (4 + 1024 + 1)
#define LONGEST_TLP 80

/* Field codes */
enum { CLASS_POSTED, CLASS_NP, CLASS_CPL, CLASS_NONE };
enum {
  KIND_MRD, KIND_MRD_LOCKED, KIND_MWR, KIND_IO_RD, KIND_IO_WR, KIND_CFG_RD, KIND_CFG_WR,
  KIND_FETCH_ADD, KIND_SWAP, KIND_CAS, KIND_MSG, KIND_CPL, KIND_CPL_LOCKED, KIND_RESERVED
};
enum { OUT_DROP, OUT_FORWARD, OUT_COMPLETE };
enum { CPL_SC = 0, CPL_UR = 1, CPL_CA = 4 };
enum {
  ERR_POISONED = 12, ERR_CPL_TIMEOUT = 14, ERR_COMPLETER_ABORT = 15, ERR_UNEXPECTED_CPL = 16,
  ERR_RECEIVER_OVERFLOW = 17, ERR_MALFORMED = 18, ERR_UNSUPPORTED = 20
};
enum {
  CNT_RX_TLP, CNT_FWD_POSTED, CNT_FWD_NP, CNT_DROP_POSTED, CNT_UR, CNT_CA, CNT_MALFORMED,
  CNT_POISONED, CNT_UNEXPECTED_CPL, CNT_CPL_TIMEOUT, CNT_OVERFLOW, CNT_OVERFLOW_DROP,
  CNT_RESET_DISCARD, CNT_BME_DISCARD, CNT_ERR_SENT, CNT_COUNT
};
enum {
  IRQ_COMMIT_DONE, IRQ_COMMIT_REFUSED, IRQ_CONTAINMENT, IRQ_LOG_NOT_EMPTY, IRQ_LOG_DROPPED,
  IRQ_OVERFLOW_DROP, IRQ_ERR_HOST, IRQ_ERR_SECURE, IRQ_COUNT
};
enum { CRED_PH, CRED_PD, CRED_NPH, CRED_NPD, CRED_COUNT };
enum {
  REASON_NONE, REASON_MALFORMED, REASON_POISONED, REASON_UNSUPPORTED_TYPE,
  REASON_ONEWAY_RECEIVER_BAR0, REASON_BAR0_SIZE, REASON_OUTSIDE_WINDOW,
  REASON_ONEWAY_SENDER_NP, REASON_DEST_UNAVAILABLE, REASON_ONEWAY_OR_CONTAINED, REASON_POLICY,
  REASON_SECURE_RANGE, REASON_OVERFLOW, REASON_UNEXPECTED_CPL, REASON_NO_READ_PATH
};

static const char *const port_names[2] = {"H", "S"};
static const char *const counter_names[CNT_COUNT] = {
  "RX_TLP", "FWD_POSTED", "FWD_NP", "DROP_POSTED", "UR", "CA", "MALFORMED", "POISONED",
  "UNEXPECTED_CPL", "CPL_TIMEOUT", "OVERFLOW", "OVERFLOW_DROP", "RESET_DISCARD",
  "BME_DISCARD", "ERR_SENT"
};
static const char *const credit_names[CRED_COUNT] = {"PH", "PD", "NPH", "NPD"};

/* Register map */
#define REG_ID 0x0000
#define REG_BUILD 0x0004
#define REG_COMMIT 0x0010
#define REG_COMMIT_STATUS 0x0014
#define REG_LOCK 0x0018
#define REG_CPL_TIMEOUT 0x0020
#define REG_TICK_DIV 0x0024
#define REG_PACER_CREDITS 0x0028
#define REG_PACER_INTERVAL 0x002C
#define REG_CONTAIN_STATUS 0x0030
#define REG_CONTAIN_MASK 0x0034
#define REG_IRQ_STATUS 0x0040
#define REG_IRQ_ENABLE 0x0044
#define REG_LOG_STATUS 0x0050
#define REG_LOG_POP 0x0054
#define REG_TIME_US 0x0058
#define REG_LOG_DATA 0x0060
#define REG_COUNTERS 0x0200
#define REG_SHADOW 0x0400
#define REG_MODE 0x0480
#define REG_SECURE_RANGE 0x0490
#define REG_LIVE 0x0800
#define REG_SEGMENTS 0x1000

#define BAR0_DROP_COUNT 0x000C
#define BAR0_DB_RING 0x0008
#define BAR0_SCRATCH 0x0100

/* ------------------------------------------------------------------------------------ */
/* Configuration */

typedef struct {
  int bus;
  int device;
  uint64_t bar0;
  uint64_t bar2;
  uint64_t bar4;
  int mps;
  int mrrs;
  int bme;
  int msix_en;
  int msix_mask;
} port_cfg_t;

typedef struct {
  long long cycle;
  port_cfg_t cfg;
} cfg_entry_t;

/* The shadow set and its live copies */
typedef struct {
  uint32_t dwin_ctrl[2];
  uint32_t dwin_lo[2];
  uint32_t dwin_hi[2];
  uint32_t lwin_ctrl[2];
  uint32_t mode;
  uint32_t range[4][4];
  uint32_t segment[2][128][2];
} set_t;

/* A boolean whose last change landed at an unknown cycle within [lo, hi] */
typedef struct {
  int before;
  int after;
  long long lo;
  long long hi;
} tbool_t;

/* ------------------------------------------------------------------------------------ */
/* Decisions and their alternatives */

typedef struct {
  int kind;
  int rule;
  int reason;
  int err_type;
  int contain;
  int counters[4];
  int counter_count;
  int credits[CRED_COUNT];
  int egress;
  uint64_t xaddr;
  int cpl_status;
  int cpl_data;
  uint32_t data[2];
  uint32_t data_mask[2];
  int oneway_drop;
  int no_ring;
  int lost;
} outcome_t;

typedef struct {
  int alt_count;
  unsigned alive;
  int observed;
  long long resolved_at;
  outcome_t *alt;
} choice_t;

enum { STATE_DEAD, STATE_POSSIBLE, STATE_CERTAIN };

/* Tallies: counters, interrupt bits and credit totals. An event happens when its alternative
 * is chosen and, when cond_choice is set, its condition's alternative as well. */
typedef struct {
  int choice;
  int alt;
  int cond_choice;
  int cond_alt;
  long long lo;
  long long hi;
  int amount;
  int maybe;
  int tag;
} event_t;

typedef struct {
  long long base;
  event_t *event;
  int count;
  int capacity;
} tally_t;

/* Expected output */
typedef struct {
  long long seq;
  int choice;
  int alt;
  int done;
} item_t;

typedef struct {
  item_t item;
  int fate;
  int ingress;
  int egress;
  long long start;
  long long end;
  uint64_t addr;
  int len;
  int first_be;
  int last_be;
  int tc;
  int attr;
  uint32_t *payload;
  int sent;
  unsigned mps_mask;
  long long send_deadline;
  long long poison_from;
  long long stalled_from;
  int bme_hit;
  int reset_hit;
  long long last_start;
  long long left_at;
  long long offered_after;
  long long last_offer;
} posted_t;

/* What became of a forwarded write that a Bus Master Enable fall or a reset could discard */
enum { FATE_SENT, FATE_BME, FATE_RESET, FATE_COUNT };

typedef struct {
  item_t item;
  int port;
  long long start;
  long long end;
  long long send_deadline;
  uint32_t header[3];
  int with_data;
  int len;
  uint32_t data[2];
  uint32_t data_mask[2];
  int bar0;
  int offset;
} completion_t;

typedef struct {
  item_t item;
  int type;
  uint32_t header[4];
  long long end;
  int optional;
  int unordered;
  int held;
  int chained;
} error_request_t;

typedef struct {
  item_t **slot;
  int head;
  int count;
  int capacity;
} queue_t;

/* A received TLP, kept while later events can still change its decision */
typedef struct {
  long long seq;
  int port;
  long long start;
  long long end;
  int ndw;
  uint32_t *dw;
  int bar_hit;
  int poison;
  int fmt;
  int type;
  int kind;
  int cls;
  int hdr;
  int len;
  int has_data;
  int payload;
  int tc;
  int attr;
  int td;
  int ep;
  int at;
  int th;
  int rid;
  int tag;
  int tag_high;
  int first_be;
  int last_be;
  int msg_code;
  uint64_t addr;
  uint32_t header[4];
  int overflow_choices;
  int overflow_twoway;
  int overflow_oneway;
  int np_overflow;
  int choice;
  int lost_possible;
  int held;
  int hold_tag;
  int hold_sure;
} tlp_t;

/* ------------------------------------------------------------------------------------ */
/* Model state */

static struct {
  int lut_window_en;
  int doorbell_en;
  int read_path_en;
  int model_lut;
  int model_read;

  long long now;
  long long seq;
  int errors;

  cfg_entry_t cfg[2][CFG_HISTORY];
  int cfg_count[2];

  long long reset_first[2];
  int revisit_needed;
  int trace;
  long long reads_exact;
  long long reads_ranged;
  long long reads_masked;
  int counted_tag;
  long long reset_last[2];
  long long reset_start[2];
  long long cut_start[2];
  long long cuts;
  long long last_tx_start[2];
  tbool_t in_reset[2];

  /* Last beat on each port of a TLP that carried something from the other port, of a read
   * outcome, and of a completion that retired a piece issued there */
  long long last_from_other[2];
  long long last_retire[2];
  long long last_outcome[2];

  set_t shadow;
  set_t live_before;
  set_t live;
  long long flip_lo;
  long long flip_hi;

  /* The last commit that entered one-way mode: the set in force before its flip, the
   * receiver-to-be, and the cycles in which the receiver's filter may have been up before it */
  set_t entry_before;
  int entry_receiver;
  int entry_tag;
  long long entry_lo;
  long long entry_hi;
  int commit_pending;
  int commit_refused;
  int commit_tag;
  int last_refused;
  int epoch;
  int commits_done;

  /* Commit hold and the time to go live */
  int written;
  int affected;
  int oneway_entry;
  long long commit_start;
  int flip_known;
  long long flip_history[HOLD_HISTORY];
  long long drain_at;
  int chain_tag[2];
  int chain_sure[2];
  int irq_level;
  int irq_watched;
  long long live_worst;
  long long live_count;
  long long drained_worst;
  long long drained_count;

  tbool_t lock;
  tbool_t contained;
  int contain_type;
  uint32_t cpl_timeout;
  uint32_t tick_div;
  uint32_t pacer_credits;
  uint32_t pacer_interval;
  uint32_t contain_mask;
  uint32_t irq_enable;

  tally_t counter[2][CNT_COUNT];
  tally_t irq[IRQ_COUNT];
  tally_t drop_count[2];
  tally_t credit[2][CRED_COUNT];
  long long released[2][CRED_COUNT];
  struct {
    long long cycle;
    long long released[CRED_COUNT];
  } release_check[2][64];
  int release_checks[2];

  choice_t *choice;
  int choice_count;
  int choice_capacity;

  queue_t posted[2];
  queue_t completions[2];
  queue_t error_queue[2];

  tlp_t **recent;
  int recent_count;
  int recent_capacity;

  struct {
    int addr;
    long long lo;
    long long hi;
    uint32_t fixed_mask;
    uint32_t fixed_value;
    int pending;
  } read_check;
} m;

/* ------------------------------------------------------------------------------------ */
/* Reporting */

static void model_error(const char *format, ...) __attribute__((format(printf, 1, 2)));

static void model_error(const char *format, ...) {
  va_list args;
  m.errors++;
  printf("IPN_MODEL ERROR: ");
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

static const char *type_name(int fmt, int type) {
  if (fmt == 4) return "prefix";
  if (type == 0x00) return (fmt & 2) ? "MWr" : "MRd";
  if (type == 0x01) return "MRdLk";
  if (type == 0x02) return (fmt & 2) ? "IOWr" : "IORd";
  if (type == 0x04 || type == 0x05) return (fmt & 2) ? "CfgWr" : "CfgRd";
  if (type == 0x0A) return (fmt & 2) ? "CplD" : "Cpl";
  if (type == 0x0B) return (fmt & 2) ? "CplDLk" : "CplLk";
  if (type == 0x0C) return "FetchAdd";
  if (type == 0x0D) return "Swap";
  if (type == 0x0E) return "CAS";
  if ((type & 0x18) == 0x10) return (fmt & 2) ? "MsgD" : "Msg";
  return "reserved";
}

/* All ten bits of a tag: T9 and T8 from DW0 bits 23 and 19, Tag[7:0] from bits 15:8 of tag_dw */
static int header_tag(uint32_t dw0, uint32_t tag_dw) {
  return (int)(((dw0 >> 14) & 0x200) | ((dw0 >> 11) & 0x100) | ((tag_dw >> 8) & 0xFF));
}

static void print_header(const char *label, const uint32_t *dw, int ndw, int poison) {
  int fmt;
  int type;
  int hdr;

  if (ndw < 1) {
    printf("  %s: empty TLP\n", label);
    return;
  }
  fmt = (dw[0] >> 29) & 7;
  type = (dw[0] >> 24) & 0x1F;
  hdr = (fmt & 1) ? 4 : 3;
  printf("  %s: %s fmt %d type 0x%02x tc %d attr %d td %d ep %d at %d len %d poison %d ndw %d\n",
         label, type_name(fmt, type), fmt, type, (dw[0] >> 20) & 7,
         (int)(((dw[0] >> 16) & 4) | ((dw[0] >> 12) & 3)), (dw[0] >> 15) & 1,
         (dw[0] >> 14) & 1, (dw[0] >> 10) & 3, dw[0] & 0x3FF, poison, ndw);
  if (ndw < hdr) return;
  if (type == 0x0A || type == 0x0B) {
    printf("    completer %04x status %d bcm %d byte count %d requester %04x tag 0x%03x lower "
           "address 0x%02x\n",
           dw[1] >> 16, (dw[1] >> 13) & 7, (dw[1] >> 12) & 1, dw[1] & 0xFFF, dw[2] >> 16,
           header_tag(dw[0], dw[2]), dw[2] & 0x7F);
  } else {
    unsigned long long addr = hdr == 4 ? ((unsigned long long)dw[2] << 32) | (dw[3] & ~3u)
                                       : (dw[2] & ~3u);
    printf("    requester %04x tag 0x%03x last be %x first be %x address 0x%llx\n", dw[1] >> 16,
           header_tag(dw[0], dw[1]), (dw[1] >> 4) & 0xF, dw[1] & 0xF, addr);
  }
}

static void print_difference(const uint32_t *expected, int expected_ndw, const uint32_t *seen,
                             int seen_ndw) {
  int i;
  int limit = expected_ndw < seen_ndw ? expected_ndw : seen_ndw;

  for (i = 0; i < limit; i++) {
    if (expected[i] != seen[i]) {
      printf("    first difference at DW %d: expected 0x%08x seen 0x%08x\n", i, expected[i],
             seen[i]);
      return;
    }
  }
  if (expected_ndw != seen_ndw)
    printf("    expected %d DWs, seen %d\n", expected_ndw, seen_ndw);
}

/* Decisions, posted writes and local completions */
static void decode(tlp_t *tlp);
static int malformed_static(const tlp_t *tlp);
static int data_credits(const tlp_t *tlp);
static void np_credit_reset(int port);
static void decide_all(tlp_t *tlp);
static int skip_posted(posted_t *record, int dry_run);
static void posted_offer(int port, long long cycle, const uint32_t *header);
static int tx_posted(int port, long long start, long long end, const uint32_t *dws, int ndw,
                     int poison);
static int tx_completion(int port, long long start, long long end, const uint32_t *dws, int ndw,
                         int poison);

/* Commit hooks */
static int window_bit(int port, int bar_hit);
static void note_shadow_write(int offset);
static long long held_until(const tlp_t *tlp);
static long long drain_bound(int tag);
static const set_t *held_set(const tlp_t *tlp);
static int held_tag(const tlp_t *tlp);
static int may_chain(const tlp_t *tlp);
static void hold_check(tlp_t *tlp);
static void start_commit(long long cycle);
static void settle_commit(long long cycle);
static void flip_seen(long long flip);
static void commit_counts(void);

/* Read path hooks */
static int read_model(void);
static void read_timeouts(void);
static void read_contain(long long at);
static void read_loosen(void);
static void read_reset_all(void);
static void read_port_reset(int port, long long cycle);
static void read_cfg_change(int port, const port_cfg_t *before, const port_cfg_t *after,
                            long long cycle);
static int tx_read_piece(int port, long long start, long long end, const uint32_t *dws, int ndw);
static int tx_read_return(int port, long long start, long long end, const uint32_t *dws, int ndw,
                          int poison, int *handled);
static int float_match(int port, int type, const uint32_t *header);
static void read_final_check(void);
static int read_open_count(void);

/* Live pieces and tag classes, in ipn_model_tags.c */
static void tags_init(void);
static void tags_reset_all(long long cycle);
static void tags_port_reset(int port, long long cycle);
static void tags_flush(long long from);
static void tags_advance(void);
static void tags_final_check(void);

/* Doorbell unit hooks */
static void regs_enable(int on);
static void regs_update(void);
static void regs_reset_all(void);
static void regs_reset_port(int port, long long cycle);
static int regs_bar0_mask(int offset, uint32_t *mask);
static void regs_bar0_write(const tlp_t *tlp, int choice, int alt, int no_ring);
static void regs_write_left(int ingress, long long start, long long end);
static int regs_bar0_read_check(int port, long long start, long long sent, int offset, int len,
                                const uint32_t *data);
static int regs_tx_msix(int port, long long start, const uint32_t *dws, int ndw, int poison);
static void regs_final_check(void);

/* One-way mode hooks */
static void ow_reset_all(void);
static void ow_port_reset(int port, long long cycle);
static void ow_advance(void);
static void ow_rx_posted(tlp_t *tlp);
static void ow_rx_added(tlp_t *tlp);
static int ow_rx_cut(int port, long long start, long long cycle, int ph, int pd);
static void ow_release(int port, long long cycle, int ph, int pd);
static void ow_commit_start(long long cycle, int refused);
static void ow_flip(long long flip, int exact);
static void ow_interval_write(long long cycle);
static void ow_credits_write(long long cycle, uint32_t before, uint32_t after);
static void ow_final_check(void);
static int sender_live_states(int port, long long a, long long b);

/* Audit log, in ipn_model_audit.c */
static void audit_reset(void);
static void audit_tally(const tally_t *tally, const event_t *event);
static void audit_decision(const tlp_t *tlp, int choice, int alt, long long lo, long long hi);
static void audit_completion(const tlp_t *tlp, int type, int choice, int alt, int maybe);
static void audit_completion_lost(int port, long long seq);
static void audit_report(int port, int type, int choice, int alt, long long lo);
static void audit_commit(long long cycle, int refused);
static void audit_status_read(long long cycle, uint32_t value);
static void audit_final(void);

/* ------------------------------------------------------------------------------------ */
/* Choices */

static int new_choice(void) {
  choice_t *choice;

  if (m.choice_count == m.choice_capacity) {
    m.choice_capacity = m.choice_capacity ? 2 * m.choice_capacity : 1024;
    m.choice = (choice_t *)realloc(m.choice, (size_t)m.choice_capacity * sizeof(choice_t));
  }
  choice = &m.choice[m.choice_count];
  memset(choice, 0, sizeof(*choice));
  choice->resolved_at = NEVER;
  return m.choice_count++;
}

static int alt_state(int choice, int alt) {
  unsigned bit = 1u << alt;

  if (choice < 0) return STATE_CERTAIN;
  if (!(m.choice[choice].alive & bit)) return STATE_DEAD;
  if (m.choice[choice].alive == bit) return STATE_CERTAIN;
  return STATE_POSSIBLE;
}

static void choice_keep(int choice, int alt) {
  if (choice < 0) return;
  m.choice[choice].alive &= 1u << alt;
  m.choice[choice].observed = 1;
  if (m.choice[choice].resolved_at == NEVER) m.choice[choice].resolved_at = m.now;
}

static int choice_drop(int choice, int alt) {
  unsigned alive;

  if (choice < 0) return 0;
  alive = m.choice[choice].alive & ~(1u << alt);
  if (!alive) return 0;
  m.choice[choice].alive = alive;
  if (!(alive & (alive - 1)) && m.choice[choice].resolved_at == NEVER)
    m.choice[choice].resolved_at = m.now;
  return 1;
}

/* ------------------------------------------------------------------------------------ */
/* Tallies */

static void tally_add_if(tally_t *tally, int choice, int alt, int cond_choice, int cond_alt,
                         long long lo, long long hi, int amount, int maybe) {
  event_t *event;

  if (tally->count == tally->capacity) {
    tally->capacity = tally->capacity ? 2 * tally->capacity : 16;
    tally->event = (event_t *)realloc(tally->event, (size_t)tally->capacity * sizeof(event_t));
  }
  if (choice < 0) {
    choice = cond_choice;
    alt = cond_alt;
    cond_choice = -1;
  }
  event = &tally->event[tally->count++];
  event->choice = choice;
  event->alt = alt;
  event->cond_choice = cond_choice;
  event->cond_alt = cond_alt;
  event->lo = lo;
  event->hi = hi;
  event->amount = amount;
  event->maybe = maybe;
  event->tag = 0;
  audit_tally(tally, event);
}

static void tally_add(tally_t *tally, int choice, int alt, long long lo, long long hi, int amount,
                      int maybe, int tag) {
  tally_add_if(tally, choice, alt, -1, 0, lo, hi, amount, maybe);
  tally->event[tally->count - 1].tag = tag;
}

static int event_state(const event_t *event) {
  int state = alt_state(event->choice, event->alt);
  int cond;

  if (event->cond_choice < 0 || state == STATE_DEAD) return state;
  cond = alt_state(event->cond_choice, event->cond_alt);
  return cond < state ? cond : state;
}

/* An event without an end of its window happens at the latest when its choice is settled */
static long long event_hi(const event_t *event) {
  if (event->hi != NEVER) return event->hi;
  if (event->cond_choice >= 0) return m.choice[event->cond_choice].resolved_at;
  if (event->choice >= 0) return m.choice[event->choice].resolved_at;
  return NEVER;
}

static int by_choice(const void *left, const void *right) {
  const event_t *a = (const event_t *)left;
  const event_t *b = (const event_t *)right;

  if (a->choice != b->choice) return a->choice < b->choice ? -1 : 1;
  return a->alt - b->alt;
}

static int popcount(unsigned bits) {
  int count = 0;

  for (; bits; bits &= bits - 1) count++;
  return count;
}

/* Value range of a tally as a read accepted in cycle at sees it. The open events of one choice
 * are exclusive, so its alternatives add at most the largest and at least the smallest sum. */
static void tally_range(tally_t *tally, long long at, long long *lo, long long *hi) {
  int i;
  int kept = 0;
  int open = 0;
  event_t *open_events;

  *lo = tally->base;
  *hi = tally->base;
  for (i = 0; i < tally->count; i++) {
    event_t *event = &tally->event[i];
    int state = event_state(event);
    long long last = event_hi(event);

    if (state == STATE_DEAD) continue;
    if (state == STATE_CERTAIN && !event->maybe && last < m.now - 1) {
      tally->base += event->amount;
      *lo += event->amount;
      *hi += event->amount;
      continue;
    }
    tally->event[kept++] = *event;
  }
  tally->count = kept;

  open_events = (event_t *)malloc((size_t)(kept ? kept : 1) * sizeof(event_t));
  for (i = 0; i < kept; i++) {
    const event_t *event = &tally->event[i];
    int state = event_state(event);
    int settled = !event->maybe && event_hi(event) < at;

    if (state == STATE_CERTAIN && settled) *lo += event->amount;
    if (state == STATE_CERTAIN || alt_state(event->choice, event->alt) == STATE_CERTAIN) {
      if (event->lo < at) *hi += event->amount;
      continue;
    }
    open_events[open] = *event;

    /* Reuse the window fields for what the event adds to the top and to the bottom */
    open_events[open].hi = event->lo < at ? event->amount : 0;
    open_events[open].lo =
        settled && (event->cond_choice < 0 ||
                    alt_state(event->cond_choice, event->cond_alt) == STATE_CERTAIN)
            ? event->amount
            : 0;
    open++;
  }
  qsort(open_events, (size_t)open, sizeof(event_t), by_choice);
  for (i = 0; i < open;) {
    int choice = open_events[i].choice;
    int alts = 0;
    long long most = 0;
    long long least = -1;

    while (i < open && open_events[i].choice == choice) {
      int alt = open_events[i].alt;
      long long top = 0;
      long long bottom = 0;

      while (i < open && open_events[i].choice == choice && open_events[i].alt == alt) {
        top += open_events[i].hi;
        bottom += open_events[i].lo;
        i++;
      }
      alts++;
      if (top > most) most = top;
      if (least < 0 || bottom < least) least = bottom;
    }
    *hi += most;
    if (alts == popcount(m.choice[choice].alive)) *lo += least;
  }
  free(open_events);
}

static void tally_clear(tally_t *tally, long long at) {
  int i;
  int kept = 0;

  tally->base = 0;
  for (i = 0; i < tally->count; i++) {
    event_t *event = &tally->event[i];

    if (event_state(event) == STATE_DEAD) continue;
    if (event_hi(event) <= at) continue;
    if (event->lo <= at) event->maybe = 1;
    tally->event[kept++] = *event;
  }
  tally->count = kept;
}

static void tally_reset(tally_t *tally) {
  tally->base = 0;
  tally->count = 0;
}

static void tally_set_hi(tally_t *tally, int tag, long long hi) {
  int i;

  for (i = 0; i < tally->count; i++)
    if (tally->event[i].tag == tag && tally->event[i].hi > hi) tally->event[i].hi = hi;
}

/* The events of one tag may not happen after all */
static void tally_maybe_tag(tally_t *tally, int tag) {
  int i;

  for (i = 0; i < tally->count; i++)
    if (tally->event[i].tag == tag) tally->event[i].maybe = 1;
}

/* ------------------------------------------------------------------------------------ */
/* Queues of expected output, kept in arrival order */

static void queue_insert(queue_t *queue, item_t *item) {
  int position;

  if (queue->head > 0 && queue->head == queue->count) {
    queue->head = 0;
    queue->count = 0;
  }
  if (queue->count == queue->capacity) {
    if (queue->head > queue->capacity / 2) {
      memmove(queue->slot, queue->slot + queue->head,
              (size_t)(queue->count - queue->head) * sizeof(item_t *));
      queue->count -= queue->head;
      queue->head = 0;
    } else {
      queue->capacity = queue->capacity ? 2 * queue->capacity : 64;
      queue->slot = (item_t **)realloc(queue->slot, (size_t)queue->capacity * sizeof(item_t *));
    }
  }
  position = queue->count;
  while (position > queue->head && queue->slot[position - 1]->seq > item->seq) position--;
  memmove(queue->slot + position + 1, queue->slot + position,
          (size_t)(queue->count - position) * sizeof(item_t *));
  queue->slot[position] = item;
  queue->count++;
}

static void queue_trim(queue_t *queue) {
  while (queue->head < queue->count) {
    item_t *item = queue->slot[queue->head];

    if (!item->done && alt_state(item->choice, item->alt) != STATE_DEAD) break;
    queue->head++;
  }
}

/* ------------------------------------------------------------------------------------ */
/* Time-varying inputs */

static void tbool_set(tbool_t *value, int next, long long lo, long long hi) {
  int now_value = value->after;

  if (lo <= value->hi && value->before != value->after) {
    value->after = next;
    value->hi = hi;
    return;
  }
  value->before = now_value;
  value->after = next;
  value->lo = lo;
  value->hi = hi;
}

/* Values a decision taken somewhere in [a, b] may see, as a bit mask */
static int tbool_choices(const tbool_t *value, long long a, long long b) {
  if (b < value->lo) return 1 << value->before;
  if (a > value->hi) return 1 << value->after;
  return (1 << value->before) | (1 << value->after);
}

static const port_cfg_t *cfg_now(int port) {
  return &m.cfg[port][m.cfg_count[port] - 1].cfg;
}

/* Config entries that a decision in [a, b] may see */
static int cfg_choices(int port, long long a, long long b, const port_cfg_t **out, int limit) {
  int i;
  int found = 0;
  int first = 0;

  for (i = 0; i < m.cfg_count[port]; i++)
    if (m.cfg[port][i].cycle <= a - CFG_WINDOW) first = i;
  for (i = first; i < m.cfg_count[port] && found < limit; i++) {
    if (i > first && m.cfg[port][i].cycle > b) break;
    out[found++] = &m.cfg[port][i].cfg;
  }
  return found;
}

static int mps_bytes(int code) {
  return code == 0 ? 128 : 256;
}

static unsigned mps_mask_of(int code) {
  return code == 0 ? 1u : 2u;
}

static int requester_id(const port_cfg_t *cfg) {
  return ((cfg->bus & 0xFF) << 8) | ((cfg->device & 0x1F) << 3);
}

/* ------------------------------------------------------------------------------------ */
/* Recent TLPs are decided again when an input they may have seen changes */

static void revisit(void) {
  int i;
  int kept = 0;

  for (i = 0; i < m.recent_count; i++) {
    tlp_t *tlp = m.recent[i];

    if (tlp->end + REVISIT_HORIZON < m.now && held_until(tlp) + REVISIT_HORIZON < m.now) {
      free(tlp->dw);
      free(tlp);
      continue;
    }
    m.recent[kept++] = tlp;
  }
  m.recent_count = kept;
  for (i = 0; i < m.recent_count; i++) decide_all(m.recent[i]);
}

static void settle_revisits(void) {
  int round;

  for (round = 0; round < 4 && m.revisit_needed; round++) {
    m.revisit_needed = 0;
    revisit();
  }
}

/* Credits released in cycle c may cover every TLP whose start beat came in c or earlier, and
 * the model hears of a TLP only at its end beat, so the check waits for the next start. */
static void check_releases(int port, long long next_start) {
  int i;
  int kept = 0;

  for (i = 0; i < m.release_checks[port]; i++) {
    int credit;

    if (m.release_check[port][i].cycle >= next_start) {
      m.release_check[port][kept++] = m.release_check[port][i];
      continue;
    }
    for (credit = 0; credit < CRED_COUNT; credit++) {
      long long lo;
      long long hi;
      long long released = m.release_check[port][i].released[credit];

      tally_range(&m.credit[port][credit], NEVER, &lo, &hi);
      if (released > hi)
        model_error("port %s cycle %lld: %lld %s credits released, only %lld received",
                    port_names[port], m.release_check[port][i].cycle, released,
                    credit_names[credit], hi);
    }
  }
  m.release_checks[port] = kept;
}

static void advance(long long cycle) {
  int port;

  if (cycle > m.now) m.now = cycle;
  for (port = 0; port < 2; port++) check_releases(port, m.now - LONGEST_TLP);
  read_timeouts();
  tags_advance();
  regs_update();

  /* A reset ends in the first cycle without a call */
  for (port = 0; port < 2; port++) {
    if (m.reset_first[port] != NEVER && m.reset_last[port] < m.now - 1) {
      long long end = m.reset_last[port] + 1;

      m.reset_first[port] = NEVER;
      if (m.trace) printf("IPN_MODEL TRACE: port %s reset ends in cycle %lld\n", port_names[port], end);
      tbool_set(&m.in_reset[port], 0, end, end + RESET_SLACK);
      revisit();
    }
  }
  ow_advance();
}

#include "ipn_model_reset.c"
#include "ipn_model_dpi.c"
#include "ipn_model_axi.c"
#include "ipn_model_decide.c"
#include "ipn_model_posted.c"
#include "ipn_model_tags.c"
#include "ipn_model_read.c"
#include "ipn_model_cpl.c"
#include "ipn_model_commit.c"
#include "ipn_model_regs.c"
#include "ipn_model_oneway.c"
#include "ipn_model_oneway_flip.c"
#include "ipn_model_audit.c"
