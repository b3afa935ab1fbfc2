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
  int sender_live;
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
    printf("    completer %04x status %d bcm %d byte count %d requester %04x tag %d lower address "
           "0x%02x\n",
           dw[1] >> 16, (dw[1] >> 13) & 7, (dw[1] >> 12) & 1, dw[1] & 0xFFF, dw[2] >> 16,
           (dw[2] >> 8) & 0xFF, dw[2] & 0x7F);
  } else {
    unsigned long long addr = hdr == 4 ? ((unsigned long long)dw[2] << 32) | (dw[3] & ~3u)
                                       : (dw[2] & ~3u);
    printf("    requester %04x tag %d last be %x first be %x address 0x%llx\n", dw[1] >> 16,
           (dw[1] >> 8) & 0xFF, (dw[1] >> 4) & 0xF, dw[1] & 0xF, addr);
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
static void decide_all(tlp_t *tlp);
static int skip_posted(posted_t *record, int dry_run);
static int tx_posted(int port, long long start, long long end, const uint32_t *dws, int ndw,
                     int poison);
static int tx_completion(int port, long long start, long long end, const uint32_t *dws, int ndw,
                         int poison);

/* Commit hooks */
static int window_bit(int port, int bar_hit);
static void note_shadow_write(int offset);
static long long held_until(const tlp_t *tlp);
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

/* Doorbell unit hooks */
static void regs_enable(int on);
static void regs_update(void);
static void regs_reset_all(void);
static void regs_reset_port(int port, long long cycle);
static int regs_bar0_mask(int offset, uint32_t *mask);
static void regs_bar0_write(const tlp_t *tlp, int choice, int alt, int no_ring, int prompt);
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
/* Containment */

static void contain_enter(int certain, long long at, int type) {
  int was_contained = m.contained.after;

  if (m.contained.after && m.contained.before) return;
  if (!m.contained.after) m.contain_type = type;
  m.revisit_needed = 1;
  if (certain) {
    if (!m.contained.after) tbool_set(&m.contained, 1, at, at + CONTAIN_SLACK);
    if (!was_contained) read_contain(at);
  } else {
    if (!was_contained) read_loosen();
    /* The containing error may not have happened, so the state stays open until a read of
     * CONTAIN_STATUS or an exit settles it. */
    m.contained.before = 0;
    m.contained.after = 1;
    if (m.contained.lo > at || m.contained.hi < at) m.contained.lo = at;
    m.contained.hi = NEVER;
  }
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

/* ------------------------------------------------------------------------------------ */
/* Life cycle */

static void free_queue(queue_t *queue, int posted) {
  int i;

  for (i = 0; i < queue->count; i++) {
    if (posted) free(((posted_t *)queue->slot[i])->payload);
    free(queue->slot[i]);
  }
  queue->head = 0;
  queue->count = 0;
}

static void reset_state(long long cycle) {
  int port;
  int i;

  for (port = 0; port < 2; port++) {
    for (i = 0; i < CNT_COUNT; i++) tally_reset(&m.counter[port][i]);
    for (i = 0; i < CRED_COUNT; i++) {
      tally_reset(&m.credit[port][i]);
      m.released[port][i] = 0;
    }
    m.release_checks[port] = 0;
    tally_reset(&m.drop_count[port]);
    free_queue(&m.posted[port], 1);
    free_queue(&m.completions[port], 0);
    free_queue(&m.error_queue[port], 0);
  }
  for (i = 0; i < IRQ_COUNT; i++) tally_reset(&m.irq[i]);
  for (i = 0; i < m.recent_count; i++) {
    free(m.recent[i]->dw);
    free(m.recent[i]);
  }
  m.recent_count = 0;
  memset(&m.shadow, 0, sizeof(m.shadow));
  memset(&m.live, 0, sizeof(m.live));
  memset(&m.live_before, 0, sizeof(m.live_before));
  m.flip_lo = -NEVER;
  m.flip_hi = -NEVER;
  m.commit_pending = 0;
  m.last_refused = 0;
  m.epoch = 0;
  m.commits_done = 0;
  m.written = 0;
  m.affected = 0;
  m.oneway_entry = 0;
  m.flip_known = 0;
  for (i = 0; i < HOLD_HISTORY; i++) m.flip_history[i] = -NEVER;
  m.chain_tag[0] = m.chain_tag[1] = 0;
  m.chain_sure[0] = m.chain_sure[1] = 0;
  m.irq_watched = 0;
  m.irq_level = 0;
  for (port = 0; port < 2; port++) {
    m.last_from_other[port] = -NEVER;
    m.last_retire[port] = -NEVER;
    m.last_outcome[port] = -NEVER;
  }

  /* A commit cut short by the reset never counts */
  m.counted_tag = m.commit_tag;
  memset(&m.lock, 0, sizeof(m.lock));
  m.lock.lo = m.lock.hi = -NEVER;
  memset(&m.contained, 0, sizeof(m.contained));
  m.contained.lo = m.contained.hi = -NEVER;
  m.contain_type = 0;
  m.cpl_timeout = 10000;
  m.tick_div = 425;
  m.pacer_credits = 0x00040004;
  m.pacer_interval = 256;
  m.contain_mask = 0x00460000;
  m.irq_enable = 0;
  m.read_check.pending = 0;
  read_reset_all();
  regs_reset_all();
  ow_reset_all();
  audit_reset();
  (void)cycle;
}

void ipn_model_init(int lut_window_en, int doorbell_en, int read_path_en) {
  int port;

  memset(&m, 0, sizeof(m));
  m.lut_window_en = lut_window_en;
  m.doorbell_en = doorbell_en;
  m.read_path_en = read_path_en;
  m.trace = getenv("IPN_MODEL_TRACE") != NULL;
  m.now = 0;
  for (port = 0; port < 2; port++) {
    m.cfg_count[port] = 1;
    m.cfg[port][0].cycle = -NEVER;
    m.reset_first[port] = NEVER;
    m.reset_last[port] = -NEVER;
    m.cut_start[port] = NEVER;
    m.last_tx_start[port] = -NEVER;
    m.in_reset[port].lo = m.in_reset[port].hi = -NEVER;
  }
  reset_state(0);
}

void ipn_model_set_features(int lut_window, int doorbell, int read_path) {
  m.model_lut = lut_window;
  m.model_read = read_path;

  regs_enable(doorbell);
}

void ipn_model_global_reset(long long cycle) {
  advance(cycle);
  reset_state(cycle);
  m.cut_start[0] = m.cut_start[1] = NEVER;
}

/* Opens a cause that may discard a forwarded write before all of it has left. The counter event
 * happens only if the write was forwarded and then discarded for that cause. */
static void expose_record(posted_t *record, int cause, tally_t *tally, long long cycle, int maybe) {
  long long hi = cause == FATE_RESET ? cycle + EVENT_LATENCY : NEVER;

  if (record->fate < 0) {
    record->fate = new_choice();
    m.choice[record->fate].alt_count = FATE_COUNT;
    m.choice[record->fate].alive = 1u << FATE_SENT;
  }
  m.choice[record->fate].alive |= 1u << cause;
  tally_add_if(tally, record->item.choice, record->item.alt, record->fate, cause, cycle, hi, 1,
               maybe);
}

static int tally_remove_tag(tally_t *tally, int tag, int *maybe) {
  int i;

  for (i = 0; i < tally->count; i++) {
    if (tally->event[i].tag != tag) continue;
    *maybe = tally->event[i].maybe;
    tally->event[i] = tally->event[--tally->count];
    return 1;
  }
  return 0;
}

/* A TLP whose end beat came in the last LOST_WINDOW cycles before its own port's reset may vanish
 * without a count or report. Its RX_TLP count then follows its outcomes. */
static void lose_recent(int port, long long cycle) {
  int i;

  for (i = 0; i < m.recent_count; i++) {
    tlp_t *tlp = m.recent[i];
    int maybe = 0;
    int k;

    if (tlp->port != port || tlp->lost_possible || tlp->choice < 0) continue;
    if (tlp->end < cycle - LOST_WINDOW || tlp->end >= cycle) continue;
    if (m.choice[tlp->choice].observed) continue;
    tlp->lost_possible = 1;
    if (!tally_remove_tag(&m.counter[port][CNT_RX_TLP], (int)tlp->seq, &maybe)) continue;
    for (k = 0; k < m.choice[tlp->choice].alt_count; k++)
      tally_add(&m.counter[port][CNT_RX_TLP], tlp->choice, k, tlp->start + 1,
                tlp->end + EVENT_LATENCY, 1, maybe, 0);
  }
}

void ipn_model_rx_cut(int port, long long start_cycle, long long cycle) {
  advance(cycle);
  m.cut_start[port] = start_cycle;
  m.cuts++;
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s TLP from cycle %lld cut off by the reset in cycle %lld\n",
           port_names[port], start_cycle, cycle);
}

void ipn_model_port_reset(int port, long long cycle) {
  queue_t *queue;
  int i;

  advance(cycle);
  ow_port_reset(port, cycle);
  m.reset_last[port] = cycle;
  if (m.reset_first[port] == NEVER) {
    if (m.trace) printf("IPN_MODEL TRACE: port %s reset from cycle %lld\n", port_names[port], cycle);
    m.reset_first[port] = cycle;
    m.reset_start[port] = cycle;
    tbool_set(&m.in_reset[port], 1, cycle, cycle);
    lose_recent(port, cycle);

    /* A TLP that the reset cut off halfway counts its start beat, unless that came in the
     * window in which the pipeline may lose it. It is never decided, so it counts in no other
     * counter. */
    if (m.cut_start[port] != NEVER)
      tally_add(&m.counter[port][CNT_RX_TLP], -1, 0, m.cut_start[port] + 1, cycle + EVENT_LATENCY,
                1, m.cut_start[port] >= cycle - LOST_WINDOW, 0);
  }
  m.cut_start[port] = NEVER;

  /* Posted records through the port whose first beat had not left. The oldest write toward the
   * port may have been leaving when its TX stream went into reset, and a write that had started
   * there is abandoned, so for these two the discard count is left open. */
  for (i = 0; i < 2; i++) {
    int maybe_leaving = i == port;
    int head = i != port && cycle == m.reset_first[port];
    int j;

    queue = &m.posted[i];
    for (j = queue->head; j < queue->count; j++) {
      posted_t *record = (posted_t *)queue->slot[j];
      int toward = record->egress == port;

      if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
        continue;
      if (record->ingress != port && !toward) continue;
      if (record->start > cycle || record->reset_hit) {
        if (toward) maybe_leaving = 0;
        continue;
      }
      record->reset_hit = 1;
      if (record->send_deadline > cycle) record->send_deadline = cycle;
      if (!toward) record->poison_from = cycle;

      /* The next piece of the oldest write may already be offered to a stalled TX stream. Its
       * first beat is accepted later, and it is then finished poisoned. */
      if (head) record->stalled_from = cycle;
      head = 0;
      expose_record(record, FATE_RESET, &m.counter[port][CNT_RESET_DISCARD], cycle,
                    toward && (record->sent > 0 || maybe_leaving));
      if (toward && record->sent > 0) skip_posted(record, 0);
      if (toward) maybe_leaving = 0;
    }
  }

  regs_reset_port(port, cycle);

  /* Local completions and error requests of the port */
  queue = &m.completions[port];
  for (i = queue->head; i < queue->count; i++) {
    completion_t *cpl = (completion_t *)queue->slot[i];

    if (!cpl->item.done && cpl->send_deadline == NEVER) cpl->send_deadline = cycle;
  }
  queue = &m.error_queue[port];
  for (i = queue->head; i < queue->count; i++) queue->slot[i]->done = 1;

  /* Credit state restarts */
  check_releases(port, cycle);
  m.release_checks[port] = 0;
  for (i = 0; i < CRED_COUNT; i++) {
    tally_reset(&m.credit[port][i]);
    m.released[port][i] = 0;
  }
  if (cycle == m.reset_first[port]) {
    read_port_reset(port, cycle);
    revisit();
  }
  settle_revisits();
}

void ipn_model_set_cfg(int port, long long cycle, int bus, int device, long long bar0_base,
                       long long bar2_base, long long bar4_base, int mps, int mrrs,
                       int bus_master_en, int msix_en, int msix_mask) {
  port_cfg_t cfg;
  const port_cfg_t *before;
  int i;

  advance(cycle);
  memset(&cfg, 0, sizeof(cfg));
  cfg.bus = bus;
  cfg.device = device;
  cfg.bar0 = (uint64_t)bar0_base;
  cfg.bar2 = (uint64_t)bar2_base;
  cfg.bar4 = (uint64_t)bar4_base;
  cfg.mps = mps;
  cfg.mrrs = mrrs;
  cfg.bme = bus_master_en ? 1 : 0;
  cfg.msix_en = msix_en;
  cfg.msix_mask = msix_mask;
  before = cfg_now(port);
  read_cfg_change(port, before, &cfg, cycle);

  /* Bus Master Enable falling exposes every queued write toward the port */
  if (before->bme && !cfg.bme) {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++) {
      posted_t *record = (posted_t *)queue->slot[i];

      if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
        continue;
      if (record->bme_hit || record->reset_hit) continue;
      record->bme_hit = 1;
      expose_record(record, FATE_BME, &m.counter[port][CNT_BME_DISCARD], cycle, 0);
    }
  }

  /* MPS values a waiting write may be split at */
  {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++)
      ((posted_t *)queue->slot[i])->mps_mask |= mps_mask_of(mps);
  }

  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld config bus %d device %d mps %d bme %d\n",
           port_names[port], cycle, bus, device, mps, bus_master_en);
  if (m.cfg_count[port] == CFG_HISTORY) {
    memmove(&m.cfg[port][0], &m.cfg[port][1], (CFG_HISTORY - 1) * sizeof(cfg_entry_t));
    m.cfg_count[port]--;
  }
  m.cfg[port][m.cfg_count[port]].cycle = cycle;
  m.cfg[port][m.cfg_count[port]].cfg = cfg;
  m.cfg_count[port]++;
  revisit();
}

