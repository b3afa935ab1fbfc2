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

/* Read path hooks */
static int read_model(void);
static void read_timeouts(void);
static void read_contain(long long at);
static void read_loosen(void);
static void read_reset_all(void);
static void read_port_reset(int port, long long cycle);
static void read_cfg_change(int port, const port_cfg_t *before, const port_cfg_t *after,
                            long long cycle);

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
/* Decode stage */

static int class_of(int kind) {
  switch (kind) {
  case KIND_MWR:
  case KIND_MSG:
    return CLASS_POSTED;
  case KIND_CPL:
  case KIND_CPL_LOCKED:
    return CLASS_CPL;
  case KIND_RESERVED:
    return CLASS_NONE;
  default:
    return CLASS_NP;
  }
}

static int kind_of(int fmt, int type) {
  int with_data = (fmt & 2) != 0;
  int four = (fmt & 1) != 0;

  if (fmt > 3) return KIND_RESERVED;
  if (type == 0x00) return with_data ? KIND_MWR : KIND_MRD;
  if (type == 0x01) return with_data ? KIND_RESERVED : KIND_MRD_LOCKED;
  if (type == 0x02) return four ? KIND_RESERVED : (with_data ? KIND_IO_WR : KIND_IO_RD);
  if (type == 0x04 || type == 0x05)
    return four ? KIND_RESERVED : (with_data ? KIND_CFG_WR : KIND_CFG_RD);
  if (type == 0x0A) return four ? KIND_RESERVED : KIND_CPL;
  if (type == 0x0B) return four ? KIND_RESERVED : KIND_CPL_LOCKED;
  if (type == 0x0C) return with_data ? KIND_FETCH_ADD : KIND_RESERVED;
  if (type == 0x0D) return with_data ? KIND_SWAP : KIND_RESERVED;
  if (type == 0x0E) return with_data ? KIND_CAS : KIND_RESERVED;
  if ((type & 0x18) == 0x10) return four ? KIND_MSG : KIND_RESERVED;
  return KIND_RESERVED;
}

static int is_memory(int kind) {
  return kind == KIND_MRD || kind == KIND_MRD_LOCKED || kind == KIND_MWR;
}

static void decode(tlp_t *tlp) {
  const uint32_t *dw = tlp->dw;
  int i;

  tlp->fmt = (dw[0] >> 29) & 7;
  tlp->type = (dw[0] >> 24) & 0x1F;
  tlp->kind = kind_of(tlp->fmt, tlp->type);
  tlp->cls = class_of(tlp->kind);
  tlp->hdr = (tlp->fmt & 1) ? 4 : 3;
  tlp->has_data = (tlp->fmt & 2) != 0;
  tlp->len = dw[0] & 0x3FF;
  if (tlp->len == 0) tlp->len = 1024;
  tlp->tc = (dw[0] >> 20) & 7;
  tlp->attr = (int)(((dw[0] >> 16) & 4) | ((dw[0] >> 12) & 3));
  tlp->tag_high = (int)((dw[0] >> 19) & 0x11);
  tlp->th = (dw[0] >> 16) & 1;
  tlp->td = (dw[0] >> 15) & 1;
  tlp->ep = (dw[0] >> 14) & 1;
  tlp->at = (dw[0] >> 10) & 3;
  for (i = 0; i < 4; i++) tlp->header[i] = (i < tlp->ndw && i < tlp->hdr) ? dw[i] : 0;
  tlp->rid = tlp->header[1] >> 16;
  tlp->tag = (tlp->header[1] >> 8) & 0xFF;
  tlp->first_be = tlp->header[1] & 0xF;
  tlp->last_be = (tlp->header[1] >> 4) & 0xF;
  tlp->msg_code = tlp->header[1] & 0xFF;
  if (tlp->hdr == 4)
    tlp->addr = ((uint64_t)tlp->header[2] << 32) | (tlp->header[3] & ~3u);
  else
    tlp->addr = tlp->header[2] & ~3u;
  tlp->payload = tlp->ndw - tlp->hdr - tlp->td;
}

/* Checks that do not depend on the config shadow */
static int malformed_static(const tlp_t *tlp) {
  if (tlp->ndw < tlp->hdr) return 1;
  if (tlp->has_data && tlp->payload != tlp->len) return 1;
  if (!tlp->has_data && tlp->payload != 0) return 1;
  if (is_memory(tlp->kind)) {
    if ((tlp->addr & 0xFFF) + (uint64_t)tlp->len * 4 > 4096) return 1;
    if (tlp->len == 1 && tlp->last_be != 0) return 1;
    if (tlp->len > 1 && (tlp->first_be == 0 || tlp->last_be == 0)) return 1;
  }
  return 0;
}

static int data_credits(const tlp_t *tlp) {
  return tlp->has_data ? (tlp->len + 3) / 4 : 0;
}

/* Byte Count and Lower Address of a completion without data or of a BAR0 read */
static int memory_byte_count(int len, int first_be, int last_be) {
  int low = 0;
  int high = 0;

  if (len == 1) {
    int bits = first_be & 0xF;
    int first;
    int last;

    if (!bits) return 1;
    for (first = 0; !(bits & (1 << first)); first++) {
    }
    for (last = 3; !(bits & (1 << last)); last--) {
    }
    return last - first + 1;
  }
  while (low < 4 && !(first_be & (1 << low))) low++;
  while (high < 4 && !(last_be & (8 >> high))) high++;
  return len * 4 - low - high;
}

static void completion_fields(const tlp_t *tlp, int *byte_count, int *lower_address) {
  switch (tlp->kind) {
  case KIND_MRD:
  case KIND_MRD_LOCKED: {
    int offset = 0;

    while (offset < 3 && tlp->first_be && !(tlp->first_be & (1 << offset))) offset++;
    if (!tlp->first_be) offset = 0;
    *byte_count = memory_byte_count(tlp->len, tlp->first_be, tlp->last_be);
    *lower_address = (int)(tlp->addr & 0x7C) | offset;
    break;
  }
  case KIND_FETCH_ADD:
  case KIND_SWAP:
    *byte_count = tlp->len * 4;
    *lower_address = 0;
    break;
  case KIND_CAS:
    *byte_count = tlp->len * 2;
    *lower_address = 0;
    break;
  default:
    *byte_count = 4;
    *lower_address = 0;
    break;
  }
}

/* ------------------------------------------------------------------------------------ */
/* Windows and translation */

static int window_size(uint32_t ctrl) {
  int size = (ctrl >> 8) & 0x3F;

  if (!(ctrl & 1) || size < 20 || size > 36) return 0;
  return size;
}

static uint64_t low_mask(int bits) {
  return bits >= 64 ? ~0ull : ((1ull << bits) - 1);
}

/* Returns 1 and the translated address when the request is inside a window of its side */
static int translate(const set_t *set, int side, const port_cfg_t *cfg, const tlp_t *tlp,
                     uint64_t *xaddr, uint32_t *policy) {
  if (tlp->bar_hit & 2) {
    int size = window_size(set->dwin_ctrl[side]);
    uint64_t target = ((uint64_t)set->dwin_hi[side] << 32) | set->dwin_lo[side];

    if (!size || (tlp->addr >> size) != (cfg->bar2 >> size)) return 0;
    *xaddr = (target & ~low_mask(size)) | (tlp->addr & low_mask(size));
    *policy = set->dwin_ctrl[side];
    return 1;
  }
  if ((tlp->bar_hit & 4) && m.model_lut && m.lut_window_en) {
    int size = window_size(set->lwin_ctrl[side]);
    int index;
    uint64_t target;

    if (!size || (tlp->addr >> size) != (cfg->bar4 >> size)) return 0;
    index = (int)((tlp->addr >> (size - 7)) & 0x7F);
    if (!(set->segment[side][index][0] & 1)) return 0;
    target = ((uint64_t)set->segment[side][index][1] << 32) | set->segment[side][index][0];
    *xaddr = (target & ~low_mask(size - 7)) | (tlp->addr & low_mask(size - 7));
    *policy = set->lwin_ctrl[side];
    return 1;
  }
  return 0;
}

static uint64_t range_base(const uint32_t *range) {
  return ((uint64_t)range[1] << 20) | (range[0] >> 12);
}

static uint64_t range_limit(const uint32_t *range) {
  return ((uint64_t)range[3] << 20) | (range[2] >> 12);
}

static int in_secure_range(const set_t *set, uint64_t address) {
  uint64_t page = address >> 12;
  int i;

  for (i = 0; i < 4; i++)
    if ((set->range[i][0] & 1) && page >= range_base(set->range[i]) &&
        page <= range_limit(set->range[i]))
      return 1;
  return 0;
}

/* ------------------------------------------------------------------------------------ */
/* Decision table */

typedef struct {
  const set_t *set;
  const port_cfg_t *in_cfg;
  const port_cfg_t *out_cfg;
  int contained;
  int dest_reset;
  int lock;
  int overflow;
} context_t;

static void count(outcome_t *out, int port, int counter) {
  out->counters[out->counter_count++] = port * CNT_COUNT + counter;
}

static void complete(outcome_t *out, int status, int err_type) {
  out->kind = OUT_COMPLETE;
  out->cpl_status = status;
  out->err_type = err_type;
}

static uint32_t bar0_read_value(int port, int offset, uint32_t *mask) {
  *mask = 0xFFFFFFFFu;
  if (regs_bar0_mask(offset, mask)) return 0;
  if (offset == BAR0_DROP_COUNT) {
    long long lo;
    long long hi;

    tally_range(&m.drop_count[port], m.now, &lo, &hi);
    if (lo != hi) *mask = 0;
    return (uint32_t)lo;
  }
  return 0;
}

static int oneway_mode(const set_t *set) {
  return set->mode & 1;
}

static int oneway_sender(const set_t *set) {
  return (set->mode >> 1) & 1;
}

static void decide_rules(const tlp_t *tlp, const context_t *ctx, outcome_t *out) {
  int port = tlp->port;
  int other = 1 - port;
  int posted = tlp->cls == CLASS_POSTED;
  int oneway = oneway_mode(ctx->set);
  int sender = oneway_sender(ctx->set);
  uint64_t xaddr = 0;
  uint32_t policy = 0;

  /* Rule 1 */
  if (tlp->kind != KIND_MRD && tlp->kind != KIND_MWR) {
    out->rule = 1;
    out->reason = REASON_UNSUPPORTED_TYPE;
    if (!posted) {
      complete(out, CPL_UR, ERR_UNSUPPORTED);
      count(out, port, CNT_UR);
    } else if (!(tlp->kind == KIND_MSG && tlp->msg_code == 0x7F)) {
      out->err_type = ERR_UNSUPPORTED;
      count(out, port, CNT_UR);
    } else {
      out->reason = REASON_NONE;
    }
    return;
  }
  if (tlp->at != 0) {
    out->rule = 1;
    out->reason = REASON_UNSUPPORTED_TYPE;
    if (!posted) complete(out, CPL_UR, ERR_UNSUPPORTED);
    else out->err_type = ERR_UNSUPPORTED;
    count(out, port, CNT_UR);
    return;
  }

  /* Rule 2, for any DW the write covers */
  if (posted && (tlp->bar_hit & 1) && oneway && sender == other) {
    int i;

    for (i = 0; i < tlp->len; i++) {
      int offset = (int)((tlp->addr + 4u * (unsigned)i) & 0x3FFC);

      if (offset == BAR0_DB_RING || (offset >= BAR0_SCRATCH && offset < BAR0_SCRATCH + 64)) {
        out->rule = 2;
        out->reason = REASON_ONEWAY_RECEIVER_BAR0;
        count(out, port, CNT_DROP_POSTED);
        return;
      }
    }
  }

  /* Rule 3 */
  if (tlp->bar_hit & 1) {
    int size_ok = tlp->len == 1 || (tlp->len == 2 && !(tlp->addr & 7));

    out->rule = 3;
    if (!size_ok) {
      out->reason = REASON_BAR0_SIZE;
      if (posted) out->err_type = ERR_UNSUPPORTED;
      else complete(out, CPL_UR, ERR_UNSUPPORTED);
      count(out, port, CNT_UR);
      return;
    }
    if (!posted) {
      int offset = (int)(tlp->addr & 0x3FFC);
      int i;

      complete(out, CPL_SC, 0);
      out->cpl_data = 1;
      for (i = 0; i < tlp->len; i++)
        out->data[i] = bar0_read_value(port, offset + 4 * i, &out->data_mask[i]);
    } else {
      out->sender_live = oneway && sender == port;
    }
    return;
  }

  /* Rule 4 */
  if (!translate(ctx->set, port, ctx->in_cfg, tlp, &xaddr, &policy)) {
    out->rule = 4;
    out->reason = REASON_OUTSIDE_WINDOW;
    if (posted) out->err_type = ERR_UNSUPPORTED;
    else complete(out, CPL_UR, ERR_UNSUPPORTED);
    count(out, port, CNT_UR);
    return;
  }

  /* Rule 5 */
  if (oneway && sender == port && !posted) {
    out->rule = 5;
    out->reason = REASON_ONEWAY_SENDER_NP;
    complete(out, CPL_CA, ERR_COMPLETER_ABORT);
    count(out, port, CNT_CA);
    return;
  }

  /* Rule 6 */
  if (ctx->dest_reset || !ctx->out_cfg->bme) {
    out->rule = 6;
    out->reason = REASON_DEST_UNAVAILABLE;
    if (posted) {
      count(out, port, CNT_DROP_POSTED);
    } else {
      complete(out, CPL_UR, ERR_UNSUPPORTED);
      count(out, port, CNT_UR);
    }
    return;
  }

  /* Rules 7 to 9 */
  if ((oneway && sender == other) || ctx->contained) {
    out->rule = 7;
    out->reason = REASON_ONEWAY_OR_CONTAINED;
  } else if (!((policy >> (posted ? 1 : 2)) & 1)) {
    out->rule = 8;
    out->reason = REASON_POLICY;
  } else if (port == IPN_PORT_HOST && in_secure_range(ctx->set, xaddr) &&
             (!posted || ctx->lock)) {
    out->rule = 9;
    out->reason = REASON_SECURE_RANGE;
  }
  if (out->rule) {
    if (posted) {
      count(out, port, CNT_DROP_POSTED);
    } else {
      complete(out, CPL_CA, ERR_COMPLETER_ABORT);
      count(out, port, CNT_CA);
    }
    return;
  }

  /* Rule 10 */
  out->rule = 10;
  if (posted) {
    out->kind = OUT_FORWARD;
    out->egress = other;
    out->xaddr = xaddr;
    count(out, port, CNT_FWD_POSTED);
  } else if (read_model()) {
    out->kind = OUT_FORWARD;
    out->egress = other;
    out->xaddr = xaddr;
    count(out, port, CNT_FWD_NP);
  } else {
    out->reason = REASON_NO_READ_PATH;
    complete(out, CPL_UR, ERR_UNSUPPORTED);
    count(out, port, CNT_UR);
  }
}

