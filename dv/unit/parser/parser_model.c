/* Transaction-level model of the ingress parser for its unit testbench. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The simulator may build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

enum {
  KIND_MWR = 0,
  KIND_MRD = 1,
  KIND_MRD_LOCKED = 2,
  KIND_IO_RD = 3,
  KIND_IO_WR = 4,
  KIND_CFG_RD = 5,
  KIND_CFG_WR = 6,
  KIND_ATOMIC = 7,
  KIND_MSG = 8,
  KIND_MSG_VENDOR1 = 9,
  KIND_CPL = 10,
  KIND_RESERVED = 15
};

#define MAX_TLP_DW 1200
#define MAX_LATENCY 3
#define RING 64

typedef struct {
  uint32_t start_dw[16]; /* every lane of the start beat, whatever byte_valid says */
  uint32_t dw[MAX_TLP_DW];
  int ndw;
  int bv_bad;
  int truncated;
  int poison_sideband;
  int bar_hit;
  int mps;
  long long end_cycle;
  int posted_before; /* posted TLPs started earlier since the port reset */
  int posted_index;  /* own index among posted TLPs, -1 otherwise */
} tlp_t;

typedef struct {
  int kind, posted, cpl, header_dw, with_data, digest, ep, len_field, len_dw;
  int malformed, poisoned, rows, credits;
  uint32_t header[4];
} decode_t;

typedef struct {
  int sop, eop;
  uint32_t dw[16];
  uint64_t bv;
} beat_t;

/* Queues of expected events */
static tlp_t req_queue[RING];
static int req_head, req_count;
static tlp_t cpl_queue[RING];
static int cpl_head, cpl_count;
static beat_t beat_queue[RING];
static int beat_head, beat_count;

/* Posted TLPs waiting for their allocation, and the answers */
static int alloc_rows_queue[RING], alloc_credits_queue[RING];
static int alloc_head, alloc_count;
static int rx_posted_queue[RING];
static int rx_posted_head, rx_posted_count;
static int posted_started;
static int posted_answered;
static int *answer_ok, *answer_seq, *answer_row, *ok_before;
static int answer_size;
static int arrival_base;

/* Open TLP */
static tlp_t open_tlp;
static int open_valid;

/* Results of the last request checked, for the payload comparison */
static tlp_t last_req;
static decode_t last_decode;

static long long errors;

/* Request records checked, by the requester's tag bits T9 and T8 */
static long long tag_class_count[4];

static void fail(const char *what, long long cycle, long long got, long long expected) {
  errors++;
  if (errors <= 40) {
    fprintf(stderr, "parser_model: cycle %lld: %s: got 0x%llx, expected 0x%llx\n", cycle, what,
            got, expected);
  }
}

static void grow_answers(int need) {
  if (need < answer_size) return;
  int size = answer_size ? answer_size : 1024;
  while (size <= need) size *= 2;
  answer_ok = (int *)realloc(answer_ok, size * sizeof(int));
  answer_seq = (int *)realloc(answer_seq, size * sizeof(int));
  answer_row = (int *)realloc(answer_row, size * sizeof(int));
  ok_before = (int *)realloc(ok_before, (size + 1) * sizeof(int));
  if (!answer_ok || !answer_seq || !answer_row || !ok_before) {
    fprintf(stderr, "parser_model: out of memory\n");
    exit(1);
  }
  answer_size = size;
}

/* Fmt and Type as the PCI Express Base Specification lists them */
static int decode_kind(int fmt, int type, int message_code) {
  if (fmt >= 4) return KIND_RESERVED;
  int four = fmt & 1, data = (fmt >> 1) & 1;
  switch (type) {
    case 0x00: return data ? KIND_MWR : KIND_MRD;
    case 0x01: return data ? KIND_RESERVED : KIND_MRD_LOCKED;
    case 0x02: return four ? KIND_RESERVED : (data ? KIND_IO_WR : KIND_IO_RD);
    case 0x04:
    case 0x05: return four ? KIND_RESERVED : (data ? KIND_CFG_WR : KIND_CFG_RD);
    case 0x0A:
    case 0x0B: return four ? KIND_RESERVED : KIND_CPL;
    case 0x0C:
    case 0x0D:
    case 0x0E: return data ? KIND_ATOMIC : KIND_RESERVED;
    default: break;
  }
  if (type >= 0x10 && type <= 0x15 && four)
    return message_code == 0x7F ? KIND_MSG_VENDOR1 : KIND_MSG;
  return KIND_RESERVED;
}