/* ------------------------------------------------------------------------------------ */
/* Received TLPs */

static int posted_in_use(int port, int credit) {
  long long lo;
  long long hi;

  tally_range(&m.credit[port][credit], NEVER, &lo, &hi);
  return (int)(lo - m.released[port][credit]);
}

static void rx_read_completion(tlp_t *tlp);

void ipn_model_rx_tlp(int port, long long start_cycle, long long cycle, const uint32_t *dws,
                      int ndw, int bar_hit, int poison) {
  tlp_t *tlp = (tlp_t *)calloc(1, sizeof(*tlp));

  advance(cycle);
  tlp->seq = ++m.seq;
  tlp->port = port;
  tlp->start = start_cycle;
  tlp->end = cycle;
  tlp->ndw = ndw > MAX_TLP_DW ? MAX_TLP_DW : ndw;
  tlp->dw = (uint32_t *)calloc((size_t)(tlp->ndw > 4 ? tlp->ndw : 4), sizeof(uint32_t));
  memcpy(tlp->dw, dws, (size_t)tlp->ndw * sizeof(uint32_t));
  tlp->bar_hit = bar_hit;
  tlp->poison = poison;
  tlp->choice = -1;
  decode(tlp);
  check_releases(port, start_cycle);

  tally_add(&m.counter[port][CNT_RX_TLP], -1, 0, start_cycle + 1, cycle + EVENT_LATENCY, 1, 0,
            (int)tlp->seq);

  /* Completions for pieces go to the tracker unless they are malformed */
  if (read_model() && tlp->cls == CLASS_CPL && !malformed_static(tlp) &&
      !(tlp->has_data && tlp->len * 4 > mps_bytes(cfg_now(port)->mps))) {
    rx_read_completion(tlp);
    free(tlp->dw);
    free(tlp);
    return;
  }

  /* A posted TLP beyond the credits we advertised may or may not find room. The pacer of
   * one-way mode does not look at the queue, so there the room follows the queue itself. */
  tlp->overflow_choices = 1;
  if (tlp->cls == CLASS_POSTED) {
    int ph = posted_in_use(port, CRED_PH) + 1;
    int pd = posted_in_use(port, CRED_PD) + data_credits(tlp);

    tlp->overflow_twoway = ph > 64 || pd > 1024;
    ow_rx_posted(tlp);
    if (tlp->overflow_twoway || tlp->overflow_oneway) tlp->overflow_choices = 3;
  }

  if (m.recent_count == m.recent_capacity) {
    m.recent_capacity = m.recent_capacity ? 2 * m.recent_capacity : 64;
    m.recent = (tlp_t **)realloc(m.recent, (size_t)m.recent_capacity * sizeof(tlp_t *));
  }
  m.recent[m.recent_count++] = tlp;
  hold_check(tlp);
  decide_all(tlp);
  if (tlp->cls == CLASS_POSTED) ow_rx_added(tlp);
  settle_revisits();
}