/* A BAR0 write that carries a doorbell ring: it covers DB_RING with some byte enabled */
static int rings_doorbell(const tlp_t *tlp) {
  int i;

  if (!m.doorbell_en || !(tlp->bar_hit & 1) || tlp->cls != CLASS_POSTED) return 0;
  for (i = 0; i < tlp->len; i++) {
    int be = i == 0 ? tlp->first_be : (i == tlp->len - 1 ? tlp->last_be : 0xF);

    if ((int)((tlp->addr + 4u * (unsigned)i) & 0x3FFC) == BAR0_DB_RING && be) return 1;
  }
  return 0;
}

/* The sender of live one-way mode without room: a write that rule 10 forwards, or a doorbell
 * ring, is dropped and counted on the receiver. Every other decision stands. */
static void oneway_overflow(const tlp_t *tlp, outcome_t *out) {
  int receiver = 1 - tlp->port;

  if (out->kind == OUT_FORWARD) {
    out->kind = OUT_DROP;
    out->egress = 0;
    out->xaddr = 0;
    out->counter_count = 1;
  } else if (out->rule == 3 && out->reason == REASON_NONE && rings_doorbell(tlp)) {
    out->no_ring = 1;
  } else {
    return;
  }
  out->reason = REASON_OVERFLOW;
  out->oneway_drop = 1;
  count(out, receiver, CNT_OVERFLOW_DROP);
}

static void decide(const tlp_t *tlp, const context_t *ctx, outcome_t *out) {
  int port = tlp->port;
  int sender_live = oneway_mode(ctx->set) && oneway_sender(ctx->set) == port;

  memset(out, 0, sizeof(*out));
  out->kind = OUT_DROP;
  count(out, port, CNT_RX_TLP);

  /* Credits released for this TLP */
  if (tlp->cls == CLASS_POSTED) {
    out->credits[CRED_PH] = 1;
    out->credits[CRED_PD] = data_credits(tlp);
  } else if (tlp->cls == CLASS_NP) {
    out->credits[CRED_NPH] = 1;
    out->credits[CRED_NPD] = data_credits(tlp);
  }

  /* Receiver overflow. The sender of live one-way mode goes through the table instead. The
   * credits stay owed and leave in order like those of a dropped TLP. */
  if (tlp->cls == CLASS_POSTED && ctx->overflow && !sender_live && tlp->overflow_twoway) {
    out->reason = REASON_OVERFLOW;
    out->err_type = ERR_RECEIVER_OVERFLOW;
    count(out, port, CNT_OVERFLOW);
    goto contain;
  }

  /* Malformed */
  if (tlp->kind == KIND_RESERVED || tlp->fmt == 4) {
    memset(out->credits, 0, sizeof(out->credits));
    out->reason = REASON_MALFORMED;
    out->err_type = ERR_MALFORMED;
    count(out, port, CNT_MALFORMED);
    goto contain;
  }
  if (malformed_static(tlp) ||
      (tlp->has_data && tlp->len * 4 > mps_bytes(ctx->in_cfg->mps))) {
    out->reason = REASON_MALFORMED;
    out->err_type = ERR_MALFORMED;
    count(out, port, CNT_MALFORMED);
    goto contain;
  }

  /* Completions have no tracker to go to */
  if (tlp->cls == CLASS_CPL) {
    out->reason = REASON_UNEXPECTED_CPL;
    out->err_type = ERR_UNEXPECTED_CPL;
    count(out, port, CNT_UNEXPECTED_CPL);
    goto contain;
  }

  /* Poisoned requests with data */
  if (tlp->has_data && (tlp->ep || tlp->poison)) {
    out->reason = REASON_POISONED;
    out->err_type = ERR_POISONED;
    count(out, port, CNT_POISONED);
    if (tlp->cls == CLASS_NP) {
      out->kind = OUT_COMPLETE;
      out->cpl_status = CPL_UR;
      count(out, port, CNT_UR);
    }
    goto contain;
  }

  decide_rules(tlp, ctx, out);
  if (tlp->cls == CLASS_POSTED && ctx->overflow && sender_live && tlp->overflow_oneway)
    oneway_overflow(tlp, out);

contain:
  if (out->err_type) out->contain = (int)(((m.contain_mask | (1u << 17)) >> out->err_type) & 1);
}

/* ------------------------------------------------------------------------------------ */
/* Commit hold */

/* Window bits: direct and lookup-table window of port H, then those of port S */
static int window_bit(int port, int bar_hit) {
  if (bar_hit & 2) return 1 << (2 * port);
  if (bar_hit & 4) return 2 << (2 * port);
  return 0;
}

static void note_shadow_write(int offset) {
  if (offset >= 0x80) {
    m.written = 0xF;
    return;
  }
  m.written |= ((offset & 0x3F) == 0x10 ? 2 : 1) << (2 * (offset >= 0x40));
}

/* Last cycle of the flip of a commit, HOLD_OPEN while it is not bounded */
static long long flip_bound(int tag) {
  if (tag == m.commit_tag) return m.flip_known ? m.flip_hi : HOLD_OPEN;
  if (tag > 0 && tag < m.commit_tag && m.commit_tag - tag < HOLD_HISTORY)
    return m.flip_history[tag % HOLD_HISTORY];
  return -NEVER;
}

/* Last cycle in which the waiting requests of a commit may still be decided */
static long long drain_bound(int tag) {
  long long flip = flip_bound(tag);

  return flip >= HOLD_OPEN ? HOLD_OPEN : flip + HELD_SLACK;
}

/* Last cycle in which a held request may still be decided */
static long long held_until(const tlp_t *tlp) {
  long long until;

  if (!tlp->held) return -NEVER;
  until = drain_bound(tlp->hold_tag);
  return until > tlp->end + DECIDE_SLACK ? until : tlp->end + DECIDE_SLACK;
}

/* The set a request that surely waited for its commit's flip is decided by. When a later commit
 * may flip before it is decided, both sets stay open. */
static const set_t *held_set(const tlp_t *tlp) {
  if (!tlp->held || !tlp->hold_sure) return NULL;
  if (tlp->hold_tag == m.commit_tag) return &m.live;
  if (tlp->hold_tag == m.commit_tag - 1 && held_until(tlp) < m.flip_lo) return &m.live_before;
  return NULL;
}

static int held_tag(const tlp_t *tlp) {
  return tlp->held ? HELD_TAG_BASE + tlp->hold_tag : 0;
}

/* Requests that may wait behind a waiting request of their port */
static int may_chain(const tlp_t *tlp) {
  return tlp->cls == CLASS_NP && tlp->kind != KIND_RESERVED && tlp->fmt != 4 &&
         !malformed_static(tlp);
}

/* A non-posted request waits when it hits an affected window's BAR, or behind one that waits,
 * also after the flip until the waiting ones are decided. The chain of a port outlives the start
 * of the next commit, because under steady traffic its requests may still wait then. */
static void hold_check(tlp_t *tlp) {
  int port = tlp->port;
  int chained;
  int hit;

  if (!m.commit_tag || !may_chain(tlp)) return;
  chained = m.chain_tag[port] && tlp->start <= drain_bound(m.chain_tag[port]);
  hit = !m.commit_refused && tlp->end + DECIDE_SLACK >= m.commit_start &&
        !(m.flip_known && tlp->start > m.flip_hi) &&
        (m.oneway_entry || (window_bit(port, tlp->bar_hit) & m.affected));
  if (!chained && !hit) return;

  tlp->held = 1;
  if (hit) {
    tlp->hold_tag = m.commit_tag;
    tlp->hold_sure = tlp->start > m.commit_start + HOLD_ONSET;
  } else {
    /* Behind a request that surely waits for the flip, this one waits for it too */
    tlp->hold_tag = m.chain_tag[port];
    tlp->hold_sure = m.chain_sure[port];
  }
  if (m.chain_tag[port] != tlp->hold_tag) m.chain_sure[port] = 0;
  m.chain_tag[port] = tlp->hold_tag;
  m.chain_sure[port] |= tlp->hold_sure;
}

/* ------------------------------------------------------------------------------------ */
/* Expected output of one alternative */

static void contain_enter(int certain, long long at, int type);
static void expect_read(tlp_t *tlp, int choice, int alt, const outcome_t *out);
static void expose_record(posted_t *record, int cause, tally_t *tally, long long cycle, int maybe);
static int skip_posted(posted_t *record, int dry_run);

static void ow_note_record(const tlp_t *tlp, int alt, posted_t *record);

static void expect_posted(tlp_t *tlp, int choice, int alt, const outcome_t *out) {
  posted_t *record = (posted_t *)calloc(1, sizeof(*record));
  int payload_offset = tlp->hdr;

  record->item.seq = tlp->seq;
  record->item.choice = choice;
  record->item.alt = alt;
  record->fate = -1;
  record->ingress = tlp->port;
  record->egress = out->egress;
  record->start = tlp->start;
  record->end = tlp->end;
  record->addr = out->xaddr;
  record->len = tlp->len;
  record->first_be = tlp->first_be;
  record->last_be = tlp->last_be;
  record->tc = tlp->tc;
  record->attr = tlp->attr;
  record->payload = (uint32_t *)malloc((size_t)tlp->len * sizeof(uint32_t));
  memcpy(record->payload, tlp->dw + payload_offset, (size_t)tlp->len * sizeof(uint32_t));
  record->mps_mask = mps_mask_of(cfg_now(out->egress)->mps);
  record->send_deadline = NEVER;
  record->poison_from = NEVER;
  record->stalled_from = NEVER;
  record->last_start = NEVER;
  record->left_at = NEVER;

  /* A reset that has already started discards the record at once */
  if (m.reset_last[out->egress] >= tlp->start || m.reset_last[tlp->port] >= tlp->start) {
    int reset_port = m.reset_last[out->egress] >= tlp->start ? out->egress : tlp->port;

    tally_add(&m.counter[reset_port][CNT_RESET_DISCARD], choice, alt, m.now, m.now + EVENT_LATENCY,
              1, 0, 0);
    record->item.done = 1;
    record->reset_hit = 1;
  }
  queue_insert(&m.posted[out->egress], &record->item);
  ow_note_record(tlp, alt, record);

  /* Forwarded under the old Bus Master Enable, it is discarded at egress under the new one */
  if (!record->item.done && !cfg_now(out->egress)->bme) {
    record->bme_hit = 1;
    expose_record(record, FATE_BME, &m.counter[out->egress][CNT_BME_DISCARD], m.now, 0);
  }
}

static void expect_completion(tlp_t *tlp, int choice, int alt, const outcome_t *out) {
  completion_t *cpl = (completion_t *)calloc(1, sizeof(*cpl));
  int byte_count;
  int lower_address;
  int lock = tlp->kind == KIND_MRD_LOCKED;

  completion_fields(tlp, &byte_count, &lower_address);
  cpl->item.seq = tlp->seq;
  cpl->item.choice = choice;
  cpl->item.alt = alt;
  cpl->port = tlp->port;
  cpl->start = tlp->start;
  cpl->end = tlp->end;
  cpl->send_deadline = NEVER;
  cpl->with_data = out->cpl_data;
  cpl->len = out->cpl_data ? tlp->len : 0;
  cpl->header[0] = ((uint32_t)(out->cpl_data ? 2 : 0) << 29) | ((uint32_t)(lock ? 0x0B : 0x0A) << 24) |
                   ((uint32_t)tlp->tag_high << 19) | ((uint32_t)tlp->tc << 20) |
                   ((uint32_t)(tlp->attr & 4) << 16) | ((uint32_t)(tlp->attr & 3) << 12) |
                   (uint32_t)(cpl->len & 0x3FF);
  cpl->header[1] = ((uint32_t)out->cpl_status << 13) | (uint32_t)(byte_count & 0xFFF);
  cpl->header[2] = ((uint32_t)tlp->rid << 16) | ((uint32_t)tlp->tag << 8) |
                   (uint32_t)(lower_address & 0x7F);
  cpl->data[0] = out->data[0];
  cpl->data[1] = out->data[1];
  cpl->data_mask[0] = out->data_mask[0];
  cpl->data_mask[1] = out->data_mask[1];
  cpl->bar0 = out->cpl_data;
  cpl->offset = (int)(tlp->addr & 0x3FFC);
  if (m.reset_last[tlp->port] >= tlp->start) cpl->item.done = 1;
  queue_insert(&m.completions[tlp->port], &cpl->item);
}

static int pending_errors(int port) {
  queue_t *queue = &m.error_queue[port];
  int i;
  int pending = 0;

  for (i = queue->head; i < queue->count; i++)
    if (!queue->slot[i]->done && alt_state(queue->slot[i]->choice, queue->slot[i]->alt) != STATE_DEAD)
      pending++;
  return pending;
}