static int is_memory(int kind) {
  return kind == KIND_MWR || kind == KIND_MRD || kind == KIND_MRD_LOCKED;
}

static void decode(const tlp_t *t, decode_t *d) {
  uint32_t dw0 = t->start_dw[0], dw1 = t->start_dw[1];
  int fmt = dw0 >> 29, type = (dw0 >> 24) & 0x1F;
  memset(d, 0, sizeof(*d));
  d->kind = decode_kind(fmt, type, dw1 & 0xFF);
  d->posted = d->kind == KIND_MWR || d->kind == KIND_MSG || d->kind == KIND_MSG_VENDOR1;
  d->cpl = d->kind == KIND_CPL;
  d->header_dw = (fmt & 1) ? 4 : 3;
  d->with_data = (fmt >> 1) & 1;
  d->digest = (dw0 >> 15) & 1;
  d->ep = (dw0 >> 14) & 1;
  d->len_field = dw0 & 0x3FF;
  d->len_dw = d->len_field ? d->len_field : 1024;
  d->header[0] = dw0;
  d->header[1] = dw1;
  d->header[2] = t->start_dw[2];
  d->header[3] = d->header_dw == 4 ? t->start_dw[3] : 0;

  /* Malformed rules */
  int bad = d->kind == KIND_RESERVED || t->bv_bad || t->truncated;
  int payload = t->ndw - d->header_dw - d->digest;
  if (d->with_data ? payload != d->len_dw : payload != 0) bad = 1;
  int mps_bytes = t->mps == 0 ? 128 : 256;
  if (d->with_data && d->len_dw * 4 > mps_bytes) bad = 1;
  if (is_memory(d->kind)) {
    uint32_t low = d->header_dw == 4 ? t->start_dw[3] : t->start_dw[2];
    int offset = low & 0xFFC;
    if (offset + d->len_dw * 4 > 4096) bad = 1;
    int first_be = dw1 & 0xF, last_be = (dw1 >> 4) & 0xF;
    if (d->len_field == 1 && last_be != 0) bad = 1;
    if (d->len_dw > 1 && (first_be == 0 || last_be == 0)) bad = 1;
  }
  d->malformed = bad;
  d->poisoned = d->with_data && (d->ep || t->poison_sideband);

  int capped = d->len_dw > 64 ? 64 : d->len_dw;
  d->rows = d->with_data ? (capped + 15) / 16 : 0;
  d->credits = d->with_data ? (d->len_dw + 3) / 4 : 0;
}

static void finish(tlp_t *t, long long cycle) {
  decode_t d;
  t->end_cycle = cycle;
  decode(t, &d);
  if (d.cpl) {
    if (cpl_count == RING) {
      fail("completion queue of the model overflowed", cycle, cpl_count, 0);
      return;
    }
    cpl_queue[(cpl_head + cpl_count++) % RING] = *t;
  } else {
    if (req_count == RING) {
      fail("request queue of the model overflowed", cycle, req_count, 0);
      return;
    }
    req_queue[(req_head + req_count++) % RING] = *t;
  }
}

/* Life cycle */
void pm_init(void) {
  req_head = req_count = cpl_head = cpl_count = beat_head = beat_count = 0;
  alloc_head = alloc_count = rx_posted_head = rx_posted_count = 0;
  posted_started = posted_answered = 0;
  open_valid = 0;
  arrival_base = 0;
  errors = 0;
  grow_answers(1);
  ok_before[0] = 0;
}

/* Called in every cycle the port is in reset. Events due before the reset must have
 * been seen; later ones may be lost with the pipeline. */