/* ------------------------------------------------------------------------------------ */
/* Transmitted TLPs, dispatch */

/* A TX stream carries one TLP at a time, so once a TLP starts after a write's deadline no piece
 * of that write can follow, and its discard is settled */
static void settle_deadlines(int port, long long start) {
  queue_t *queue = &m.posted[port];
  int i;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->send_deadline < start) skip_posted(record, 0);
  }
  queue_trim(queue);
}

int ipn_model_tx_tlp(int port, long long start_cycle, long long cycle, const uint32_t *dws,
                     int ndw, int poison) {
  int fmt;
  int type;
  int status = -1;

  advance(cycle);
  if (ndw < 3) {
    model_error("port %s cycle %lld: TLP of %d DWs leaves the bridge", port_names[port], cycle, ndw);
    return IPN_MODEL_MISMATCH;
  }
  fmt = (dws[0] >> 29) & 7;
  type = (dws[0] >> 24) & 0x1F;
  if (type == 0x0A || type == 0x0B) {
    int handled = 0;

    if (read_model()) status = tx_read_return(port, start_cycle, cycle, dws, ndw, poison, &handled);
    if (!handled) status = tx_completion(port, start_cycle, cycle, dws, ndw, poison);
  } else if (type == 0x00 && (fmt == 2 || fmt == 3)) {
    status = regs_tx_msix(port, start_cycle, dws, ndw, poison);
    if (status < 0) status = tx_posted(port, start_cycle, cycle, dws, ndw, poison);
  } else if (type == 0x00 && (fmt == 0 || fmt == 1) && read_model()) {
    status = tx_read_piece(port, start_cycle, cycle, dws, ndw);
  }
  m.last_tx_start[port] = start_cycle;
  settle_deadlines(port, start_cycle);
  if (status >= 0) return status;
  model_error("port %s cycle %lld: the bridge sends a TLP it never sends in this build",
              port_names[port], cycle);
  print_header("seen", dws, ndw, poison);
  return IPN_MODEL_MISMATCH;
}