static error_request_t *expect_error(tlp_t *tlp, int choice, int alt, int type) {
  error_request_t *error = (error_request_t *)calloc(1, sizeof(*error));

  error->item.seq = tlp->seq;
  error->item.choice = choice;
  error->item.alt = alt;
  error->type = type;
  memcpy(error->header, tlp->header, sizeof(error->header));
  if (tlp->hdr == 3) error->header[3] = 0;

  /* The queue is 16 deep and its drain is up to the controller, so near full we cannot tell
   * whether the request was kept. */
  error->optional = pending_errors(tlp->port) >= ERR_QUEUE_DEPTH - 2;

  /* Completions are judged by the tracker, not by translation, so their reports may pass the
   * reports of requests that arrived before them */
  error->unordered = tlp->cls == CLASS_CPL;
  if (m.reset_last[tlp->port] >= tlp->start) error->item.done = 1;
  queue_insert(&m.error_queue[tlp->port], &error->item);
  return error;
}

static void apply_alt(tlp_t *tlp, int choice, int alt) {
  const outcome_t *out = &m.choice[choice].alt[alt];
  long long lo = tlp->start + 1;
  long long hi = tlp->held ? held_until(tlp) + EVENT_LATENCY : tlp->end + EVENT_LATENCY;
  int i;
  int certain = alt_state(choice, alt) == STATE_CERTAIN;

  audit_decision(tlp, choice, alt, lo, hi);
  for (i = 0; i < out->counter_count; i++) {
    int port = out->counters[i] / CNT_COUNT;
    int counter = out->counters[i] % CNT_COUNT;

    if (counter == CNT_RX_TLP && !tlp->lost_possible) continue;
    tally_add(&m.counter[port][counter], choice, alt, lo, hi, 1, 0, held_tag(tlp));
  }

  /* A revisit may still add an alternative to a settled choice, so credit events stay apart
   * from the base until the TLP can no longer be revisited. Folding them earlier counted the
   * credits of such a TLP twice. */
  for (i = 0; i < CRED_COUNT; i++)
    if (out->credits[i])
      tally_add(&m.credit[tlp->port][i], choice, alt, 0, tlp->end + REVISIT_HORIZON,
                out->credits[i], 0, 0);
  if (out->err_type) {
    error_request_t *error = expect_error(tlp, choice, alt, out->err_type);

    error->held = tlp->held;
    error->chained = may_chain(tlp) && out->err_type != ERR_MALFORMED;
    tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, 0, held_tag(tlp));
  }
  if (out->oneway_drop) {
    tally_add(&m.drop_count[1 - tlp->port], choice, alt, lo, hi, 1, 0, 0);
    tally_add(&m.irq[IRQ_OVERFLOW_DROP], choice, alt, lo, hi, 1, 0, 0);
  }
  if (out->kind == OUT_FORWARD && tlp->cls == CLASS_POSTED) expect_posted(tlp, choice, alt, out);
  if (out->kind == OUT_FORWARD && tlp->cls == CLASS_NP) expect_read(tlp, choice, alt, out);
  if (out->kind == OUT_COMPLETE) expect_completion(tlp, choice, alt, out);
  if (out->rule == 3 && tlp->cls == CLASS_POSTED && (out->reason == REASON_NONE || out->no_ring))
    regs_bar0_write(tlp, choice, alt, out->no_ring, out->sender_live);
  if (out->contain) {
    int entering = tbool_choices(&m.contained, tlp->start, tlp->end + DECIDE_SLACK) & 1;

    if (entering)
      tally_add(&m.irq[IRQ_CONTAINMENT], choice, alt, lo, hi, 1, !(certain && !(m.contained.after)), 0);
    contain_enter(certain, tlp->end, out->err_type);
  }
}

static int same_outcome(const outcome_t *a, const outcome_t *b) {
  outcome_t left = *a;
  outcome_t right = *b;

  left.rule = right.rule = 0;
  left.reason = right.reason = 0;
  return !memcmp(&left, &right, sizeof(left));
}

/* Rule 6 is evaluated at the decision, and a TLP is counted there. One whose end beat came more
 * than LOST_WINDOW cycles before a reset of its own port must be counted, so the decision, and
 * with it the look at the destination's reset and Bus Master Enable, is no later than that. */
static int dest_reset_choices(const tlp_t *tlp, long long a, long long b) {
  const tbool_t *reset = &m.in_reset[1 - tlp->port];

  /* The flag keeps only its last change, so a window that ended before the last reset began
   * is seen out of reset here */
  if (reset->before && !reset->after && b < m.reset_start[1 - tlp->port]) return 1;
  return tbool_choices(reset, a, b);
}

/* Enumerates every context the decision may have seen and adds the outcomes not yet known */
static void decide_all(tlp_t *tlp) {
  long long a = tlp->start;
  long long b = tlp->end + DECIDE_SLACK;
  const set_t *sets[2];
  const port_cfg_t *in_cfgs[4];
  const port_cfg_t *out_cfgs[4];
  int set_count = 0;
  int in_count;
  int out_count;
  int contained = tbool_choices(&m.contained, a, b);
  int lock = tbool_choices(&m.lock, a, b);
  int dest_reset;
  int other = 1 - tlp->port;
  int first_new;
  int s, i, o, c, r, l, v, k;
  long long out_end = tlp->end + LOST_WINDOW;

  if (tlp->choice >= 0 && m.choice[tlp->choice].observed) return;

  /* A held request sees every context up to its late decision */
  if (held_until(tlp) > b) {
    b = held_until(tlp);
    out_end = b;
    contained = tbool_choices(&m.contained, a, b);
    lock = tbool_choices(&m.lock, a, b);
  }
  dest_reset = dest_reset_choices(tlp, a, out_end);

  /* Live set either side of a flip */
  if (held_set(tlp)) {
    sets[set_count++] = held_set(tlp);
  } else if (b < m.flip_lo) {
    sets[set_count++] = &m.live_before;
  } else if (a > m.flip_hi) {
    sets[set_count++] = &m.live;
  } else {
    sets[set_count++] = &m.live_before;
    sets[set_count++] = &m.live;
  }
  in_count = cfg_choices(tlp->port, a, b, in_cfgs, 4);
  out_count = cfg_choices(other, a, out_end, out_cfgs, 4);

  if (tlp->choice < 0) tlp->choice = new_choice();
  first_new = m.choice[tlp->choice].alt_count;
  for (s = 0; s < set_count; s++)
    for (i = 0; i < in_count; i++)
      for (o = 0; o < out_count; o++)
        for (c = 0; c < 2; c++)
          for (r = 0; r < 2; r++)
            for (l = 0; l < 2; l++)
              for (v = 0; v < 2; v++) {
                context_t ctx;
                outcome_t out;
                choice_t *choice;
                int known = 0;

                if (!((contained >> c) & 1) || !((dest_reset >> r) & 1) || !((lock >> l) & 1) ||
                    !((tlp->overflow_choices >> v) & 1))
                  continue;
                ctx.set = sets[s];
                ctx.in_cfg = in_cfgs[i];
                ctx.out_cfg = out_cfgs[o];
                ctx.contained = c;
                ctx.dest_reset = r;
                ctx.lock = l;
                ctx.overflow = v;
                decide(tlp, &ctx, &out);
                choice = &m.choice[tlp->choice];
                for (k = 0; k < choice->alt_count; k++)
                  if (same_outcome(&choice->alt[k], &out)) known = 1;
                if (known) continue;
                if (choice->alt_count == MAX_ALTS) {
                  model_error("port %s cycle %lld: more than %d possible outcomes for one TLP",
                              port_names[tlp->port], tlp->end, MAX_ALTS);
                  continue;
                }
                choice->alt = (outcome_t *)realloc(choice->alt,
                                                   (size_t)(choice->alt_count + 1) * sizeof(out));
                choice->alt[choice->alt_count] = out;
                choice->alive |= 1u << choice->alt_count;
                choice->alt_count++;
              }

  /* Lost in the pipeline by a reset of its own port */
  if (tlp->lost_possible) {
    choice_t *choice = &m.choice[tlp->choice];
    int known = 0;

    for (k = 0; k < choice->alt_count; k++)
      if (choice->alt[k].lost) known = 1;
    if (!known && choice->alt_count == MAX_ALTS) {
      model_error("port %s cycle %lld: more than %d possible outcomes for one TLP",
                  port_names[tlp->port], tlp->end, MAX_ALTS);
    } else if (!known) {
      outcome_t out;

      memset(&out, 0, sizeof(out));
      out.kind = OUT_DROP;
      out.lost = 1;
      choice->alt = (outcome_t *)realloc(choice->alt,
                                         (size_t)(choice->alt_count + 1) * sizeof(out));
      choice->alt[choice->alt_count] = out;
      choice->alive |= 1u << choice->alt_count;
      choice->alt_count++;
    }
  }

  /* Items are placed once every new alternative is known, so certainty is right */
  for (k = first_new; k < m.choice[tlp->choice].alt_count; k++) {
    const outcome_t *out = &m.choice[tlp->choice].alt[k];

    if (m.trace)
      printf("IPN_MODEL TRACE: port %s rx %lld-%lld %s addr 0x%llx len %d: outcome %d rule %d "
             "kind %d error %d to 0x%llx%s%s\n",
             port_names[tlp->port], tlp->start, tlp->end, type_name(tlp->fmt, tlp->type),
             (unsigned long long)tlp->addr, tlp->len, k, out->rule, out->kind, out->err_type,
             (unsigned long long)out->xaddr, out->lost ? " lost" : "", tlp->held ? " held" : "");
    apply_alt(tlp, tlp->choice, k);
  }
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
/* Transmitted TLPs */

/* Builds piece number of the record that starts at its current offset, with len DWs */
static int build_piece(const posted_t *record, int len, int rid, uint32_t *dw) {
  uint64_t addr = record->addr + (uint64_t)record->sent * 4;
  int first_dw = record->sent;
  int last_dw = record->sent + len - 1;
  int first_be;
  int last_be;
  int hdr = addr >> 32 ? 4 : 3;
  int i;

  if (record->len == 1) first_be = record->first_be;
  else if (first_dw == 0) first_be = record->first_be;
  else if (first_dw == record->len - 1) first_be = record->last_be;
  else first_be = 0xF;
  if (len == 1) last_be = 0;
  else if (last_dw == record->len - 1) last_be = record->last_be;
  else last_be = 0xF;

  dw[0] = ((uint32_t)(hdr == 4 ? 3 : 2) << 29) | ((uint32_t)record->tc << 20) |
          ((uint32_t)(record->attr & 4) << 16) | ((uint32_t)(record->attr & 3) << 12) |
          (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)last_be << 4) | (uint32_t)first_be;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  for (i = 0; i < len; i++) dw[hdr + i] = record->payload[first_dw + i];
  return hdr + len;
}

static int piece_length(const posted_t *record, int mps_code) {
  int bytes = mps_bytes(mps_code);
  uint64_t addr = record->addr + (uint64_t)record->sent * 4;
  int room = (int)((uint64_t)bytes - addr % (uint64_t)bytes) / 4;
  int left = record->len - record->sent;

  return left < room ? left : room;
}

/* Returns 1 when the TLP is the next piece of the record; on 0 fills expected for a report */
static int match_posted(posted_t *record, int port, long long start, long long end,
                        const uint32_t *dws, int ndw, int poison, uint32_t *expected,
                        int *expected_ndw) {
  const port_cfg_t *cfgs[4];
  int cfg_count = cfg_choices(port, start, start, cfgs, 4);
  int bme = 0;
  int mps;
  int i;
  int best = -1;

  *expected_ndw = 0;
  for (i = 0; i < cfg_count; i++) bme |= cfgs[i]->bme;
  for (mps = 0; mps < 2; mps++) {
    int len;

    if (!((record->mps_mask >> mps) & 1)) continue;
    len = piece_length(record, mps);
    if (best < 0 || (int)(dws[0] & 0x3FF) == len) best = len;
  }
  /* Data of a piece sent poisoned after a reset of its ingress port is not compared */
  for (i = 0; i < cfg_count; i++) {
    int compared;

    *expected_ndw = build_piece(record, best, requester_id(cfgs[i]), expected);
    compared = poison && end >= record->poison_from ? (((expected[0] >> 29) & 1) ? 4 : 3) : ndw;
    if (*expected_ndw == ndw && !memcmp(expected, dws, (size_t)compared * sizeof(uint32_t))) break;
  }
  if (i == cfg_count) return 0;
  if (!bme) return 0;
  if (start > record->send_deadline &&
      !(poison && start > record->stalled_from && m.last_tx_start[port] < record->stalled_from))
    return 0;

  /* A piece still leaving when its ingress port resets is finished poisoned */
  if (end > record->poison_from && !poison) return 0;
  if (end < record->poison_from && poison) return 0;
  return 1;
}

static void finish_posted(posted_t *record) {
  record->item.done = 1;
  free(record->payload);
  record->payload = NULL;
}

/* Settles a record that was not sent in full, or returns 0 when it had to be. A discard explains
 * the gap whether or not the write was forwarded, so the decision itself stays open then. */
static int skip_posted(posted_t *record, int dry_run) {
  int state = alt_state(record->item.choice, record->item.alt);
  int discard = record->fate >= 0 && (alt_state(record->fate, FATE_BME) != STATE_DEAD ||
                                      alt_state(record->fate, FATE_RESET) != STATE_DEAD);

  if (state == STATE_DEAD || record->item.done) return 1;
  if (discard) {
    if (!dry_run) {
      choice_drop(record->fate, FATE_SENT);
      finish_posted(record);
    }
    return 1;
  }
  if (record->sent == 0 && state == STATE_POSSIBLE) {
    if (!dry_run) choice_drop(record->item.choice, record->item.alt);
    return 1;
  }
  return 0;
}