int pm_port_reset(long long cycle, int base) {
  int overdue = 0;
  for (int i = 0; i < req_count; i++)
    if (req_queue[(req_head + i) % RING].end_cycle + MAX_LATENCY < cycle) overdue++;
  for (int i = 0; i < cpl_count; i++)
    if (cpl_queue[(cpl_head + i) % RING].end_cycle + MAX_LATENCY < cycle) overdue++;
  if (overdue) fail("records never emitted before the port reset", cycle, overdue, 0);
  req_head = req_count = cpl_head = cpl_count = beat_head = beat_count = 0;
  alloc_head = alloc_count = rx_posted_head = rx_posted_count = 0;
  posted_started = posted_answered = 0;
  ok_before[0] = 0;
  open_valid = 0;
  arrival_base = base & 0xFF;
  return overdue;
}

/* One beat accepted on the RX stream. Returns 1 when the beat belongs to a completion. */
int pm_beat(long long cycle, int sop, int eop, const int *data, long long bv, int bar_hit,
            int poison, int mps) {
  uint64_t valid = (uint64_t)bv;
  if (!sop && !open_valid) return 0;

  if (sop) {
    if (open_valid) {
      open_tlp.truncated = 1;
      finish(&open_tlp, cycle);
    }
    memset(&open_tlp, 0, sizeof(open_tlp));
    for (int i = 0; i < 16; i++) open_tlp.start_dw[i] = (uint32_t)data[i];
    open_tlp.bar_hit = bar_hit;
    open_tlp.mps = mps;
    open_tlp.posted_before = posted_started;
    open_tlp.posted_index = -1;
    open_valid = 1;

    decode_t d;
    decode(&open_tlp, &d);
    if (d.posted) {
      open_tlp.posted_index = posted_started++;
      grow_answers(posted_started);
      alloc_rows_queue[(alloc_head + alloc_count) % RING] = d.rows;
      alloc_credits_queue[(alloc_head + alloc_count) % RING] = d.credits;
      alloc_count++;
      rx_posted_queue[(rx_posted_head + rx_posted_count) % RING] = d.credits;
      rx_posted_count++;
    }
  }

  /* Byte-valid: all ones inside a TLP, a nonempty run of whole DWs from byte 0 at its end */
  int lanes = 16;
  if (eop) {
    int bytes = 0;
    while (bytes < 64 && ((valid >> bytes) & 1)) bytes++;
    uint64_t run = bytes == 64 ? ~0ull : ((1ull << bytes) - 1);
    if (valid != run || bytes == 0 || bytes % 4) open_tlp.bv_bad = 1;
    lanes = bytes / 4;
  } else if (valid != ~0ull) {
    open_tlp.bv_bad = 1;
  }
  for (int i = 0; i < lanes; i++) {
    if (open_tlp.ndw < MAX_TLP_DW) open_tlp.dw[open_tlp.ndw] = (uint32_t)data[i];
    open_tlp.ndw++;
  }
  if (open_tlp.ndw > MAX_TLP_DW + 16) open_tlp.ndw = MAX_TLP_DW + 16;
  if (poison) open_tlp.poison_sideband = 1;

  decode_t d;
  decode(&open_tlp, &d);
  int is_cpl = d.cpl;
  if (is_cpl) {
    if (beat_count == RING) {
      fail("beat queue of the model overflowed", cycle, beat_count, 0);
    } else {
      beat_t *b = &beat_queue[(beat_head + beat_count++) % RING];
      b->sop = sop;
      b->eop = eop;
      for (int i = 0; i < 16; i++) b->dw[i] = (uint32_t)data[i];
      b->bv = valid;
    }
  }
  if (eop) {
    finish(&open_tlp, cycle);
    open_valid = 0;
  }
  return is_cpl;
}

/* Allocation request seen at the parser and the posted queue's answer */
int pm_alloc(long long cycle, int rows, int credits, int ok, int seq, int row) {
  if (alloc_count == 0) {
    fail("allocation without a posted TLP", cycle, rows, 0);
    return 1;
  }
  int expected_rows = alloc_rows_queue[alloc_head];
  int expected_credits = alloc_credits_queue[alloc_head];
  alloc_head = (alloc_head + 1) % RING;
  alloc_count--;
  long long before = errors;
  if (rows != expected_rows) fail("alloc_rows", cycle, rows, expected_rows);
  if (credits != expected_credits) fail("alloc_data_credits", cycle, credits, expected_credits);
  int index = posted_answered++;
  answer_ok[index] = ok;
  answer_seq[index] = seq;
  answer_row[index] = row;
  ok_before[index + 1] = ok_before[index] + (ok ? 1 : 0);
  return errors != before;
}