/* ------------------------------------------------------------------------------------ */
/* Error requests */

int ipn_model_err_req(int port, long long cycle, int type, const uint32_t *header) {
  queue_t *queue = &m.error_queue[port];
  int i;
  error_request_t *first = NULL;

  advance(cycle);
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld: error request type %d for header %08x %08x %08x\n",
           port_names[port], cycle, type, header[0], header[1], header[2]);
  tally_add(&m.counter[port][CNT_ERR_SENT], -1, 0, cycle, cycle + 4, 1, 0, 0);
  if (read_model() && float_match(port, type, header)) return IPN_MODEL_OK;
  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    error_request_t *error = (error_request_t *)queue->slot[i];
    int state = alt_state(error->item.choice, error->item.alt);

    if (error->item.done || state == STATE_DEAD) continue;
    if (!first) first = error;
    if (error->type == type && !memcmp(error->header, header, sizeof(error->header))) {
      error_request_t *passed = NULL;
      int j;

      /* A held request may be decided after later TLPs of its port, except after a later
       * request that waits behind it */
      for (j = queue->head; j < i && !error->unordered; j++) {
        error_request_t *earlier = (error_request_t *)queue->slot[j];

        if (earlier->item.done || alt_state(earlier->item.choice, earlier->item.alt) == STATE_DEAD)
          continue;
        if (earlier->unordered) continue;
        if (earlier->held && !error->chained) continue;
        if (choice_drop(earlier->item.choice, earlier->item.alt)) continue;
        if (earlier->held && !earlier->optional) {
          if (!passed) passed = earlier;
          continue;
        }
        earlier->item.done = 1;
      }
      choice_keep(error->item.choice, error->item.alt);
      error->item.done = 1;
      queue_trim(queue);
      if (!passed) return IPN_MODEL_OK;
      model_error("port %s cycle %lld: error request passes that of an earlier request it waits "
                  "behind", port_names[port], cycle);
      print_header("earlier header", passed->header, 4, 0);
      print_header("seen header", header, 4, 0);
      return IPN_MODEL_MISMATCH;
    }
    if (state == STATE_CERTAIN && !error->optional && !error->unordered && !error->held &&
        type != ERR_UNEXPECTED_CPL &&
        !(type == ERR_POISONED && error->type != ERR_POISONED))
      break;
  }

  model_error("port %s cycle %lld: error request type %d does not match", port_names[port], cycle,
              type);
  if (first) {
    printf("  expected type %d\n", first->type);
    print_header("expected header", first->header, 4, 0);
  } else {
    printf("  expected: no error request on this port\n");
  }
  print_header("seen header", header, 4, 0);
  if (first && first->type == type && alt_state(first->item.choice, first->item.alt) == STATE_CERTAIN)
    first->item.done = 1;
  return IPN_MODEL_MISMATCH;
}