static int tx_posted(int port, long long start, long long end, const uint32_t *dws, int ndw,
                     int poison) {
  queue_t *queue = &m.posted[port];
  uint32_t expected[4 + 1024];
  int expected_ndw = 0;
  int i;
  int first_required = -1;

  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];
    uint32_t candidate[4 + 1024];
    int candidate_ndw;

    if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
      continue;
    if (match_posted(record, port, start, end, dws, ndw, poison, candidate, &candidate_ndw)) {
      int j;

      for (j = queue->head; j < i; j++) skip_posted((posted_t *)queue->slot[j], 0);
      choice_keep(record->item.choice, record->item.alt);
      record->sent += (int)(dws[0] & 0x3FF);
      record->last_start = start;
      record->offered_after = m.last_tx_start[port];
      if (end > m.last_from_other[port]) m.last_from_other[port] = end;
      if (record->sent >= record->len) {
        if (record->fate >= 0) choice_keep(record->fate, FATE_SENT);
        record->left_at = end;
        finish_posted(record);
      }
      queue_trim(queue);
      return IPN_MODEL_OK;
    }
    if (!skip_posted(record, 1)) {
      memcpy(expected, candidate, (size_t)candidate_ndw * sizeof(uint32_t));
      expected_ndw = candidate_ndw;
      first_required = i;
      break;
    }
  }

  model_error("port %s cycle %lld: posted TLP does not match the expected write", port_names[port],
              end);
  if (expected_ndw)
    print_header("expected", expected, expected_ndw, 0);
  else
    printf("  expected: no posted TLP on this port\n");
  print_header("seen", dws, ndw, poison);
  if (expected_ndw) print_difference(expected, expected_ndw, dws, ndw);
  for (i = 0; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];
    uint64_t seen = ((dws[0] >> 29) & 1) ? ((uint64_t)dws[2] << 32) | dws[3] : dws[2];

    if ((record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD) &&
        seen >= record->addr && seen < record->addr + 4ull * (uint64_t)record->len) {
      printf("    the seen write falls in a write received in cycle %lld that must no longer "
             "leave (discarded or dropped, %d of %d DWs sent)\n",
             record->start, record->sent, record->len);
      return IPN_MODEL_MISMATCH;
    }
  }
  if (first_required < 0) return IPN_MODEL_MISMATCH;

  /* A write whose header is right but whose data or poison is wrong is still consumed */
  if (expected_ndw && ndw > 4 &&
      !memcmp(expected, dws, (size_t)(((dws[0] >> 29) & 1) ? 4 : 3) * sizeof(uint32_t))) {
    posted_t *record = (posted_t *)queue->slot[first_required];

    record->sent += (int)(dws[0] & 0x3FF);
    if (record->sent >= record->len || (dws[0] & 0x3FF) == 0) finish_posted(record);
    return IPN_MODEL_MISMATCH;
  }

  /* When the seen write is a later one, the writes it passed are given up so that one fault
   * is reported once */
  for (i = first_required + 1; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];
    uint32_t candidate[4 + 1024];
    int candidate_ndw;
    int j;

    if (record->item.done || alt_state(record->item.choice, record->item.alt) == STATE_DEAD)
      continue;
    if (!match_posted(record, port, start, end, dws, ndw, poison, candidate, &candidate_ndw))
      continue;
    printf("    the seen write arrived in cycle %lld and passed or replaced the expected one from "
           "cycle %lld\n",
           record->start, ((posted_t *)queue->slot[first_required])->start);
    for (j = queue->head; j < i; j++) {
      posted_t *earlier = (posted_t *)queue->slot[j];

      if (earlier->item.done || alt_state(earlier->item.choice, earlier->item.alt) == STATE_DEAD)
        continue;
      if (!skip_posted(earlier, 0)) finish_posted(earlier);
    }
    choice_keep(record->item.choice, record->item.alt);
    record->sent += (int)(dws[0] & 0x3FF);
    if (record->sent >= record->len) finish_posted(record);
    break;
  }
  return IPN_MODEL_MISMATCH;
}

/* A BAR0 read completion must not pass writes toward its port that arrived before it */
static int check_stamp(const completion_t *cpl, int port, long long cycle) {
  queue_t *queue = &m.posted[port];
  int i;
  int status = IPN_MODEL_OK;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->start >= cpl->start) continue;
    if (alt_state(record->item.choice, record->item.alt) == STATE_DEAD) continue;
    if (skip_posted(record, 1)) {
      skip_posted(record, 0);
      continue;
    }
    model_error("port %s cycle %lld: BAR0 read completion (read started in cycle %lld) passed a "
                "write that started in cycle %lld",
                port_names[port], cycle, cpl->start, record->start);
    printf("  write address 0x%llx, %d of %d DWs sent\n", (unsigned long long)record->addr,
           record->sent, record->len);
    status = IPN_MODEL_MISMATCH;
  }
  return status;
}

static int build_completion(const completion_t *cpl, int completer, uint32_t *dw,
                            const uint32_t *seen, int seen_ndw) {
  int i;

  dw[0] = cpl->header[0];
  dw[1] = cpl->header[1] | ((uint32_t)completer << 16);
  dw[2] = cpl->header[2];
  for (i = 0; i < cpl->len; i++) {
    dw[3 + i] = cpl->data[i];
    if (3 + i < seen_ndw) dw[3 + i] = (cpl->data[i] & cpl->data_mask[i]) | (seen[3 + i] & ~cpl->data_mask[i]);
  }
  return 3 + cpl->len;
}

static int tx_completion(int port, long long start, long long end, const uint32_t *dws, int ndw,
                         int poison) {
  queue_t *queue = &m.completions[port];
  const port_cfg_t *cfgs[4];
  int cfg_count = cfg_choices(port, start, start, cfgs, 4);
  uint32_t expected[8];
  int expected_ndw = 0;
  int i;
  int stop = -1;

  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    completion_t *cpl = (completion_t *)queue->slot[i];
    int state = alt_state(cpl->item.choice, cpl->item.alt);
    int k;

    if (cpl->item.done || state == STATE_DEAD) continue;
    for (k = 0; k < cfg_count; k++) {
      uint32_t candidate[8];
      int candidate_ndw = build_completion(cpl, requester_id(cfgs[k]), candidate, dws, ndw);

      if (!expected_ndw) {
        memcpy(expected, candidate, sizeof(candidate));
        expected_ndw = candidate_ndw;
      }
      if (candidate_ndw == ndw && !memcmp(candidate, dws, (size_t)ndw * sizeof(uint32_t)) &&
          !poison && start <= cpl->send_deadline) {
        int j;
        int status = IPN_MODEL_OK;

        for (j = queue->head; j < i; j++) {
          completion_t *earlier = (completion_t *)queue->slot[j];

          if (!earlier->item.done && alt_state(earlier->item.choice, earlier->item.alt) != STATE_DEAD) {
            /* One discarded by a reset of its port was decided all the same */
            if (earlier->send_deadline != NEVER || !choice_drop(earlier->item.choice, earlier->item.alt))
              earlier->item.done = 1;
          }
        }
        choice_keep(cpl->item.choice, cpl->item.alt);
        cpl->item.done = 1;
        if (cpl->bar0) status = check_stamp(cpl, port, end);
        if (cpl->bar0 &&
            regs_bar0_read_check(port, cpl->start, start, cpl->offset, cpl->len, dws + 3))
          status = IPN_MODEL_MISMATCH;
        queue_trim(queue);
        return status;
      }
    }
    if (state == STATE_CERTAIN && cpl->send_deadline == NEVER) {
      stop = i;
      break;
    }
  }

  model_error("port %s cycle %lld: completion does not match the expected one", port_names[port],
              end);
  if (expected_ndw)
    print_header("expected", expected, expected_ndw, 0);
  else
    printf("  expected: no completion on this port\n");
  print_header("seen", dws, ndw, poison);
  if (expected_ndw) print_difference(expected, expected_ndw, dws, ndw);
  if (stop >= 0 && ndw >= 3 && expected_ndw && (expected[2] & 0xFFFFFF00u) == (dws[2] & 0xFFFFFF00u))
    queue->slot[stop]->done = 1;
  return IPN_MODEL_MISMATCH;
}

/* ------------------------------------------------------------------------------------ */
/* Read path */

#define TAGS 256
#define LIVE_PIECES 128
#define TIMEOUT_SLACK 600
#define TIMEOUT_EARLY 8

/* Cycles after the end of a read in which pieces already on their way may still be issued */
#define END_SLACK 32

/* A piece is issued when the egress takes it, which can be this many cycles before its MRd
 * starts on TX, so its timer may have started that much earlier */
#define ISSUE_EARLY 64

/* Longest wait of a piece taken by the egress before its requester's port reset */
#define DISCARD_SLACK 400
#define READ_TAG_BASE 0x40000000

/* End of an event window that only an observation closes. NEVER would make the window end when
 * the event's choice is settled. */
#define OPEN_END (NEVER / 2)

typedef struct read_s read_t;

typedef struct {
  read_t *read;
  int port;
  int tag;
  int first_dw;
  int ndw;
  int next;
  uint64_t addr;
  uint32_t header[4];
  long long issued;
  long long deadline_lo;
  long long deadline_hi;
  int orphan;
  int tie_choice;
} piece_t;

static void audit_timeout(const piece_t *piece, int choice, int alt);
static void audit_timeout_maybe(const piece_t *piece);

struct read_s {
  item_t item;
  int id;
  int ingress;
  int egress;
  long long start;
  long long end;
  uint64_t addr;
  uint64_t xaddr;
  int len;
  int first_be;
  int last_be;
  int tc;
  int attr;
  int rid;
  int tag;
  int tag_high;
  uint32_t *data;
  unsigned char *have;
  unsigned char *poison;
  long long *arrival;
  long long *ready;
  int issued;
  int returned;
  unsigned mrrs_mask;
  int discarded;
  long long discarded_at;
  int finished;
  long long finished_at;
  int window;

  /* Certain end: status, and the DWs that may still be returned before it */
  int ended;
  int end_status;
  int end_bridge;
  int fail_lo;
  int fail_hi;
  long long end_at;

  /* Uncertain ends */
  int tie_choice;
  int tie_lo;
  int tie_hi;
  long long bme_fall;
  int bme_lo;
  int loose;
  int late_timeout;
  int end_contained;

  /* A completer status for an earlier piece that came after the read had ended */
  int alt_status;
  int alt_lo;
  int alt_hi;
};

/* Error requests of the read path, matched in any order against the port's requests */
typedef struct {
  int port;
  int type;
  uint32_t header[4];
  int header_known;
  uint32_t key;
  int choice;
  int alt;
  int optional;
  int done;
  long long lo;
  read_t *read;
} floating_error_t;

static struct {
  queue_t reads[2];
  piece_t *live[2][TAGS];
  long long quarantine[2][TAGS];
  int live_count[2];
  int live_peak[2];
  long long reset_began[2];
  int fresh_piece[2];
  long long next_deadline;
  floating_error_t **errors;
  int error_count;
  int error_capacity;
  int next_id;
  long long pieces_issued[2];
  long long returned_bytes[2];
  long long outcomes[4];
  struct {
    int port;
    long long end;
    long long seq;
    read_t *read;
    int error_index;
  } recent_cpl[64];
  int recent_cpl_head;
} rp;

static int read_model(void) {
  return m.model_read && m.read_path_en;
}

static int mrrs_bytes(int code) {
  return 128 << (code > 5 ? 5 : code);
}

static int first_offset(int first_be) {
  int offset = 0;

  if (!first_be) return 0;
  while (!(first_be & (1 << offset))) offset++;
  return offset;
}

/* Bytes of DWs [from, len) of a request, as Byte Count counts them */
static int bytes_from(const read_t *read, int from) {
  int last_trailing = 0;

  if (from == 0) return memory_byte_count(read->len, read->first_be, read->last_be);
  if (read->len == 1) return 0;
  while (last_trailing < 4 && !(read->last_be & (8 >> last_trailing))) last_trailing++;
  return (read->len - from) * 4 - last_trailing;
}

static int read_lower_address(const read_t *read, int dw) {
  uint64_t byte = read->addr + 4ull * (uint64_t)dw + (dw == 0 ? first_offset(read->first_be) : 0);

  return (int)(byte & 0x7F);
}

static int read_state(const read_t *read) {
  return alt_state(read->item.choice, read->item.alt);
}

static int read_tag_of(const read_t *read) {
  return READ_TAG_BASE + read->id;
}

static floating_error_t *float_error(int port, int type, const uint32_t *header, int choice, int alt,
                                     long long lo) {
  floating_error_t *error = (floating_error_t *)calloc(1, sizeof(*error));

  if (rp.error_count == rp.error_capacity) {
    rp.error_capacity = rp.error_capacity ? 2 * rp.error_capacity : 64;
    rp.errors = (floating_error_t **)realloc(rp.errors,
                                             (size_t)rp.error_capacity * sizeof(*rp.errors));
  }
  error->port = port;
  error->type = type;
  if (header) {
    memcpy(error->header, header, sizeof(error->header));
    error->header_known = 1;
  }
  error->choice = choice;
  error->alt = alt;
  error->lo = lo;
  error->optional = pending_errors(port) >= ERR_QUEUE_DEPTH - 2;
  rp.errors[rp.error_count++] = error;
  tally_add(&m.irq[IRQ_ERR_HOST + port], choice, alt, lo, NEVER, 1, 1, 0);
  audit_report(port, type, choice, alt, lo);
  if (((m.contain_mask | (1u << 17)) >> type) & 1)
    contain_enter(alt_state(choice, alt) == STATE_CERTAIN, lo, type);
  return error;
}

static void count_event(int port, int counter, int choice, int alt, long long lo, long long hi,
                        int maybe, int tag) {
  tally_add(&m.counter[port][counter], choice, alt, lo, hi, 1, maybe, tag);
}

static void free_read(read_t *read) {
  free(read->data);
  free(read->have);
  free(read->poison);
  free(read->arrival);
  free(read->ready);
  free(read);
}