int pm_rx_posted(long long cycle, int credits) {
  if (rx_posted_count == 0) {
    fail("rx_posted_valid without a posted TLP", cycle, credits, 0);
    return 1;
  }
  int expected = rx_posted_queue[rx_posted_head];
  rx_posted_head = (rx_posted_head + 1) % RING;
  rx_posted_count--;
  if (credits != expected) {
    fail("rx_posted_data_credits", cycle, credits, expected);
    return 1;
  }
  return 0;
}

/* A request record. header holds DW0..DW3. On return, *payload_dws is the number of
 * payload DWs the testbench must find in rows starting at *rows_start, and *rows is
 * the number of rows to release. */
int pm_req(long long cycle, int posted, int kind, const int *header, long long addr, int length,
           int first_be, int last_be, int requester_id, int tag, int tc, int attr, int at,
           int bar_hit, long long immediate, int poisoned, int malformed, int has_entry, int seq,
           int row, int data_credits, int stamp, int *payload_dws, int *rows_start, int *rows) {
  long long before = errors;
  *payload_dws = 0;
  *rows = 0;
  *rows_start = 0;
  if (req_count == 0) {
    fail("request record with none expected", cycle, kind, 0);
    return 1;
  }
  tlp_t *t = &req_queue[req_head];
  decode_t d;
  decode(t, &d);
  req_head = (req_head + 1) % RING;
  req_count--;

  long long latency = cycle - t->end_cycle;
  if (latency < 1 || latency > MAX_LATENCY) fail("request record latency", cycle, latency, 3);

  if (posted != d.posted) fail("req_posted", cycle, posted, d.posted);
  if (kind != d.kind) fail("req_kind", cycle, kind, d.kind);
  for (int i = 0; i < 4; i++)
    if ((uint32_t)header[i] != d.header[i]) fail("req_header DW", cycle, (uint32_t)header[i], d.header[i]);
  if (is_memory(d.kind)) {
    uint64_t expected = d.header_dw == 4
                            ? (((uint64_t)d.header[2] << 32) | (d.header[3] & ~3u))
                            : (uint64_t)(d.header[2] & ~3u);
    if ((uint64_t)addr != expected) fail("req_addr", cycle, addr, (long long)expected);
  }
  if (length != d.len_field) fail("req_length", cycle, length, d.len_field);
  if (first_be != (int)(d.header[1] & 0xF)) fail("req_first_be", cycle, first_be, d.header[1] & 0xF);
  if (last_be != (int)((d.header[1] >> 4) & 0xF))
    fail("req_last_be", cycle, last_be, (d.header[1] >> 4) & 0xF);
  if (requester_id != (int)(d.header[1] >> 16))
    fail("req_requester_id", cycle, requester_id, d.header[1] >> 16);
  int expected_tag = (int)((((d.header[0] >> 23) & 1) << 9) | (((d.header[0] >> 19) & 1) << 8) |
                            ((d.header[1] >> 8) & 0xFF));
  if (tag != expected_tag) fail("req_tag", cycle, tag, expected_tag);
  tag_class_count[expected_tag >> 8]++;
  if (tc != (int)((d.header[0] >> 20) & 7)) fail("req_tc", cycle, tc, (d.header[0] >> 20) & 7);
  int expected_attr = (((d.header[0] >> 18) & 1) << 2) | ((d.header[0] >> 12) & 3);
  if (attr != expected_attr) fail("req_attr", cycle, attr, expected_attr);
  if (at != (int)((d.header[0] >> 10) & 3)) fail("req_at", cycle, at, (d.header[0] >> 10) & 3);
  if (bar_hit != t->bar_hit) fail("req_bar_hit", cycle, bar_hit, t->bar_hit);
  if (malformed != d.malformed) fail("req_malformed", cycle, malformed, d.malformed);
  if (d.kind != KIND_RESERVED) {
    if (poisoned != d.poisoned) fail("req_poisoned", cycle, poisoned, d.poisoned);
    if (data_credits != d.credits) fail("req_data_credits", cycle, data_credits, d.credits);
  }
  if (!d.malformed) {
    uint64_t low = 0, high = 0;
    if (d.with_data) {
      low = t->dw[d.header_dw];
      if (d.len_dw > 1) high = t->dw[d.header_dw + 1];
    }
    uint64_t expected = (high << 32) | low;
    if ((uint64_t)immediate != expected) fail("req_immediate", cycle, immediate, (long long)expected);
  }
  if (d.posted) {
    int index = t->posted_index;
    if (index < 0 || index >= posted_answered) {
      fail("posted record before its allocation", cycle, index, posted_answered);
    } else {
      if (has_entry != answer_ok[index]) fail("req_has_entry", cycle, has_entry, answer_ok[index]);
      if (answer_ok[index]) {
        if (seq != answer_seq[index]) fail("req_seq", cycle, seq, answer_seq[index]);
        if (row != answer_row[index]) fail("req_row", cycle, row, answer_row[index]);
        *rows = d.rows;
        *rows_start = answer_row[index];
        if (!d.malformed && d.with_data) *payload_dws = d.len_dw;
      }
    }
  } else {
    if (has_entry != 0) fail("req_has_entry of a non-posted request", cycle, has_entry, 0);
    int count = t->posted_before;
    if (count > posted_answered) {
      fail("stamp taken before an earlier posted TLP was allocated", cycle, count, posted_answered);
    } else {
      int expected = (arrival_base + ok_before[count]) & 0xFF;
      if (stamp != expected) fail("req_stamp", cycle, stamp, expected);
    }
  }
  last_req = *t;
  last_decode = d;
  return errors != before;
}