/* ------------------------------------------------------------------------------------ */
/* Credit releases */

void ipn_model_rx_release(int port, long long cycle, int ph, int pd, int nph, int npd) {
  int amount[CRED_COUNT];
  int i;

  advance(cycle);
  amount[CRED_PH] = ph;
  amount[CRED_PD] = pd;
  amount[CRED_NPH] = nph;
  amount[CRED_NPD] = npd;
  for (i = 0; i < CRED_COUNT; i++) m.released[port][i] += amount[i];
  ow_release(port, cycle, ph, pd);
  if (m.release_checks[port] == 64) check_releases(port, NEVER);
  m.release_check[port][m.release_checks[port]].cycle = cycle;
  memcpy(m.release_check[port][m.release_checks[port]].released, m.released[port],
         sizeof(m.released[port]));
  m.release_checks[port]++;
}

/* ------------------------------------------------------------------------------------ */
/* Management registers */

static uint32_t *set_register(set_t *set, int offset, uint32_t *write_mask, uint32_t *read_mask) {
  *read_mask = 0xFFFFFFFFu;
  if (offset < 0x80) {
    int side = offset >= 0x40;
    int field = offset & 0x3F;

    switch (field) {
    case 0x00:
      *write_mask = 0x3F07;
      return &set->dwin_ctrl[side];
    case 0x08:
      *write_mask = 0xFFFFFFFFu;
      *read_mask = 0xFFF00000u;
      return &set->dwin_lo[side];
    case 0x0C:
      *write_mask = 0xFFFFFFFFu;
      return &set->dwin_hi[side];
    case 0x10:
      *write_mask = 0x3F07;
      return &set->lwin_ctrl[side];
    default:
      return NULL;
    }
  }
  if (offset == 0x80) {
    *write_mask = 3;
    return &set->mode;
  }
  if (offset >= 0x90 && offset < 0xD0) {
    int range = (offset - 0x90) / 16;
    int word = ((offset - 0x90) % 16) / 4;

    *write_mask = (word == 0) ? 0xFFFFF001u : (word == 2) ? 0xFFFFF000u : 0xFFFFFFFFu;
    return &set->range[range][word];
  }
  return NULL;
}