static void read_reset_all(void) {
  int port;
  int i;

  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = 0; i < queue->count; i++) free_read((read_t *)queue->slot[i]);
    queue->head = 0;
    queue->count = 0;
    for (i = 0; i < TAGS; i++) {
      free(rp.live[port][i]);
      rp.live[port][i] = NULL;
      rp.quarantine[port][i] = -NEVER;
    }
    rp.live_count[port] = 0;
  }
  for (i = 0; i < rp.error_count; i++) free(rp.errors[i]);
  rp.error_count = 0;
  rp.next_deadline = NEVER;
  rp.recent_cpl_head = 0;
  memset(rp.recent_cpl, 0, sizeof(rp.recent_cpl));
}

/* ------------------------------------------------------------------------------------ */
/* Forwarded reads */

static void expect_read(tlp_t *tlp, int choice, int alt, const outcome_t *out) {
  read_t *read = (read_t *)calloc(1, sizeof(*read));
  const port_cfg_t *cfgs[4];
  int count;
  int i;

  read->item.seq = tlp->seq;
  read->item.choice = choice;
  read->item.alt = alt;
  read->id = ++rp.next_id;
  read->ingress = tlp->port;
  read->egress = out->egress;
  read->start = tlp->start;
  read->end = tlp->end;
  read->addr = tlp->addr;
  read->xaddr = out->xaddr;
  read->len = tlp->len;
  read->first_be = tlp->first_be;
  read->last_be = tlp->last_be;
  read->tc = tlp->tc;
  read->attr = tlp->attr;
  read->rid = tlp->rid;
  read->tag = tlp->tag;
  read->tag_high = tlp->tag_high;
  read->data = (uint32_t *)calloc((size_t)read->len, sizeof(uint32_t));
  read->have = (unsigned char *)calloc((size_t)read->len, 1);
  read->poison = (unsigned char *)calloc((size_t)read->len, 1);
  read->arrival = (long long *)calloc((size_t)read->len, sizeof(long long));
  read->ready = (long long *)calloc((size_t)read->len, sizeof(long long));
  read->tie_choice = -1;
  read->bme_fall = NEVER;
  read->window = window_bit(tlp->port, tlp->bar_hit);
  count = cfg_choices(read->egress, tlp->start, m.now, cfgs, 4);
  for (i = 0; i < count; i++) read->mrrs_mask |= 1u << cfgs[i]->mrrs;
  read->mrrs_mask |= 1u << cfg_now(read->egress)->mrrs;

  /* A reset that has started discards or ends the read at once */
  if (m.reset_last[read->ingress] >= tlp->start) {
    read->discarded = 1;
    read->discarded_at = m.now;
  } else if (m.reset_last[read->egress] >= tlp->start &&
             rp.reset_began[read->egress] > tlp->start) {
    /* Forwarded with a reset of the egress port in its decision window: decided before the
     * reset, which ends it with CA, or after it, as an ordinary read */
    read->loose = 1;
  } else if (m.contained.after) {
    /* Forwarded just before containment, which ends it */
    read->ended = 1;
    read->end_status = CPL_CA;
    read->end_bridge = 1;
    read->end_at = m.now;
  }
  if (!cfg_now(read->egress)->bme) {
    read->bme_fall = m.now;
    read->bme_lo = 0;
  }
  queue_insert(&rp.reads[read->ingress], &read->item);
  if (read->ended && !read->discarded)
    count_event(read->ingress, CNT_CA, choice, alt, tlp->end, OPEN_END, 0, read_tag_of(read));
}

/* The first DW of the first piece that has not received all its data */
static int first_incomplete(const read_t *read) {
  int dw = 0;

  while (dw < read->len && read->have[dw]) dw++;
  return dw;
}

/* Where a read that ends now stops: data may still be returned from lo (the first piece not
 * complete) up to hi (the data that has arrived in order) */
static void failing_point(const read_t *read, int *lo, int *hi) {
  int port = read->egress;
  int tag;

  *lo = read->issued;
  for (tag = 0; tag < TAGS; tag++) {
    const piece_t *piece = rp.live[port][tag];

    if (piece && piece->read == read && piece->first_dw < *lo) *lo = piece->first_dw;
  }
  *hi = first_incomplete(read);
  if (*hi < *lo) *lo = *hi;
}

/* Pieces of the read from DW from on become orphans */
static void orphan_pieces(read_t *read, int from) {
  int port = read->egress;
  int tag;

  for (tag = 0; tag < TAGS; tag++)
    if (rp.live[port][tag] && rp.live[port][tag]->read == read &&
        rp.live[port][tag]->first_dw >= from)
      rp.live[port][tag]->orphan = 1;
}

static void note_drain(const read_t *read, long long at);

/* Ends a read early; a bridge CA counts on the requester's port once the completion shows */
static void end_read(read_t *read, int status, int bridge, int fail_lo, int fail_hi, long long at) {
  if (read->ended || read->finished || read->discarded) return;
  if (read_state(read) == STATE_DEAD) return;
  if (first_incomplete(read) >= read->len && read->issued >= read->len) return;
  read->ended = 1;
  read->end_status = status;
  read->end_bridge = bridge;
  read->fail_lo = fail_lo;
  read->fail_hi = fail_hi;
  read->end_at = at;
  note_drain(read, at);
  orphan_pieces(read, fail_hi);

  /* An earlier piece still in flight may either be waited for or given up */
  {
    int lo;
    int hi;

    failing_point(read, &lo, &hi);
    if (lo < read->fail_lo) read->fail_lo = lo;
  }
  if (bridge)
    count_event(read->ingress, CNT_CA, read->item.choice, read->item.alt, at, OPEN_END, 0,
                read_tag_of(read));
  if (m.trace)
    printf("IPN_MODEL TRACE: read %d from %s ends with status %d at DWs %d-%d in cycle %lld\n",
           read->id, port_names[read->ingress], status, fail_lo, fail_hi, at);
}

static void quarantine_tag(int port, int tag, long long from) {
  uint32_t period = m.cpl_timeout;
  uint32_t divider = m.tick_div ? m.tick_div : 1;
  long long until = from + (long long)(period - 1) * divider - TIMEOUT_EARLY;

  if (until > rp.quarantine[port][tag]) rp.quarantine[port][tag] = until;
}

static void detach_piece(piece_t *piece) {
  rp.live[piece->port][piece->tag] = NULL;
  rp.live_count[piece->port]--;
}

static void drop_piece(piece_t *piece) {
  detach_piece(piece);
  free(piece);
}

static void update_next_deadline(void) {
  int port;
  int tag;

  rp.next_deadline = NEVER;
  for (port = 0; port < 2; port++)
    for (tag = 0; tag < TAGS; tag++) {
      piece_t *piece = rp.live[port][tag];

      if (piece && piece->deadline_hi < rp.next_deadline) rp.next_deadline = piece->deadline_hi;
    }
}

/* A piece timed out: counted and reported on its port, and its read ends with CA. With a choice,
 * the timeout is one alternative of a completion that came inside the timeout window. */
static void timeout_piece(piece_t *piece, int choice, int alt) {
  read_t *read = piece->read;
  int port = piece->port;

  count_event(port, CNT_CPL_TIMEOUT, choice, alt, piece->deadline_lo,
              piece->deadline_hi + EVENT_LATENCY, 0, 0);
  float_error(port, ERR_CPL_TIMEOUT, piece->header, choice, alt, piece->deadline_lo);
  audit_timeout(piece, choice, alt);
  if (m.trace)
    printf("IPN_MODEL TRACE: piece tag %d on %s of read %d times out%s\n", piece->tag,
           port_names[port], read->id, choice >= 0 ? " (one alternative)" : "");
  if (piece->orphan || read->discarded || read->finished) return;

  /* An earlier piece of a read that the completer already ended: the bridge may give it up
   * or wait for it and answer CA itself */
  if (read->ended && !read->end_bridge && piece->first_dw < read->fail_hi) read->late_timeout = 1;
  if (choice < 0) {
    end_read(read, CPL_CA, 1, piece->first_dw, piece->first_dw + piece->next, piece->deadline_lo);
  } else if (read->tie_choice < 0 && !read->ended) {
    read->tie_choice = choice;
    read->tie_lo = piece->first_dw;
    read->tie_hi = piece->first_dw + piece->next;
  }
}

static void read_timeouts(void) {
  int port;
  int tag;

  if (!read_model() || m.now <= rp.next_deadline) return;
  for (port = 0; port < 2; port++)
    for (tag = 0; tag < TAGS; tag++) {
      piece_t *piece = rp.live[port][tag];

      if (!piece || piece->deadline_hi >= m.now) continue;

      /* A timeout that enters containment ends every live piece, so this one leaves the
       * table first */
      detach_piece(piece);
      if (piece->tie_choice >= 0) {
        /* Still incomplete where the completion was taken, so it times out either way */
        if (alt_state(piece->tie_choice, 0) != STATE_DEAD) timeout_piece(piece, piece->tie_choice, 0);
        if (!piece->orphan)
          end_read(piece->read, CPL_CA, 1, piece->first_dw, piece->first_dw + piece->next,
                   piece->deadline_lo);
      } else {
        timeout_piece(piece, -1, 0);
      }
      quarantine_tag(port, tag, piece->deadline_hi);
      free(piece);
    }
  update_next_deadline();
}

/* A piece whose timeout window has opened may be timed out by the bridge at any time. When a
 * report or an outcome shows it, the piece is timed out now. read or header select the pieces. */
static int early_timeouts(int port, const read_t *read, const uint32_t *header) {
  int tag;
  int found = 0;

  for (tag = 0; tag < TAGS; tag++) {
    piece_t *piece = rp.live[port][tag];

    if (!piece || piece->tie_choice >= 0 || m.now < piece->deadline_lo) continue;
    if (read && piece->read != read) continue;
    if (header && memcmp(piece->header, header, 4 * sizeof(uint32_t))) continue;
    detach_piece(piece);
    timeout_piece(piece, -1, 0);
    quarantine_tag(port, tag, m.now);
    free(piece);
    found = 1;
  }
  if (found) update_next_deadline();
  return found;
}

/* Containment, a reset of the issuing port: every live piece ends and its tag is quarantined */
static void end_live_pieces(int port, long long at) {
  int tag;

  for (tag = 0; tag < TAGS; tag++) {
    piece_t *piece = rp.live[port][tag];

    if (!piece) continue;
    quarantine_tag(port, tag, at);
    drop_piece(piece);
  }
}

/* Containment lands up to CONTAIN_SLACK cycles after its cause, so a piece whose timeout window
 * has opened by then may time out first. Its count, report and record are then optional. */
static void contain_race_timeouts(int port, long long at) {
  int tag;

  for (tag = 0; tag < TAGS; tag++) {
    piece_t *piece = rp.live[port][tag];

    if (!piece || piece->tie_choice >= 0 || piece->deadline_lo > at + CONTAIN_SLACK) continue;
    count_event(port, CNT_CPL_TIMEOUT, -1, 0, piece->deadline_lo,
                at + CONTAIN_SLACK + EVENT_LATENCY, 1, 0);
    float_error(port, ERR_CPL_TIMEOUT, piece->header, -1, 0, piece->deadline_lo)->optional = 1;
    audit_timeout_maybe(piece);
  }
}

static void read_contain(long long at) {
  int port;
  int i;

  if (!read_model()) return;
  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];
      int lo;
      int hi;

      if (read->finished || read->discarded) continue;
      failing_point(read, &lo, &hi);
      end_read(read, CPL_CA, 1, lo, hi, at);
      read->end_contained = read->ended;
    }
  }
  for (port = 0; port < 2; port++) {
    contain_race_timeouts(port, at);
    end_live_pieces(port, at);
  }
  update_next_deadline();
}

/* Containment that may or may not have been entered: the open reads may end either way */
static void read_loosen(void) {
  int port;
  int i;

  if (!read_model()) return;
  for (port = 0; port < 2; port++)
    for (i = rp.reads[port].head; i < rp.reads[port].count; i++)
      ((read_t *)rp.reads[port].slot[i])->loose = 1;
}

static void read_port_reset(int port, long long cycle) {
  queue_t *queue;
  int maybe;
  int i;

  if (!read_model()) return;
  rp.reset_began[port] = cycle;
  rp.fresh_piece[1 - port] = 0;

  /* The port's own reads: discarded, their pieces on the other port become orphans */
  queue = &rp.reads[port];
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];

    if (read->finished || read->discarded) continue;
    read->discarded = 1;
    read->discarded_at = cycle;
    orphan_pieces(read, 0);
    note_drain(read, cycle);

    /* A CA already decided for it may have been counted */
    if (tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &maybe))
      count_event(port, CNT_CA, -1, 0, read->start, cycle + EVENT_LATENCY, 1, 0);
  }

  /* Reads toward the port end with CA, and the pieces issued on it end */
  queue = &rp.reads[1 - port];
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];
    int lo;
    int hi;

    if (read->finished || read->discarded) continue;

    /* Its decision may come after a short reset, and then it is an ordinary read */
    if (read->issued == 0 && read->end + LOST_WINDOW >= cycle) {
      read->loose = 1;
      continue;
    }
    failing_point(read, &lo, &hi);
    end_read(read, CPL_CA, 1, lo, hi, cycle);
  }
  end_live_pieces(port, cycle);

  /* Read-path error requests still queued for the port are discarded with the queue */
  for (i = 0; i < rp.error_count; i++)
    if (rp.errors[i]->port == port && !rp.errors[i]->done) rp.errors[i]->optional = 1;

  /* A completion whose end beat came just before the reset may have been lost uncounted */
  for (i = 0; i < 64; i++) {
    if (rp.recent_cpl[i].port != port || rp.recent_cpl[i].end < cycle - LOST_WINDOW) continue;
    if (rp.recent_cpl[i].end >= cycle || !rp.recent_cpl[i].seq) continue;
    if (rp.recent_cpl[i].read) rp.recent_cpl[i].read->loose = 1;
    if (tally_remove_tag(&m.counter[port][CNT_RX_TLP], (int)rp.recent_cpl[i].seq, &maybe))
      count_event(port, CNT_RX_TLP, -1, 0, rp.recent_cpl[i].end - LONGEST_TLP,
                  rp.recent_cpl[i].end + EVENT_LATENCY, 1, 0);
    rp.recent_cpl[i].seq = 0;
  }
  update_next_deadline();
}