/* Payload DW j of the last request record */
int pm_payload_dw(int j) { return (int)last_req.dw[last_decode.header_dw + j]; }

int pm_cpl(long long cycle, const int *header, int poisoned, int malformed) {
  long long before = errors;
  if (cpl_count == 0) {
    fail("completion record with none expected", cycle, header[0], 0);
    return 1;
  }
  tlp_t *t = &cpl_queue[cpl_head];
  decode_t d;
  decode(t, &d);
  cpl_head = (cpl_head + 1) % RING;
  cpl_count--;
  long long latency = cycle - t->end_cycle;
  if (latency < 1 || latency > MAX_LATENCY) fail("completion record latency", cycle, latency, 3);
  for (int i = 0; i < 4; i++) {
    uint32_t expected = i < 3 ? d.header[i] : 0;
    if ((uint32_t)header[i] != expected) fail("cpl_header DW", cycle, (uint32_t)header[i], expected);
  }
  if (poisoned != d.poisoned) fail("cpl_poisoned", cycle, poisoned, d.poisoned);
  if (malformed != d.malformed) fail("cpl_malformed", cycle, malformed, d.malformed);
  return errors != before;
}

int pm_cpl_beat(long long cycle, int sop, int eop, const int *data, long long bv) {
  long long before = errors;
  if (beat_count == 0) {
    fail("completion beat with none expected", cycle, sop, 0);
    return 1;
  }
  beat_t *b = &beat_queue[beat_head];
  beat_head = (beat_head + 1) % RING;
  beat_count--;
  if (sop != b->sop) fail("cpl_beat_sop", cycle, sop, b->sop);
  if (eop != b->eop) fail("cpl_beat_eop", cycle, eop, b->eop);
  if ((uint64_t)bv != b->bv) fail("cpl_beat_byte_valid", cycle, bv, (long long)b->bv);
  for (int i = 0; i < 16; i++)
    if ((uint32_t)data[i] != b->dw[i]) fail("cpl_beat_data DW", cycle, (uint32_t)data[i], b->dw[i]);
  return errors != before;
}

/* Records whose deadline has passed without being seen */
int pm_overdue(long long cycle) {
  int overdue = 0;
  if (req_count && req_queue[req_head].end_cycle + MAX_LATENCY < cycle) overdue++;
  if (cpl_count && cpl_queue[cpl_head].end_cycle + MAX_LATENCY < cycle) overdue++;
  if (overdue) fail("record overdue", cycle, overdue, 0);
  return overdue;
}

int pm_outstanding(void) {
  return req_count + cpl_count + beat_count + alloc_count + rx_posted_count + open_valid;
}

long long pm_errors(void) { return errors; }

long long pm_tag_class(int tag_high) { return tag_class_count[tag_high & 3]; }

#ifdef __cplusplus
}
#endif