static int segments_present(void) {
  return m.lut_window_en && m.model_lut;
}

void ipn_model_irq(long long cycle, int level) {
  int rose = level && !m.irq_level;

  advance(cycle);
  m.irq_level = level;

  /* With only the commit-done interrupt enabled, irq rises in the cycle after the flip, which
   * is the first cycle in which the commit no longer runs */
  if (rose && m.irq_watched && m.irq_enable == 1 && m.commit_pending && !m.commit_refused &&
      !m.flip_known) {
    flip_seen(cycle - 1);
    settle_commit(cycle);
  }
}

long long ipn_model_commits_live(void) {
  return m.live_count;
}

long long ipn_model_commit_worst(void) {
  return m.live_worst;
}

static int counter_register(int addr, int *port, int *index) {
  if (addr < REG_COUNTERS || addr >= REG_COUNTERS + 0x100) return 0;
  *port = (addr - REG_COUNTERS) / 0x80;
  *index = ((addr - REG_COUNTERS) % 0x80) / 4;
  return *index < CNT_COUNT;
}

int ipn_model_axi_write(long long cycle, int addr, int data, int strb) {
  uint32_t value = (uint32_t)data;
  int port;
  int index;

  advance(cycle);
  commit_counts();
  addr &= 0xFFFC;
  if ((strb & 0xF) != 0xF) return 2;

  if (counter_register(addr, &port, &index)) {
    tally_clear(&m.counter[port][index], cycle);
    return 0;
  }
  if (addr >= REG_SHADOW && addr < REG_SHADOW + 0x100) {
    uint32_t write_mask;
    uint32_t read_mask;
    uint32_t *field = set_register(&m.shadow, addr - REG_SHADOW, &write_mask, &read_mask);

    if (!field) return 0;
    if (m.commit_pending) return 2;
    *field = value & write_mask;
    note_shadow_write(addr - REG_SHADOW);
    return 0;
  }
  if (addr >= REG_SEGMENTS && addr < REG_SEGMENTS + 0x800) {
    int side = (addr - REG_SEGMENTS) / 0x400;
    int segment = ((addr - REG_SEGMENTS) % 0x400) / 8;
    int word = (addr / 4) & 1;

    if (!segments_present()) return 0;
    if (m.commit_pending) return 2;
    m.shadow.segment[side][segment][word] = value & (word ? 0xFFFFFFFFu : 0xFFFFE001u);
    m.written |= 2 << (2 * side);
    return 0;
  }

  switch (addr) {
  case REG_COMMIT:
    if (m.commit_pending) return 2;
    if (value & 1) start_commit(cycle);
    return 0;
  case REG_LOCK:
    if ((value & 1) && !m.lock.after) {
      tbool_set(&m.lock, 1, cycle, cycle + 2);
      revisit();
    }
    return 0;
  case REG_CPL_TIMEOUT:
    value &= 0xFFFF;
    m.cpl_timeout = value < 50 ? 50 : value > 50000 ? 50000 : value;
    return 0;
  case REG_TICK_DIV:
    m.tick_div = value & 0x3FF;
    return 0;
  case REG_PACER_CREDITS:
    ow_credits_write(cycle, m.pacer_credits, value & 0x00FFF0FFu);
    m.pacer_credits = value & 0x00FFF0FFu;
    return 0;
  case REG_PACER_INTERVAL:
    m.pacer_interval = value & 0xFFFF;
    ow_interval_write(cycle);
    return 0;
  case REG_CONTAIN_STATUS:
    if ((value & 1) && (m.contained.after || m.contained.before)) {
      tbool_set(&m.contained, 0, cycle, cycle + 2);
      m.contained.before = 1;
      revisit();
    }
    return 0;
  case REG_CONTAIN_MASK:
    m.contain_mask = value;
    return 0;
  case REG_IRQ_STATUS: {
    int bit;

    for (bit = 0; bit < IRQ_COUNT; bit++)
      if ((value >> bit) & 1) tally_clear(&m.irq[bit], cycle);
    return 0;
  }
  case REG_IRQ_ENABLE:
    m.irq_enable = value & 0xFF;
    return 0;
  default:
    return 0;
  }
}

/* Predicts a read; a tally whose value is not settled is checked later against its range */
static void predict_tally(tally_t *tally, long long cycle, int addr, int *data, int *mask) {
  long long lo;
  long long hi;

  tally_range(tally, cycle, &lo, &hi);
  *data = (int)(uint32_t)lo;
  *mask = -1;
  if (lo == hi) m.reads_exact++;
  else m.reads_ranged++;
  if (lo != hi) {
    *mask = 0;
    m.read_check.pending = 1;
    m.read_check.addr = addr;
    m.read_check.lo = lo;
    m.read_check.hi = hi;
    m.read_check.fixed_mask = 0;
  }
}