/* Bus Master Enable or MRRS of a port changed */
static void read_cfg_change(int port, const port_cfg_t *before, const port_cfg_t *after,
                            long long cycle) {
  queue_t *queue = &rp.reads[1 - port];
  int i;

  if (!read_model()) return;
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];

    if (read->finished || read->discarded) continue;
    read->mrrs_mask |= 1u << after->mrrs;
    if (before->bme && !after->bme && read->issued < read->len && !read->ended &&
        read->bme_fall == NEVER) {
      read->bme_fall = cycle;
      read->bme_lo = read->issued;
    }
  }
}

/* ------------------------------------------------------------------------------------ */
/* Pieces issued on a port */

static int expected_piece(const read_t *read, int len, int rid, int tag, uint32_t *dw) {
  uint64_t addr = read->xaddr + 4ull * (uint64_t)read->issued;
  int first_dw = read->issued;
  int last_dw = read->issued + len - 1;
  int first_be;
  int last_be;
  int hdr = addr >> 32 ? 4 : 3;

  if (first_dw == 0) first_be = read->first_be;
  else if (first_dw == read->len - 1) first_be = read->last_be;
  else first_be = 0xF;
  if (len == 1) last_be = 0;
  else if (last_dw == read->len - 1) last_be = read->last_be;
  else last_be = 0xF;

  dw[0] = ((uint32_t)(hdr == 4 ? 1 : 0) << 29) | ((uint32_t)read->tc << 20) |
          ((uint32_t)(read->attr & 4) << 16) | ((uint32_t)(read->attr & 3) << 12) |
          (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)tag << 8) | ((uint32_t)last_be << 4) |
          (uint32_t)first_be;
  dw[3] = 0;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  return hdr;
}

/* Lengths the piece may have under the MRRS values it may have sampled, as a mask over DWs */
static int piece_fits(const read_t *read, int len) {
  uint64_t addr = read->xaddr + 4ull * (uint64_t)read->issued;
  int left = read->len - read->issued;
  int code;

  for (code = 0; code < 8; code++) {
    int bytes = mrrs_bytes(code);
    int room = (int)(((uint64_t)bytes - addr % (uint64_t)bytes) / 4);

    if (!((read->mrrs_mask >> code) & 1)) continue;
    if (len == (left < room ? left : room)) return 1;
  }
  return 0;
}

static int piece_matches(const read_t *read, int port, long long start, const uint32_t *dws,
                         int ndw, uint32_t *expected) {
  const port_cfg_t *cfgs[4];
  int count = cfg_choices(port, start, start, cfgs, 4);
  int len = (int)(dws[0] & 0x3FF);
  int tag = (int)((dws[1] >> 8) & 0xFF);
  int i;

  if (len == 0) len = 1024;
  if (!piece_fits(read, len)) len = -1;
  for (i = 0; i < count; i++) {
    int hdr = expected_piece(read, len < 0 ? 1 : len, requester_id(cfgs[i]), tag, expected);

    if (len > 0 && ndw == hdr && !memcmp(expected, dws, (size_t)hdr * sizeof(uint32_t))) return 1;
  }
  return 0;
}

/* A forwarded read must not pass posted writes of its ingress port that arrived before it */
static int read_stamp_ok(int port, int ingress, long long before, long long cycle, const char *what) {
  queue_t *queue = &m.posted[port];
  int i;
  int status = 1;

  for (i = queue->head; i < queue->count; i++) {
    posted_t *record = (posted_t *)queue->slot[i];

    if (record->item.done || record->ingress != ingress || record->start >= before) continue;
    if (alt_state(record->item.choice, record->item.alt) == STATE_DEAD) continue;
    if (skip_posted(record, 1)) {
      skip_posted(record, 0);
      continue;
    }
    model_error("port %s cycle %lld: %s passed a write that started in cycle %lld (before cycle "
                "%lld)",
                port_names[port], cycle, what, record->start, before);
    printf("  write address 0x%llx, %d of %d DWs sent\n", (unsigned long long)record->addr,
           record->sent, record->len);
    status = 0;
  }
  return status;
}

/* Pieces are issued in request order, so once a later read has a piece out, an earlier read
 * that ended issues nothing more */
static int later_issued(const queue_t *queue, int index) {
  int i;

  for (i = index + 1; i < queue->count; i++)
    if (((const read_t *)queue->slot[i])->issued > 0) return 1;
  return 0;
}

/* A piece the egress took before the requester's reset still leaves, after the TLPs ahead of
 * it in the builder and as TX ready allows. Pieces leave in the order they were taken, so none
 * can follow a piece of a read that arrived after the reset. */
static int discarded_piece_may_leave(const read_t *read, int port, long long start) {
  return !rp.fresh_piece[port] && start <= read->discarded_at + DISCARD_SLACK;
}

static int tx_read_piece(int port, long long start, long long end, const uint32_t *dws, int ndw) {
  queue_t *queue = &rp.reads[1 - port];
  uint32_t expected[4];
  int have_expected = 0;
  read_t *found = NULL;
  int i;
  int tag = (int)((dws[1] >> 8) & 0xFF);
  int len = (int)(dws[0] & 0x3FF);
  int status = IPN_MODEL_OK;
  piece_t *piece;
  const port_cfg_t *cfgs[4];
  int cfg_count;
  int bme = 0;
  read_t *late = NULL;

  if (len == 0) len = 1024;
  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];
    int state = read_state(read);
    uint32_t candidate[4];

    if (state == STATE_DEAD || read->finished || read->issued >= read->len) continue;
    if (read->discarded && !discarded_piece_may_leave(read, port, start)) {
      if (!late && piece_matches(read, port, start, dws, ndw, candidate)) late = read;
      continue;
    }
    if (read->ended && (start > read->end_at + DISCARD_SLACK ||
                        (start > read->end_at + END_SLACK && later_issued(queue, i))))
      continue;
    if (piece_matches(read, port, start, dws, ndw, candidate)) {
      found = read;
      break;
    }
    if (!have_expected) {
      memcpy(expected, candidate, sizeof(expected));
      have_expected = 1;
    }

    /* A read that may not have been forwarded, or that may have ended, can be passed */
    if (state == STATE_POSSIBLE || read->bme_fall != NEVER || read->ended || read->discarded ||
        read->loose)
      continue;
    break;
  }
  if (!found && late) {
    /* Kept as an orphan, so that its completions do not repeat the report */
    model_error("port %s cycle %lld: MRd is a piece of the read of cycle %lld, which the reset of "
                "its port discarded in cycle %lld",
                port_names[port], end, late->start, late->discarded_at);
    found = late;
    status = IPN_MODEL_MISMATCH;
  }
  if (!found) {
    model_error("port %s cycle %lld: MRd does not match the next piece of any forwarded read",
                port_names[port], end);
    if (have_expected) print_header("expected", expected, (expected[0] >> 29) & 1 ? 4 : 3, 0);
    else printf("  expected: no read piece on this port\n");
    print_header("seen", dws, ndw, 0);
    return IPN_MODEL_MISMATCH;
  }

  /* Reads it passed were not forwarded */
  for (i = queue->head; i < queue->count && queue->slot[i] != &found->item; i++) {
    read_t *earlier = (read_t *)queue->slot[i];

    /* A read discarded or ended by a reset was decided all the same */
    if (read_state(earlier) == STATE_POSSIBLE && earlier->issued == 0 && !earlier->discarded &&
        !earlier->ended && earlier->item.choice != found->item.choice)
      choice_drop(earlier->item.choice, earlier->item.alt);
  }
  choice_keep(found->item.choice, found->item.alt);

  cfg_count = cfg_choices(port, start, start, cfgs, 4);
  for (i = 0; i < cfg_count; i++) bme |= cfgs[i]->bme;
  if (!bme) {
    model_error("port %s cycle %lld: read piece issued while Bus Master Enable is clear",
                port_names[port], end);
    status = IPN_MODEL_MISMATCH;
  }
  if (found->bme_fall != NEVER && bme && start > found->bme_fall + CFG_WINDOW) found->bme_fall = NEVER;
  if (rp.live[port][tag]) {
    model_error("port %s cycle %lld: read piece reuses tag %d, which a live piece holds",
                port_names[port], end, tag);
    status = IPN_MODEL_MISMATCH;
  } else if (rp.quarantine[port][tag] > start) {
    model_error("port %s cycle %lld: read piece reuses tag %d during its quarantine (until about "
                "cycle %lld)",
                port_names[port], end, tag, rp.quarantine[port][tag]);
    status = IPN_MODEL_MISMATCH;
  }
  if (rp.live_count[port] >= LIVE_PIECES) {
    model_error("port %s cycle %lld: more than %d read pieces live", port_names[port], end,
                LIVE_PIECES);
    status = IPN_MODEL_MISMATCH;
  }
  if (!read_stamp_ok(port, found->ingress, found->start, end, "read piece"))
    status = IPN_MODEL_MISMATCH;

  piece = (piece_t *)calloc(1, sizeof(*piece));
  piece->read = found;
  piece->port = port;
  piece->tag = tag;
  piece->first_dw = found->issued;
  piece->ndw = len;
  piece->addr = found->xaddr + 4ull * (uint64_t)found->issued;
  memcpy(piece->header, dws, (size_t)(ndw < 4 ? ndw : 4) * sizeof(uint32_t));
  if (ndw < 4) piece->header[3] = 0;
  piece->issued = end;
  piece->tie_choice = -1;
  {
    uint32_t divider = m.tick_div ? m.tick_div : 1;

    piece->deadline_lo = start - ISSUE_EARLY + (long long)(m.cpl_timeout - 1) * divider - TIMEOUT_EARLY;
    piece->deadline_hi = end + (long long)m.cpl_timeout * divider + TIMEOUT_SLACK;
  }
  piece->orphan = found->ended || found->discarded;
  if (piece->deadline_hi < rp.next_deadline) rp.next_deadline = piece->deadline_hi;

  /* Issued as containment began: containment ends it with the others */
  if (found->end_contained && start >= found->end_at && !rp.live[port][tag]) {
    quarantine_tag(port, tag, start);
    free(piece);
    piece = NULL;
  } else if (!rp.live[port][tag]) {
    rp.live[port][tag] = piece;
    rp.live_count[port]++;
    if (rp.live_count[port] > rp.live_peak[port]) rp.live_peak[port] = rp.live_count[port];
  } else if (piece) {
    free(piece);
  }
  found->issued += len;
  rp.pieces_issued[port]++;
  if (!found->discarded && found->start > rp.reset_began[found->ingress]) rp.fresh_piece[port] = 1;
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld: read %d of cycle %lld issues DWs %d-%d tag %d\n",
           port_names[port], end, found->id, found->start, found->issued - len, found->issued, tag);
  return status;
}

/* ------------------------------------------------------------------------------------ */
/* Completions received for pieces */

static void remember_cpl(tlp_t *tlp, read_t *read) {
  int slot = rp.recent_cpl_head++ % 64;

  rp.recent_cpl[slot].port = tlp->port;
  rp.recent_cpl[slot].end = tlp->end;
  rp.recent_cpl[slot].seq = tlp->seq;
  rp.recent_cpl[slot].read = read;
}

static void unexpected_cpl(tlp_t *tlp, int choice, int alt) {
  long long lo = tlp->start + 1;
  long long hi = tlp->end + EVENT_LATENCY;
  int contain = (int)(((m.contain_mask | (1u << 17)) >> ERR_UNEXPECTED_CPL) & 1);

  count_event(tlp->port, CNT_UNEXPECTED_CPL, choice, alt, lo, hi, 0, 0);
  expect_error(tlp, choice, alt, ERR_UNEXPECTED_CPL);
  tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, 0, 0);
  audit_completion(tlp, ERR_UNEXPECTED_CPL, choice, alt, 0);
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s rx %lld-%lld completion tag %d is unexpected%s\n",
           port_names[tlp->port], tlp->start, tlp->end, (int)((tlp->header[2] >> 8) & 0xFF),
           choice >= 0 ? " (one alternative)" : "");
  if (contain) contain_enter(alt_state(choice, alt) == STATE_CERTAIN, tlp->end, ERR_UNEXPECTED_CPL);
}

/* Bytes the piece still expects, and the low address bits of the next one. The completer
 * counts them from the piece's own Length and byte enables. */
static int piece_remaining(const piece_t *piece, int *lower) {
  int first_be = (int)(piece->header[1] & 0xF);
  int last_be = (int)((piece->header[1] >> 4) & 0xF);
  uint64_t byte = piece->addr + 4ull * (uint64_t)piece->next;
  int trailing = 0;
  int bytes;

  if (piece->next == 0) byte += (uint64_t)first_offset(first_be);
  *lower = (int)(byte & 0x7F);
  if (piece->ndw == 1) return memory_byte_count(1, first_be, 0);
  while (trailing < 4 && !(last_be & (8 >> trailing))) trailing++;
  bytes = 4 * (piece->ndw - piece->next) - trailing;
  if (piece->next == 0) bytes -= first_offset(first_be);
  return bytes;
}

/* Checks a completion against a live piece; returns 1 when intake accepts it */
static int intake_ok(const tlp_t *tlp, const piece_t *piece, const char **why) {
  int status = (int)((tlp->header[1] >> 13) & 7);
  int byte_count = (int)(tlp->header[1] & 0xFFF);
  int lower = 0;
  int remaining = piece_remaining(piece, &lower);
  const port_cfg_t *cfgs[4];
  int count = cfg_choices(tlp->port, tlp->start, tlp->end, cfgs, 4);
  int rid_ok = 0;
  int i;

  for (i = 0; i < count; i++) rid_ok |= (int)(tlp->header[2] >> 16) == requester_id(cfgs[i]);
  *why = NULL;
  if (tlp->kind != KIND_CPL) *why = "locked completion";
  else if (tlp->tag_high) *why = "tag bits 9:8 set";
  else if (!rid_ok) *why = "requester ID is not the port's own";
  else if (status == CPL_SC && !tlp->has_data) *why = "SC without data";
  else if ((status == CPL_UR || status == CPL_CA) && tlp->has_data) *why = "UR or CA with data";
  else if (status != CPL_SC && status != CPL_UR && status != CPL_CA) *why = "status";
  else if (byte_count != (remaining & 0xFFF)) *why = "byte count";
  else if ((int)(tlp->header[2] & 0x7F) != lower) *why = "lower address";
  else if (tlp->has_data && piece->next + tlp->len > piece->ndw) *why = "data past the piece";
  else if (tlp->has_data && piece->next + tlp->len < piece->ndw &&
           (piece->addr + 4ull * (uint64_t)(piece->next + tlp->len)) % 64 != 0)
    *why = "partial completion off a 64-byte boundary";
  return *why == NULL;
}

/* Takes an accepted completion into the piece; returns 1 when the piece is finished */
static int intake_take(tlp_t *tlp, piece_t *piece, int choice, int alt) {
  read_t *read = piece->read;
  int status = (int)((tlp->header[1] >> 13) & 7);
  int poisoned = tlp->ep || tlp->poison;
  int keep = !piece->orphan && !read->discarded && !read->finished &&
             !(read->ended && piece->first_dw >= read->fail_hi);
  int i;

  if (status != CPL_SC) {
    if (keep && !read->ended) {
      end_read(read, status, 0, piece->first_dw, piece->first_dw + piece->next, tlp->end);
    } else if (keep && piece->first_dw < read->fail_hi && !read->alt_status) {
      read->alt_status = status;
      read->alt_lo = piece->first_dw;
      read->alt_hi = piece->first_dw + piece->next;
    }
    return 1;
  }
  /* A poisoned completion that reaches the bridge within a few cycles of the end of its
   * read may still be taken for its piece and reported */
  if (!keep && poisoned && read->ended && !read->discarded &&
      tlp->start <= read->end_at + ORPHAN_RACE_CYCLES) {
    long long lo = tlp->start + 1;
    long long hi = tlp->end + EVENT_LATENCY;

    count_event(tlp->port, CNT_POISONED, choice, alt, lo, hi, 1, 0);
    expect_error(tlp, choice, alt, ERR_POISONED)->optional |= 1;
    audit_completion(tlp, ERR_POISONED, choice, alt, 1);
    tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, 1, 0);
  }
  if (keep) {
    for (i = 0; i < tlp->len; i++) {
      int dw = piece->first_dw + piece->next + i;

      read->data[dw] = tlp->dw[tlp->hdr + i];
      read->have[dw] = 1;
      read->poison[dw] = (unsigned char)poisoned;
      read->arrival[dw] = tlp->start;
      read->ready[dw] = tlp->end;
    }
    if (first_incomplete(read) >= read->len) note_drain(read, tlp->end);
    if (poisoned) {
      long long lo = tlp->start + 1;
      long long hi = tlp->end + EVENT_LATENCY;

      /* An earlier piece of a read that has already ended may be an orphan for the bridge,
       * whose data is dropped without a report */
      int maybe = read->ended;

      count_event(tlp->port, CNT_POISONED, choice, alt, lo, hi, maybe, 0);
      expect_error(tlp, choice, alt, ERR_POISONED)->optional |= maybe;
      audit_completion(tlp, ERR_POISONED, choice, alt, maybe);
      tally_add(&m.irq[IRQ_ERR_HOST + tlp->port], choice, alt, lo, hi, 1, maybe, 0);
    }
  }
  piece->next += tlp->len;
  return piece->next >= piece->ndw;
}

static void rx_read_completion(tlp_t *tlp) {
  int port = tlp->port;
  int tag = (int)((tlp->header[2] >> 8) & 0xFF);
  piece_t *piece = tlp->tag_high ? NULL : rp.live[port][tag];
  const char *why = NULL;
  int contained = tbool_choices(&m.contained, tlp->start, tlp->end);

  remember_cpl(tlp, piece ? piece->read : NULL);
  if (contained == 2) {
    unexpected_cpl(tlp, -1, 0);
    return;
  }
  if (!piece || !intake_ok(tlp, piece, &why)) {
    if (m.trace && why) printf("IPN_MODEL TRACE: completion tag %d refused: %s\n", tag, why);
    unexpected_cpl(tlp, -1, 0);
    return;
  }

  /* Inside the timeout window the piece may already have timed out */
  if (tlp->end > piece->deadline_lo && piece->tie_choice < 0) {
    int choice = new_choice();

    m.choice[choice].alt_count = 2;
    m.choice[choice].alive = 3;
    piece->tie_choice = choice;
    unexpected_cpl(tlp, choice, 1);
    timeout_piece(piece, choice, 1);
    /* No quarantine: in one alternative the tag is free at once */
    if (intake_take(tlp, piece, choice, 0)) {
      m.last_retire[port] = tlp->end;
      drop_piece(piece);
    }
    update_next_deadline();
    return;
  }
  /* Inside the window in which containment is entered the bridge may already drop it */
  if (contained == 3) {
    int choice = new_choice();

    m.choice[choice].alt_count = 2;
    m.choice[choice].alive = 3;
    piece->read->loose = 1;
    unexpected_cpl(tlp, choice, 1);
    if (intake_take(tlp, piece, choice, 0)) {
      m.last_retire[port] = tlp->end;
      drop_piece(piece);
    }
    return;
  }
  if (intake_take(tlp, piece, -1, 0)) {
    m.last_retire[port] = tlp->end;
    drop_piece(piece);
  }
}

/* ------------------------------------------------------------------------------------ */
/* Completions returned to the requester */

static int returned_header(const read_t *read, int dw, int len, int status, int completer,
                           uint32_t *out) {
  int byte_count = bytes_from(read, dw) & 0xFFF;

  out[0] = ((uint32_t)(len ? 2 : 0) << 29) | (0x0Au << 24) | ((uint32_t)read->tag_high << 19) |
           ((uint32_t)read->tc << 20) | ((uint32_t)(read->attr & 4) << 16) |
           ((uint32_t)(read->attr & 3) << 12) | (uint32_t)(len & 0x3FF);
  out[1] = ((uint32_t)completer << 16) | ((uint32_t)status << 13) | (uint32_t)byte_count;
  out[2] = ((uint32_t)read->rid << 16) | ((uint32_t)read->tag << 8) |
           (uint32_t)read_lower_address(read, dw);
  return 3;
}

static int contiguous_have(const read_t *read) {
  int dw = read->returned;

  while (dw < read->len && read->have[dw]) dw++;
  return dw;
}

/* Checks a completion on X against read; with commit it also reports and applies it */
static int read_return(read_t *read, int port, long long start, long long end, const uint32_t *dws,
                       int ndw, int poison, int commit) {
  const port_cfg_t *cfgs[4];
  int cfg_count;
  int status = (int)((dws[1] >> 13) & 7);
  int with_data = (dws[0] >> 30) & 1;
  int len = with_data ? (int)(dws[0] & 0x3FF) : 0;
  int from = read->returned;
  uint32_t expected[3];
  const char *why = NULL;
  int header_ok = 0;
  int i;
  long long latest = read->start;
  long long stamp = -NEVER;
  int poisoned = 0;
  int bridge = 0;
  int tie_alt = -1;

  if (with_data && len == 0) len = 1024;

  if (with_data) {
    int limit = read->ended ? read->fail_hi : read->len;
    int mps_ok = 0;

    if (read->tie_choice >= 0 && alt_state(read->tie_choice, 0) == STATE_DEAD) limit = read->tie_hi;
    if (from + len > read->len) why = "more data than the request";
    else if (from + len > limit) why = "data past the point where the read ended";
    for (i = 0; !why && i < len; i++) {
      if (!read->have[from + i]) why = "data not yet received from the completer";
      else {
        if (read->ready[from + i] > latest) latest = read->ready[from + i];
        if (read->arrival[from + i] > stamp) stamp = read->arrival[from + i];
        poisoned |= read->poison[from + i];
      }
    }
    if (!why && from + len < read->len && (read->addr + 4ull * (uint64_t)(from + len)) % 128 != 0)
      why = "ends neither at a 128-byte boundary nor at the end of the request";
    if (!why) {
      cfg_count = cfg_choices(port, latest, start, cfgs, 4);
      for (i = 0; i < cfg_count; i++) mps_ok |= len * 4 <= mps_bytes(cfgs[i]->mps);
      if (!mps_ok) why = "payload above the requester's Max Payload Size";
    }
    if (!why && poison != poisoned) why = poisoned ? "poison missing" : "poisoned without cause";
    if (!why && read->tie_choice >= 0 && from + len > read->tie_lo &&
        alt_state(read->tie_choice, 0) != STATE_DEAD)
      tie_alt = 0;
  } else {
    int reach = contiguous_have(read);

    if (status == CPL_CA && !read->ended && commit) early_timeouts(read->egress, read, NULL);
    reach = contiguous_have(read);
    if (read->ended && (status == read->end_status || (read->late_timeout && status == CPL_CA)) &&
        from >= read->fail_lo && from <= read->fail_hi && from <= reach) {
      bridge = read->end_bridge || (read->late_timeout && status != read->end_status);
      if (!bridge && read->late_timeout) bridge = 2;
    } else if (read->alt_status && status == read->alt_status && from >= read->fail_lo &&
               from <= read->alt_hi && from <= reach) {
      bridge = 0;
    } else if (status == CPL_CA && read->tie_choice >= 0 &&
               alt_state(read->tie_choice, 1) != STATE_DEAD && from >= read->tie_lo &&
               from <= read->tie_hi && from <= reach) {
      bridge = 1;
      tie_alt = 1;
    } else if (status == CPL_CA && read->bme_fall != NEVER && from >= read->bme_lo && from <= reach) {
      bridge = 1;
    } else if (status == CPL_CA && read->loose && from <= reach) {
      bridge = 1;
    } else {
      why = "status completion without a cause at this point of the read";
    }
    if (!why && poison) why = "completion without data is poisoned";
  }

  cfg_count = cfg_choices(port, start, start, cfgs, 4);
  for (i = 0; i < cfg_count && !header_ok; i++) {
    returned_header(read, from, len, with_data ? CPL_SC : status, requester_id(cfgs[i]), expected);
    header_ok = ndw == 3 + len && !memcmp(expected, dws, sizeof(expected));
  }
  if (!why && !header_ok) why = "header";
  if (!why && with_data && memcmp(read->data + from, dws + 3, (size_t)len * sizeof(uint32_t)))
    why = "data differ from what the completer returned";
  if (!commit) return why == NULL;

  if (why) {
    model_error("port %s cycle %lld: returned completion for the read of cycle %lld: %s",
                port_names[port], end, read->start, why);
    printf("  read of %d DWs at 0x%llx, %d DWs returned, %d issued\n", read->len,
           (unsigned long long)read->addr, read->returned, read->issued);
    print_header("expected", expected, 3, 0);
    print_header("seen", dws, ndw, poison);
    print_difference(expected, 3, dws, ndw < 3 ? ndw : 3);
    for (i = 0; with_data && i < len && from + i < read->len && 3 + i < ndw; i++) {
      if (read->data[from + i] == dws[3 + i]) continue;
      printf("    first data difference at DW %d: expected 0x%08x seen 0x%08x\n", 3 + i,
             read->data[from + i], dws[3 + i]);
      break;
    }
    read->finished = 1;
    read->item.done = 1;
    return IPN_MODEL_MISMATCH;
  }

  choice_keep(read->item.choice, read->item.alt);
  if (tie_alt >= 0) choice_keep(read->tie_choice, tie_alt);
  if (m.trace)
    printf("IPN_MODEL TRACE: port %s cycle %lld: read %d of cycle %lld returns DWs %d-%d status %d\n",
           port_names[port], end, read->id, read->start, from, from + len, with_data ? 0 : status);
  if (with_data && !(read->attr & 2) && !read_stamp_ok(port, 1 - port, stamp, end, "returned completion"))
    why = "stamp";
  if (end > m.last_from_other[port]) m.last_from_other[port] = end;
  if (end > m.last_outcome[port]) m.last_outcome[port] = end;
  if (with_data) {
    read->returned += len;
    rp.returned_bytes[port] += 4 * len;
    if (read->returned >= read->len) {
      read->finished = 1;
      read->finished_at = end;
      read->item.done = 1;
      rp.outcomes[0]++;
      tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &i);
    }
  } else {
    read->finished = 1;
    read->finished_at = end;
    read->item.done = 1;
    rp.outcomes[bridge ? 2 : 1]++;
    if (bridge) {
      int seen = 0;

      for (i = 0; i < rp.error_count; i++) {
        floating_error_t *error = rp.errors[i];

        if (error->read != read) continue;
        seen = 1;
        if (error->done && memcmp(error->header, dws, 3 * sizeof(uint32_t))) {
          model_error("port %s cycle %lld: Completer Abort error request header differs from the "
                      "CA completion",
                      port_names[port], end);
          why = "error header";
        }
        memcpy(error->header, dws, 3 * sizeof(uint32_t));
        error->header[3] = 0;
        error->header_known = 1;
      }
      if (!seen) {
        uint32_t header[4] = {dws[0], dws[1], dws[2], 0};
        floating_error_t *error = float_error(port, ERR_COMPLETER_ABORT, header, -1, 0, start);

        error->read = read;
        error->optional |= bridge == 2;
      }
      tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &i);
      count_event(port, CNT_CA, -1, 0, read->start, end + EVENT_LATENCY, bridge == 2, 0);
    } else {
      tally_remove_tag(&m.counter[port][CNT_CA], read_tag_of(read), &i);
    }
  }
  return why ? IPN_MODEL_MISMATCH : IPN_MODEL_OK;
}