int ipn_model_axi_read(long long cycle, int addr, int *data, int *mask) {
  int port;
  int index;
  uint32_t value = 0;
  uint32_t known = 0xFFFFFFFFu;

  advance(cycle);
  commit_counts();
  addr &= 0xFFFC;
  m.read_check.pending = 0;

  if (counter_register(addr, &port, &index)) {
    predict_tally(&m.counter[port][index], cycle, addr, data, mask);
    return 0;
  }
  if (addr >= REG_SHADOW && addr < REG_SHADOW + 0x100) {
    uint32_t write_mask;
    uint32_t *field = set_register(&m.shadow, addr - REG_SHADOW, &write_mask, &known);

    value = field ? *field : 0;
  } else if (addr >= REG_LIVE && addr < REG_LIVE + 0x100) {
    uint32_t write_mask;
    uint32_t *field = set_register(&m.live, addr - REG_LIVE, &write_mask, &known);
    uint32_t *before = set_register(&m.live_before, addr - REG_LIVE, &write_mask, &known);

    value = field ? *field : 0;
    if (field && m.commit_pending) known &= ~(*field ^ *before);
  } else if (addr >= REG_SEGMENTS && addr < REG_SEGMENTS + 0x800) {
    int side = (addr - REG_SEGMENTS) / 0x400;
    int segment = ((addr - REG_SEGMENTS) % 0x400) / 8;
    int word = (addr / 4) & 1;

    value = segments_present() ? m.shadow.segment[side][segment][word] : 0;
  } else {
    switch (addr) {
    case REG_ID:
      value = 0x49504E31u;
      break;
    case REG_BUILD:
      value = (uint32_t)((m.lut_window_en ? 1 : 0) | (m.doorbell_en ? 2 : 0) |
                         (m.read_path_en ? 4 : 0) | (1 << 8));
      break;
    case REG_COMMIT_STATUS:
      value = (uint32_t)((m.last_refused << 1) | (m.epoch << 2) | (m.commits_done << 16));
      if (m.commit_pending) known = 0x0000FFF8u;
      break;
    case REG_LOCK:
      value = (uint32_t)m.lock.after;
      break;
    case REG_CPL_TIMEOUT:
      value = m.cpl_timeout;
      break;
    case REG_TICK_DIV:
      value = m.tick_div;
      break;
    case REG_PACER_CREDITS:
      value = m.pacer_credits;
      break;
    case REG_PACER_INTERVAL:
      value = m.pacer_interval;
      break;
    case REG_CONTAIN_STATUS: {
      int state = tbool_choices(&m.contained, cycle - 1, cycle - 1);

      /* The type field after an exit is not defined, so it is only checked while contained */
      if (state == 3) known = 0;
      else if (state == 2) value = (uint32_t)(1 | (m.contain_type << 8));
      else known = 0xFFFFE0FFu;
      break;
    }
    case REG_CONTAIN_MASK:
      value = m.contain_mask | (1u << 17);
      break;
    case REG_IRQ_STATUS: {
      int bit;

      for (bit = 0; bit < IRQ_COUNT; bit++) {
        long long lo;
        long long hi;

        if (bit == IRQ_LOG_NOT_EMPTY || bit == IRQ_LOG_DROPPED) {
          known &= ~(1u << bit);
          continue;
        }
        tally_range(&m.irq[bit], cycle, &lo, &hi);
        if (lo > 0) value |= 1u << bit;
        else if (hi > 0) known &= ~(1u << bit);
      }
      break;
    }
    case REG_IRQ_ENABLE:
      value = m.irq_enable;
      break;
    case REG_LOG_STATUS:
    case REG_TIME_US:
      known = 0;
      break;
    default:
      if (addr >= REG_LOG_DATA && addr < REG_LOG_DATA + 32) known = 0;
      break;
    }
  }
  *data = (int)(value & known);
  *mask = (int)known;
  if (known == 0xFFFFFFFFu) m.reads_exact++;
  else m.reads_masked++;
  if (known != 0xFFFFFFFFu) {
    m.read_check.pending = 1;
    m.read_check.addr = addr;
    m.read_check.lo = -1;
    m.read_check.hi = -1;
    m.read_check.fixed_mask = known;
    m.read_check.fixed_value = value & known;
  }
  return 0;
}

void ipn_model_axi_read_result(long long cycle, int addr, int data) {
  uint32_t value = (uint32_t)data;

  advance(cycle);
  addr &= 0xFFFC;

  /* Counter ranges */
  if (m.read_check.pending && m.read_check.addr == addr && m.read_check.lo >= 0) {
    int port;
    int index;
    const char *name = counter_register(addr, &port, &index) ? counter_names[index] : "";

    if ((long long)value < m.read_check.lo || (long long)value > m.read_check.hi)
      model_error("AXI cycle %lld: register 0x%04x %s read %u, expected %lld to %lld", cycle, addr,
                  name, value, m.read_check.lo, m.read_check.hi);
    else if (m.trace)
      printf("IPN_MODEL TRACE: AXI cycle %lld register %s read %u, allowed %lld to %lld\n", cycle,
             name, value, m.read_check.lo, m.read_check.hi);
  }
  m.read_check.pending = 0;

  if (addr == REG_LOG_STATUS) audit_status_read(cycle, value);

  /* What a read tells about the commit and containment */
  if (addr == REG_COMMIT_STATUS && m.commit_pending && !(value & 1)) {
    settle_commit(cycle);
    commit_counts();
    if (((value >> 1) & 1) != (uint32_t)m.last_refused || ((value >> 2) & 1) != (uint32_t)m.epoch ||
        (value >> 16) != (uint32_t)m.commits_done)
      model_error("AXI cycle %lld: COMMIT_STATUS 0x%08x after the commit, expected refused %d epoch "
                  "%d commits %d",
                  cycle, value, m.last_refused, m.epoch, m.commits_done);
  }
  if (addr == REG_CONTAIN_STATUS && m.contained.hi == NEVER && cycle > m.contained.lo) {
    m.contained.after = (int)(value & 1);
    m.contained.hi = cycle;
    if (value & 1) m.contain_type = (int)((value >> 8) & 0x1F);
  }
}

/* ------------------------------------------------------------------------------------ */
/* End of test */

int ipn_model_final_check(long long cycle) {
  int errors_before;
  int port;
  int i;

  advance(cycle);
  errors_before = m.errors;

  /* Commits seen going live through the interrupt */
  if (m.live_count)
    printf("PERF reconfig_cycles commits=%lld worst=%lld drained=%lld worst_after_read=%lld\n",
           m.live_count, m.live_worst, m.drained_count, m.drained_worst);

  for (port = 0; port < 2; port++) {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++) {
      posted_t *record = (posted_t *)queue->slot[i];

      if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
        continue;
      if (skip_posted(record, 0)) continue;
      model_error("port %s: write from cycle %lld to 0x%llx never left (%d of %d DWs sent)",
                  port_names[port], record->start, (unsigned long long)record->addr, record->sent,
                  record->len);
    }
    queue = &m.completions[port];
    for (i = queue->head; i < queue->count; i++) {
      completion_t *cpl = (completion_t *)queue->slot[i];

      if (cpl->item.done || alt_state(cpl->item.choice, cpl->item.alt) == STATE_DEAD) continue;
      if (cpl->send_deadline != NEVER || choice_drop(cpl->item.choice, cpl->item.alt)) continue;
      model_error("port %s: completion for the request of cycle %lld never left", port_names[port],
                  cpl->start);
      print_header("expected", cpl->header, 3, 0);
    }
    queue = &m.error_queue[port];
    for (i = queue->head; i < queue->count; i++) {
      error_request_t *error = (error_request_t *)queue->slot[i];

      if (error->item.done || alt_state(error->item.choice, error->item.alt) == STATE_DEAD) continue;
      if (error->optional || choice_drop(error->item.choice, error->item.alt)) continue;
      model_error("port %s: error request type %d never came", port_names[port], error->type);
      print_header("expected header", error->header, 4, 0);
    }
  }

  for (port = 0; port < 2; port++) {
    check_releases(port, NEVER);
    for (i = 0; i < CRED_COUNT; i++) {
      long long lo;
      long long hi;

      tally_range(&m.credit[port][i], NEVER, &lo, &hi);
      if (m.released[port][i] < lo || m.released[port][i] > hi)
        model_error("port %s: %lld %s credits released at the end, expected %lld to %lld",
                    port_names[port], m.released[port][i], credit_names[i], lo, hi);
    }
  }

  read_final_check();
  regs_final_check();
  ow_final_check();
  audit_final();
  printf("IPN_MODEL: AXI reads predicted exactly %lld, by range %lld, with bits masked %lld\n",
         m.reads_exact, m.reads_ranged, m.reads_masked);
  printf("IPN_MODEL: TLPs cut off by a port reset %lld\n", m.cuts);
  printf("IPN_MODEL: final check at cycle %lld, %d errors in total, %d found now\n", cycle,
         m.errors, m.errors - errors_before);
  return m.errors;
}

int ipn_model_error_count(void) {
  return m.errors;
}

int ipn_model_open_reads(void) {
  return read_open_count();
}

void ipn_model_settle(long long cycle) {
  int port;
  int i;

  advance(cycle);
  for (port = 0; port < 2; port++) {
    queue_t *queue = &m.posted[port];

    for (i = queue->head; i < queue->count; i++) skip_posted((posted_t *)queue->slot[i], 0);
    queue_trim(queue);
  }
}

#include "ipn_model_posted.c"
#include "ipn_model_read.c"
#include "ipn_model_commit.c"
#include "ipn_model_regs.c"
#include "ipn_model_oneway.c"
#include "ipn_model_audit.c"