/* A local completion of the port that this TLP would match, without settling anything */
static int local_matches(int port, long long start, const uint32_t *dws, int ndw, int poison) {
  queue_t *queue = &m.completions[port];
  const port_cfg_t *cfgs[4];
  int cfg_count = cfg_choices(port, start, start, cfgs, 4);
  int i;
  int k;

  if (poison) return 0;
  for (i = queue->head; i < queue->count; i++) {
    completion_t *cpl = (completion_t *)queue->slot[i];
    int state = alt_state(cpl->item.choice, cpl->item.alt);

    if (cpl->item.done || state == STATE_DEAD) continue;
    for (k = 0; k < cfg_count; k++) {
      uint32_t candidate[8];
      int candidate_ndw = build_completion(cpl, requester_id(cfgs[k]), candidate, dws, ndw);

      if (candidate_ndw == ndw && !memcmp(candidate, dws, (size_t)ndw * sizeof(uint32_t)) &&
          start <= cpl->send_deadline)
        return 1;
    }
    if (state == STATE_CERTAIN && cpl->send_deadline == NEVER) return 0;
  }
  return 0;
}

/* Finds the read a completion on port belongs to: the oldest whose outcome is still open */
static int tx_read_return(int port, long long start, long long end, const uint32_t *dws, int ndw,
                          int poison, int *handled) {
  queue_t *queue = &rp.reads[port];
  uint32_t key = dws[2] & 0xFFFFFF00u;
  int i;
  read_t *keyed = NULL;

  *handled = 0;
  queue_trim(queue);
  for (i = queue->head; i < queue->count; i++) {
    read_t *read = (read_t *)queue->slot[i];
    int state = read_state(read);

    if (state == STATE_DEAD || read->finished || read->discarded) continue;
    if ((((uint32_t)read->rid << 16) | ((uint32_t)read->tag << 8)) == key && !keyed) keyed = read;
    if (read_return(read, port, start, end, dws, ndw, poison, 0)) {
      int j;

      for (j = queue->head; j < i; j++) {
        read_t *earlier = (read_t *)queue->slot[j];

        if (read_state(earlier) == STATE_DEAD || earlier->finished || earlier->discarded) continue;
        if (earlier->returned == 0 && choice_drop(earlier->item.choice, earlier->item.alt)) continue;
        model_error("port %s cycle %lld: returned completion passes the open read of cycle %lld "
                    "(%d DWs at 0x%llx, %d returned)",
                    port_names[port], end, earlier->start, earlier->len,
                    (unsigned long long)earlier->addr, earlier->returned);

        /* The passed read is given up, so that one fault is reported once */
        earlier->finished = 1;
        earlier->item.done = 1;
        *handled = 1;
        read_return(read, port, start, end, dws, ndw, poison, 1);
        return IPN_MODEL_MISMATCH;
      }
      *handled = 1;
      return read_return(read, port, start, end, dws, ndw, poison, 1);
    }
  }
  if (local_matches(port, start, dws, ndw, poison) || !keyed) return IPN_MODEL_OK;
  *handled = 1;
  return read_return(keyed, port, start, end, dws, ndw, poison, 1);
}

/* ------------------------------------------------------------------------------------ */
/* Read-path error requests and the end of test */

static int float_match(int port, int type, const uint32_t *header) {
  int i;

  if (type == ERR_CPL_TIMEOUT) early_timeouts(port, NULL, header);

  for (i = 0; i < rp.error_count; i++) {
    floating_error_t *error = rp.errors[i];

    if (error->done || error->port != port || error->type != type) continue;
    if (alt_state(error->choice, error->alt) == STATE_DEAD) continue;
    if (error->header_known) {
      if (memcmp(error->header, header, sizeof(error->header))) continue;
    } else {
      continue;
    }
    choice_keep(error->choice, error->alt);
    error->done = 1;
    return 1;
  }

  /* A bridge CA reported before its completion left: the header is checked when it leaves */
  if (type == ERR_COMPLETER_ABORT) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];
      floating_error_t *error;

      if (read->finished || read->discarded || read_state(read) == STATE_DEAD) continue;
      if ((((uint32_t)read->rid << 16) | ((uint32_t)read->tag << 8)) != (header[2] & 0xFFFFFF00u))
        continue;
      if (((header[1] >> 13) & 7) != CPL_CA || (header[0] & 0xDF000000u) != 0x0A000000u) continue;
      error = float_error(port, ERR_COMPLETER_ABORT, header, -1, 0, m.now);
      error->read = read;
      error->done = 1;
      return 1;
    }
  }
  return 0;
}

int ipn_model_open_reads(void) {
  int open = 0;
  int port;
  int i;

  if (!read_model()) return 0;
  for (port = 0; port < 2; port++)
    for (i = rp.reads[port].head; i < rp.reads[port].count; i++) {
      read_t *read = (read_t *)rp.reads[port].slot[i];

      if (!read->finished && !read->discarded && read_state(read) == STATE_CERTAIN) open++;
    }
  return open;
}

static void read_final_check(void) {
  int port;
  int i;

  if (!read_model()) return;
  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];
      int state = read_state(read);

      if (state == STATE_DEAD || read->finished || read->discarded) continue;
      if (state == STATE_POSSIBLE && read->issued == 0 &&
          choice_drop(read->item.choice, read->item.alt))
        continue;
      model_error("port %s: read of cycle %lld (%d DWs at 0x%llx) never ended: %d DWs issued, %d "
                  "returned%s",
                  port_names[port], read->start, read->len, (unsigned long long)read->addr,
                  read->issued, read->returned, read->ended ? ", its end is due" : "");
    }
  }
  for (i = 0; i < rp.error_count; i++) {
    floating_error_t *error = rp.errors[i];

    if (error->done || error->optional || alt_state(error->choice, error->alt) == STATE_DEAD) continue;
    if (choice_drop(error->choice, error->alt)) continue;
    model_error("port %s: error request type %d of the read path never came", port_names[error->port],
                error->type);
    if (error->header_known) print_header("expected header", error->header, 4, 0);
  }
  printf("IPN_MODEL: reads: %lld with data, %lld passed-on UR or CA, %lld bridge CA; pieces issued "
         "H %lld S %lld, peak live H %d S %d; bytes returned H %lld S %lld\n",
         rp.outcomes[0], rp.outcomes[1], rp.outcomes[2], rp.pieces_issued[0], rp.pieces_issued[1],
         rp.live_peak[0], rp.live_peak[1], rp.returned_bytes[0], rp.returned_bytes[1]);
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

static uint64_t size_bytes(int size) {
  return 1ull << size;
}

static int overlaps_secure(const set_t *set, uint64_t base, uint64_t bytes) {
  uint64_t last = base + bytes - 1;
  int i;

  for (i = 0; i < 4; i++) {
    uint64_t range_first;
    uint64_t range_last;

    if (!(set->range[i][0] & 1)) continue;
    range_first = range_base(set->range[i]) << 12;
    range_last = (range_limit(set->range[i]) << 12) | 0xFFF;
    if (base <= range_last && range_first <= last) return 1;
  }
  return 0;
}

static int commit_refused(void) {
  const set_t *shadow = &m.shadow;
  int size;
  int i;

  if (!m.lock.after) return 0;
  size = window_size(shadow->dwin_ctrl[0]);
  if (size && (shadow->dwin_ctrl[0] & 6)) {
    uint64_t target = ((uint64_t)shadow->dwin_hi[0] << 32) | shadow->dwin_lo[0];

    if (overlaps_secure(shadow, target & ~low_mask(size), size_bytes(size))) return 1;
  }
  size = window_size(shadow->lwin_ctrl[0]);
  if (segments_present() && size && (shadow->lwin_ctrl[0] & 6)) {
    for (i = 0; i < 128; i++) {
      uint64_t target;

      if (!(shadow->segment[0][i][0] & 1)) continue;
      target = ((uint64_t)shadow->segment[0][i][1] << 32) | shadow->segment[0][i][0];
      if (overlaps_secure(shadow, target & ~low_mask(size - 7), size_bytes(size - 7))) return 1;
    }
  }
  for (i = 0; i < 4; i++) {
    if (shadow->range[i][0] != m.live.range[i][0] || shadow->range[i][1] != m.live.range[i][1] ||
        shadow->range[i][2] != m.live.range[i][2] || shadow->range[i][3] != m.live.range[i][3])
      return 1;
  }
  return 0;
}

static void start_commit(long long cycle) {
  m.commit_refused = commit_refused();
  ow_commit_start(cycle, m.commit_refused);
  m.commit_pending = 1;
  m.flip_history[m.commit_tag % HOLD_HISTORY] = m.flip_hi;
  m.commit_tag++;
  audit_commit(cycle, m.commit_refused);
  m.flip_known = 0;
  m.irq_watched = m.irq_enable == 1 && !m.irq_level;
  if (m.commit_refused) {
    tally_add(&m.irq[IRQ_COMMIT_REFUSED], -1, 0, cycle + 1, HOLD_OPEN, 1, 0, m.commit_tag);
    m.flip_lo = cycle;
    m.flip_hi = -NEVER;
    m.live_before = m.live;
    return;
  }
  tally_add(&m.irq[IRQ_COMMIT_DONE], -1, 0, cycle + 1, HOLD_OPEN, 1, 0, m.commit_tag);
  m.affected = m.written;
  m.written = 0;
  m.oneway_entry = oneway_mode(&m.shadow) &&
                   (!oneway_mode(&m.live) || oneway_sender(&m.shadow) != oneway_sender(&m.live));
  m.commit_start = cycle;
  m.drain_at = cycle;
  m.live_before = m.live;
  m.live = m.shadow;
  if (!segments_present()) memset(m.live.segment, 0, sizeof(m.live.segment));
  m.flip_lo = cycle;
  m.flip_hi = HOLD_OPEN;
  if (m.trace)
    printf("IPN_MODEL TRACE: commit %d starts in cycle %lld, windows 0x%x affected\n", m.commit_tag,
           cycle, m.affected);
  revisit();
}

/* Once the flip is bounded, so are the events of the requests it held */
static void flip_bounded(void) {
  int tag = HELD_TAG_BASE + m.commit_tag;
  long long hi = m.flip_hi + HELD_SLACK + EVENT_LATENCY;
  int port;
  int i;

  m.flip_known = 1;
  for (port = 0; port < 2; port++)
    for (i = 0; i < CNT_COUNT; i++) tally_set_hi(&m.counter[port][i], tag, hi);
  for (i = 0; i < IRQ_COUNT; i++) tally_set_hi(&m.irq[i], tag, hi);
}

/* Commit results that only show once the commit has finished */
static void settle_commit(long long cycle) {
  m.commit_pending = 0;
  if (m.flip_hi > cycle) m.flip_hi = cycle;
  tally_set_hi(&m.irq[IRQ_COMMIT_DONE], m.commit_tag, cycle);
  tally_set_hi(&m.irq[IRQ_COMMIT_REFUSED], m.commit_tag, cycle);
  if (!m.commit_refused && !m.flip_known) {
    flip_bounded();
    ow_flip(m.flip_hi, 0);
  }
}

/* A read through an affected window that was decided before the commit must have drained */
static void note_drain(const read_t *read, long long at) {
  if (!m.commit_pending || m.commit_refused || m.flip_known || !(read->window & m.affected)) return;
  if (at > m.drain_at) m.drain_at = at;
}

static void flip_seen(long long flip) {
  long long late = flip - m.drain_at;
  int port;
  int i;

  m.flip_lo = flip - 1;
  m.flip_hi = flip;
  flip_bounded();
  /* The new set is live from the cycle after the flip, and the pacer counts from there */
  ow_flip(flip + 1, 1);
  m.live_count++;
  if (late > m.live_worst) m.live_worst = late;
  if (m.drain_at > m.commit_start) {
    m.drained_count++;
    if (late > m.drained_worst) m.drained_worst = late;
  }
  if (m.trace)
    printf("IPN_MODEL TRACE: commit %d live in cycle %lld, %lld cycles after the drain\n",
           m.commit_tag, flip, late);
  if (late > COMMIT_LIMIT)
    model_error("cycle %lld: commit went live %lld cycles after its last affected read drained "
                "in cycle %lld", flip, late, m.drain_at);

  /* Reads decided before the commit through an affected window */
  for (port = 0; port < 2; port++) {
    queue_t *queue = &rp.reads[port];

    for (i = queue->head; i < queue->count; i++) {
      read_t *read = (read_t *)queue->slot[i];

      if (!(read->window & m.affected) || read_state(read) != STATE_CERTAIN) continue;
      if (read->end + DECIDE_SLACK >= m.commit_start) continue;
      if (read->discarded || read->ended || first_incomplete(read) >= read->len) continue;
      model_error("cycle %lld: commit went live while the read of cycle %lld through an affected "
                  "window still waited for data",
                  flip, read->start);
    }
  }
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

static void commit_counts(void) {
  if (m.counted_tag == m.commit_tag || m.commit_pending || !m.commit_tag) return;
  m.counted_tag = m.commit_tag;
  if (m.commit_refused) {
    m.last_refused = 1;
  } else {
    m.last_refused = 0;
    m.epoch ^= 1;
    m.commits_done = (m.commits_done + 1) & 0xFFFF;
  }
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

#include "ipn_model_regs.c"
#include "ipn_model_oneway.c"
#include "ipn_model_audit.c"
