/* Self-test of the reference model, built and run without a simulator */

#include "ipn_model.h"

#include <stdio.h>
#include <string.h>

#define HOST IPN_PORT_HOST
#define SECURE IPN_PORT_SECURE

#define HOST_BAR0 0x80000000ull
#define HOST_BAR2 0x90000000ull
#define SECURE_BAR0 0xA0000000ull
#define SECURE_BAR2 0xB0000000ull
#define HOST_RID 0x0108
#define SECURE_RID 0x0210

static long long now;
static int failures;
static int passes;

static void check(int condition, const char *name) {
  if (condition) {
    passes++;
  } else {
    failures++;
    printf("FAIL: %s\n", name);
  }
}

/* TLP builders */

static uint32_t payload_word(uint32_t seed, int i) {
  return seed * 0x01000193u + (uint32_t)i * 0x9E3779B9u;
}

static int build_mwr(uint32_t *dw, uint64_t addr, int len, int first_be, int last_be, int rid,
                     uint32_t seed, int attr, int tc) {
  int hdr = addr >> 32 ? 4 : 3;
  int i;

  dw[0] = ((uint32_t)(hdr == 4 ? 3 : 2) << 29) | ((uint32_t)tc << 20) |
          ((uint32_t)(attr & 4) << 16) | ((uint32_t)(attr & 3) << 12) | (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | (0x5Au << 8) | ((uint32_t)last_be << 4) | (uint32_t)first_be;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  for (i = 0; i < len; i++) dw[hdr + i] = payload_word(seed, i);
  return hdr + len;
}

static int build_mrd(uint32_t *dw, uint64_t addr, int len, int first_be, int last_be, int rid,
                     int tag) {
  int hdr = addr >> 32 ? 4 : 3;

  dw[0] = ((uint32_t)(hdr == 4 ? 1 : 0) << 29) | (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)tag << 8) | ((uint32_t)last_be << 4) |
          (uint32_t)first_be;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  return hdr;
}

static int build_cpl(uint32_t *dw, int completer, int status, int byte_count, int rid, int tag,
                     int lower, const uint32_t *data, int len) {
  int i;

  dw[0] = ((uint32_t)(len ? 2 : 0) << 29) | (0x0Au << 24) | (uint32_t)len;
  dw[1] = ((uint32_t)completer << 16) | ((uint32_t)status << 13) | (uint32_t)(byte_count & 0xFFF);
  dw[2] = ((uint32_t)rid << 16) | ((uint32_t)tag << 8) | (uint32_t)lower;
  for (i = 0; i < len; i++) dw[3 + i] = data[i];
  return 3 + len;
}

/* Writes the expected piece of a forwarded write: bytes [offset, offset + len DWs) */
static int build_piece(uint32_t *dw, uint64_t target, int total, int offset, int len, int first_be,
                       int last_be, int rid, uint32_t seed) {
  uint64_t addr = target + (uint64_t)offset * 4;
  int hdr = addr >> 32 ? 4 : 3;
  int piece_first = offset == 0 ? first_be : (offset == total - 1 ? last_be : 0xF);
  int piece_last = len == 1 ? 0 : (offset + len == total ? last_be : 0xF);
  int i;

  dw[0] = ((uint32_t)(hdr == 4 ? 3 : 2) << 29) | (uint32_t)len;
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)piece_last << 4) | (uint32_t)piece_first;
  if (hdr == 4) {
    dw[2] = (uint32_t)(addr >> 32);
    dw[3] = (uint32_t)addr;
  } else {
    dw[2] = (uint32_t)addr;
  }
  for (i = 0; i < len; i++) dw[hdr + i] = payload_word(seed, offset + i);
  return hdr + len;
}

/* Environment */

static void set_port(int port, int mps, int bme, long long cycle) {
  if (port == HOST)
    ipn_model_set_cfg(HOST, cycle, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2, 0, mps, 2,
                      bme, 0, 0);
  else
    ipn_model_set_cfg(SECURE, cycle, 0x02, 0x02, (long long)SECURE_BAR0, (long long)SECURE_BAR2, 0,
                      mps, 2, bme, 0, 0);
}

static int axi_write(int addr, uint32_t data) {
  int response = ipn_model_axi_write(now, addr, (int)data, 0xF);

  now += 2;
  return response;
}

static uint32_t axi_read(int addr, uint32_t returned, int *ok) {
  int data;
  int mask;

  ipn_model_axi_read(now, addr, &data, &mask);
  *ok = (((uint32_t)data ^ returned) & (uint32_t)mask) == 0;
  now += 2;
  ipn_model_axi_read_result(now, addr, (int)returned);
  now += 1;
  return (uint32_t)mask;
}

/* 1 when the model takes value as the result of a register read now */
static int accepts(int addr, uint32_t value) {
  int errors = ipn_model_error_count();
  int ok;

  axi_read(addr, value, &ok);
  return ok && ipn_model_error_count() == errors;
}

/* 1 when the model refuses value. A range check reports an error, which is added to wrong,
 * while an exact value is refused through the read mask alone. */
static int refuses(int addr, uint32_t value, int *wrong) {
  int errors = ipn_model_error_count();
  int ok;

  axi_read(addr, value, &ok);
  *wrong += ipn_model_error_count() - errors;
  return !ok || ipn_model_error_count() != errors;
}

static void reset_port(int port, int cycles) {
  int i;

  for (i = 0; i < cycles; i++) ipn_model_port_reset(port, now++);
}

/* Opens both direct windows (1 MB) and commits them */
static void open_windows(uint64_t host_target, uint64_t secure_target, int policy) {
  int ok;

  axi_write(0x0400, 1 | (uint32_t)policy << 1 | 20u << 8);
  axi_write(0x0408, (uint32_t)host_target);
  axi_write(0x040C, (uint32_t)(host_target >> 32));
  axi_write(0x0440, 1 | (uint32_t)policy << 1 | 20u << 8);
  axi_write(0x0448, (uint32_t)secure_target);
  axi_write(0x044C, (uint32_t)(secure_target >> 32));
  axi_write(0x0010, 1);
  now += 300;
  axi_read(0x0014, 0x00010004, &ok);
  now += 50;
}

static void start(void) {
  ipn_model_init(1, 1, 1);
  now = 10;
  ipn_model_global_reset(now);
  now++;
  set_port(HOST, 0, 1, now);
  set_port(SECURE, 0, 1, now);
  now += 20;
}

static void release_posted(int port, int len) {
  ipn_model_rx_release(port, now, 1, (len + 3) / 4, 0, 0);
}

/* Tests */

static void test_forward_split(void) {
  uint32_t in[300];
  uint32_t out[300];
  int n;
  int before;
  long long arrival;

  start();
  open_windows(0x12300000ull, 0x200000000ull, 3);
  set_port(HOST, 1, 1, now);
  now += 20;
  before = ipn_model_error_count();

  /* 256 bytes to 0x1040 at egress MPS 128: 64, 128 and 64 bytes */
  arrival = now;
  n = build_mwr(in, HOST_BAR2 + 0x1040, 64, 0xE, 0x7, HOST_RID, 1, 2, 3);
  ipn_model_rx_tlp(HOST, arrival, arrival + 4, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12301040ull, 64, 0, 16, 0xE, 0x7, SECURE_RID, 1);
  out[0] |= (3u << 20) | (2u << 12);
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_OK, "first piece accepted");
  now += 2;
  n = build_piece(out, 0x12301040ull, 64, 16, 32, 0xE, 0x7, SECURE_RID, 1);
  out[0] |= (3u << 20) | (2u << 12);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 0) == IPN_MODEL_OK, "middle piece accepted");
  now += 3;
  n = build_piece(out, 0x12301040ull, 64, 48, 16, 0xE, 0x7, SECURE_RID, 1);
  out[0] |= (3u << 20) | (2u << 12);
  out[n - 1] ^= 1;
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_MISMATCH,
        "payload error found");
  now += 5;
  release_posted(HOST, 64);

  /* 4-DW header toward the host side target above 4 GB */
  n = build_mwr(in, SECURE_BAR2 + 0x80, 4, 0xF, 0xF, SECURE_RID, 2, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now + 1, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x200000080ull, 4, 0, 4, 0xF, 0xF, HOST_RID, 2);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "4-DW header accepted");
  now += 5;
  release_posted(SECURE, 4);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "only the payload error counted");
}

static void test_posted_order(void) {
  uint32_t in[64];
  uint32_t out[64];
  int n;
  int before;

  start();
  open_windows(0x12300000ull, 0x200000000ull, 3);
  before = ipn_model_error_count();
  n = build_mwr(in, HOST_BAR2 + 0x100, 2, 0xF, 0xF, HOST_RID, 10, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 2;
  n = build_mwr(in, HOST_BAR2 + 0x200, 2, 0xF, 0xF, HOST_RID, 11, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12300200ull, 2, 0, 2, 0xF, 0xF, SECURE_RID, 11);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "second write passing the first is found");
  check(ipn_model_error_count() == before + 1, "order error counted once");
}

static void test_unsupported_read(void) {
  uint32_t in[8];
  uint32_t out[8];
  uint32_t header[4];
  int n;
  int before;
  long long arrival;

  start();
  before = ipn_model_error_count();

  /* Windows are closed: rule 4, UR with Byte Count 6 and Lower Address 0x45 */
  arrival = now;
  n = build_mrd(in, HOST_BAR2 + 0x1044, 2, 0xE, 0x7, 0x0300, 0x21);
  ipn_model_rx_tlp(HOST, arrival, arrival, in, n, 2, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 6, 0x0300, 0x21, 0x45, NULL, 0);
  out[1] = (out[1] & ~0xFFFu) | 7;
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "wrong Byte Count found");
  ipn_model_rx_tlp(HOST, now, now, in, 3, 2, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 6, 0x0300, 0x21, 0x45, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "UR completion accepted");
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now + 1, 20, header) == IPN_MODEL_OK, "UR error request accepted");
  check(ipn_model_err_req(HOST, now + 2, 20, header) == IPN_MODEL_OK, "second UR error request");
  ipn_model_rx_release(HOST, now + 3, 0, 0, 2, 0);
  now += 10;

  /* A configuration read gets UR with Byte Count 4 */
  in[0] = 0x04000001u;
  in[1] = (0x0300u << 16) | (0x22u << 8) | 0xF;
  in[2] = 0x00000010u;
  ipn_model_rx_tlp(HOST, now, now, in, 3, 0, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 4, 0x0300, 0x22, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "configuration UR accepted");
  memcpy(header, in, 3 * sizeof(uint32_t));
  check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_OK, "configuration error request");
  ipn_model_rx_release(HOST, now + 1, 0, 0, 1, 0);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "UR test ends clean");
}

static void test_bar0_stamp(void) {
  uint32_t in[16];
  uint32_t out[16];
  uint32_t zero[2] = {0, 0};
  int n;
  int before;
  long long write_start;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* A write toward H arrives, then a BAR0 read on H; the completion may not pass the write */
  write_start = now;
  n = build_mwr(in, SECURE_BAR2 + 0x40, 4, 0xF, 0xF, SECURE_RID, 5, 0, 0);
  ipn_model_rx_tlp(SECURE, write_start, write_start + 1, in, n, 2, 0);
  now += 3;
  n = build_mrd(in, HOST_BAR0 + 0x8, 2, 0xF, 0xF, 0x0300, 0x30);
  ipn_model_rx_tlp(HOST, now, now, in, n, 1, 0);
  now += 8;
  n = build_cpl(out, HOST_RID, 0, 8, 0x0300, 0x30, 0x08, zero, 2);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "completion passing an older write is found");
  now += 2;
  n = build_piece(out, 0x00500040ull, 4, 0, 4, 0xF, 0xF, HOST_RID, 5);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "write after it accepted");
  release_posted(SECURE, 4);
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "stamp test ends with one error");
}

static void test_malformed_containment(void) {
  uint32_t in[80];
  int n;
  int before;
  int ok;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* 256 bytes against MPS 128 */
  n = build_mwr(in, HOST_BAR2 + 0x0, 64, 0xF, 0xF, HOST_RID, 7, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 10;
  {
    uint32_t header[4] = {in[0], in[1], in[2], 0};

    check(ipn_model_err_req(HOST, now, 18, header) == IPN_MODEL_OK, "malformed reported");
  }
  release_posted(HOST, 64);
  now += 60;

  /* Containment: a later write is dropped by rule 7 and nothing leaves */
  n = build_mwr(in, HOST_BAR2 + 0x400, 1, 0xF, 0, HOST_RID, 8, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 60;
  release_posted(HOST, 1);
  axi_read(0x0030, 0x1201, &ok);
  check(ok, "containment with type 18");
  axi_read(0x0218, 1, &ok);
  check(ok, "MALFORMED counter");
  axi_read(0x020C, 1, &ok);
  check(ok, "DROP_POSTED counter");
  axi_read(0x0200, 2, &ok);
  check(ok, "RX_TLP counter");
  axi_read(0x0200, 3, &ok);
  check(!ok, "wrong RX_TLP found");
  now += 100;
  check(ipn_model_final_check(now) == before, "containment test ends clean");
}

static void test_commit_either_set(void) {
  uint32_t in[16];
  uint32_t out[16];
  int n;
  int before;
  int ok;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* Remap H's window and send a write while the commit runs */
  axi_write(0x0408, 0x45600000u);
  axi_write(0x0010, 1);
  check(axi_write(0x0408, 0x78900000u) == 2, "shadow write during commit refused");
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 9, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 5;
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 5;
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12300010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 9);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "old target accepted");
  now += 2;
  n = build_piece(out, 0x45600010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 9);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "new target accepted");
  now += 2;
  n = build_piece(out, 0x78900010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 9);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "third target refused");
  n = build_piece(out, 0x45600010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 9);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "new target again");
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  now += 50;
  axi_read(0x0014, 0x00020000, &ok);
  check(ok, "commit status after the commit");
  now += 10;

  /* After the commit only the new target is right */
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 9, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12300010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 9);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "old target after the flip refused");
  release_posted(HOST, 1);
  now += 100;
  /* The misrouted write also leaves its expected copy outstanding */
  check(ipn_model_final_check(now) == before + 3, "commit test counts three errors");
}

/* A commit holds a read to the window it changes: the read is decided under the new set after
 * the flip, and its report may follow that of a later write. Other reports keep their order. */
static void test_commit_hold(void) {
  uint32_t read[8];
  uint32_t write[8];
  uint32_t cpl[8];
  uint32_t header[4];
  int n;
  int ok;
  int before;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  axi_write(0x0044, 1);
  axi_write(0x0040, 1);
  before = ipn_model_error_count();

  /* From this commit on, H's window refuses non-posted requests */
  axi_write(0x0400, 1 | 1u << 1 | 20u << 8);
  axi_write(0x0010, 1);
  now += 200;
  n = build_mrd(read, HOST_BAR2 + 0x40, 1, 0xF, 0, 0x0A00, 7);
  ipn_model_rx_tlp(HOST, now, now, read, n, 2, 0);
  now += 3;
  n = build_mwr(write, 0x70000000ull, 1, 0xF, 0, HOST_RID, 3, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, write, n, 0, 0);
  now += 20;
  memcpy(header, write, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_OK,
        "report of a later write passes the held read");
  now += 100;
  ipn_model_irq(now, 1);
  now += 10;
  n = build_cpl(cpl, HOST_RID, 4, 4, 0x0A00, 7, 0x40, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, cpl, n, 0) == IPN_MODEL_OK,
        "held read under the new set accepted");
  memcpy(header, read, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 15, header) == IPN_MODEL_OK, "held read reported after");
  ipn_model_rx_release(HOST, now, 1, 1, 1, 0);
  now += 10;
  axi_read(0x0014, 0x00020000, &ok);
  check(ok, "commit status after the flip seen on irq");

  /* Once the held requests are surely decided, reports come in arrival order again */
  now += 500;
  n = build_mrd(read, 0x70000100ull, 1, 0xF, 0, 0x0A00, 8);
  ipn_model_rx_tlp(HOST, now, now, read, n, 0, 0);
  now += 3;
  n = build_mwr(write, 0x70000200ull, 1, 0xF, 0, HOST_RID, 4, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, write, n, 0, 0);
  now += 20;
  memcpy(header, write, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_MISMATCH,
        "write report before the read's refused");
  now += 100;
  check(ipn_model_final_check(now) > before + 1, "misordered reports counted");

  /* A read held by the next commit, which allows non-posted traffic again, is not answered
   * under the old set */
  axi_write(0x0040, 1);
  ipn_model_irq(now, 0);
  now += 10;
  axi_write(0x0400, 1 | 3u << 1 | 20u << 8);
  axi_write(0x0010, 1);
  now += 200;
  n = build_mrd(read, HOST_BAR2 + 0x80, 1, 0xF, 0, 0x0A00, 9);
  ipn_model_rx_tlp(HOST, now, now, read, n, 2, 0);
  now += 100;
  ipn_model_irq(now, 1);
  now += 10;
  n = build_cpl(cpl, HOST_RID, 4, 4, 0x0A00, 9, 0x00, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, cpl, n, 0) == IPN_MODEL_MISMATCH,
        "held read answered under the old set refused");
}

static void send_read(uint64_t addr, int tag, uint32_t *header) {
  uint32_t read[8];
  int n = build_mrd(read, addr, 1, 0xF, 0, 0x0A00, tag);

  ipn_model_rx_tlp(HOST, now, now, read, n, addr >= HOST_BAR2 ? 2 : 0, 0);
  memcpy(header, read, 3 * sizeof(uint32_t));
  header[3] = 0;
  now += 2;
}

static void answer_read(int tag, int lower) {
  uint32_t cpl[8];
  int n = build_cpl(cpl, HOST_RID, 4, 4, 0x0A00, tag, lower, NULL, 0);

  check(ipn_model_tx_tlp(HOST, now, now, cpl, n, 0) == IPN_MODEL_OK, "held read answered CA");
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 2;
}

/* Requests still waiting after a flip keep their chain when the next commit starts, so a read
 * that arrives then may be reported after a later write, but never after a later read */
static void test_commit_chain(void) {
  uint32_t write[8];
  uint32_t held[7][4];
  uint32_t late[4];
  int n;
  int before;
  int ok;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  axi_write(0x0044, 1);
  axi_write(0x0040, 1);
  before = ipn_model_error_count();

  /* H's window stops taking reads, and a read waits for the flip */
  axi_write(0x0400, 1 | 1u << 1 | 20u << 8);
  axi_write(0x0010, 1);
  now += 320;
  send_read(HOST_BAR2 + 0x40, 1, held[0]);
  now += 60;
  ipn_model_irq(now, 1);
  now += 2;

  /* A read after the flip waits behind it, and a commit of S's window starts meanwhile */
  send_read(HOST_BAR2 + 0x44, 2, held[1]);
  axi_write(0x0040, 1);
  ipn_model_irq(now, 0);
  axi_write(0x0448, 0x00600000u);
  axi_write(0x0010, 1);
  send_read(HOST_BAR2 + 0x48, 3, held[2]);
  send_read(HOST_BAR2 + 0x4C, 4, held[3]);
  send_read(HOST_BAR2 + 0x50, 5, held[4]);
  n = build_mwr(write, 0x70000000ull, 1, 0xF, 0, HOST_RID, 3, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, write, n, 0, 0);
  release_posted(HOST, 1);
  now += 20;

  check(ipn_model_err_req(HOST, now++, 15, held[0]) == IPN_MODEL_OK, "first held read reported");
  check(ipn_model_err_req(HOST, now++, 15, held[1]) == IPN_MODEL_OK, "chained read reported");
  memcpy(late, write, 3 * sizeof(uint32_t));
  late[3] = 0;
  check(ipn_model_err_req(HOST, now++, 20, late) == IPN_MODEL_OK,
        "report of a later write passes a read chained across the next commit");
  check(ipn_model_err_req(HOST, now++, 15, held[2]) == IPN_MODEL_OK, "that read reported after");
  check(ipn_model_error_count() == before, "chain across commits accepted");
  check(ipn_model_err_req(HOST, now++, 15, held[4]) == IPN_MODEL_MISMATCH,
        "read reported before an earlier chained read refused");
  answer_read(1, 0x40);
  answer_read(2, 0x44);
  answer_read(3, 0x48);
  answer_read(4, 0x4C);
  answer_read(5, 0x50);

  /* Past the drain bound, a read still never passes one that waited, and a write no longer
   * passes a read */
  now += 400;
  send_read(0x70000100ull, 6, held[5]);
  n = build_mwr(write, 0x70000200ull, 1, 0xF, 0, HOST_RID, 4, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, write, n, 0, 0);
  release_posted(HOST, 1);
  now += 20;
  check(ipn_model_err_req(HOST, now++, 20, held[5]) == IPN_MODEL_MISMATCH,
        "later read reported before a held read refused");
  check(ipn_model_err_req(HOST, now++, 15, held[3]) == IPN_MODEL_OK, "passed read still taken");
  memcpy(late, write, 3 * sizeof(uint32_t));
  check(ipn_model_err_req(HOST, now++, 20, late) == IPN_MODEL_OK, "write reported after both");
  send_read(0x70000300ull, 7, held[6]);
  n = build_mwr(write, 0x70000400ull, 1, 0xF, 0, HOST_RID, 5, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, write, n, 0, 0);
  release_posted(HOST, 1);
  now += 20;
  memcpy(late, write, 3 * sizeof(uint32_t));
  check(ipn_model_err_req(HOST, now, 20, late) == IPN_MODEL_MISMATCH,
        "write report before a read after the drain bound refused");
  now += 100;
  before = ipn_model_error_count();
  axi_read(0x0014, 0x00030004, &ok);
  check(ok && ipn_model_error_count() == before, "both commits done");
}

static void test_mps_change(void) {
  uint32_t in[80];
  uint32_t out[80];
  int n;
  int before;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  set_port(HOST, 1, 1, now);
  now += 20;
  before = ipn_model_error_count();

  /* 256 bytes to 0x1000 queued, then the egress MPS shrinks to 128 */
  n = build_mwr(in, HOST_BAR2 + 0x1000, 64, 0xF, 0xF, HOST_RID, 3, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 6;
  set_port(SECURE, 1, 1, now);
  now += 2;
  set_port(SECURE, 0, 1, now);
  now += 6;
  n = build_piece(out, 0x12301000ull, 64, 0, 32, 0xF, 0xF, SECURE_RID, 3);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 0) == IPN_MODEL_OK, "128-byte piece");
  now += 3;
  n = build_piece(out, 0x12301000ull, 64, 32, 16, 0xF, 0xF, SECURE_RID, 3);
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_MISMATCH,
        "unaligned 64-byte piece refused");
  n = build_piece(out, 0x12301000ull, 64, 32, 32, 0xF, 0xF, SECURE_RID, 3);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 0) == IPN_MODEL_OK, "second 128-byte piece");
  release_posted(HOST, 64);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "MPS test counts one error");
}

static void test_bme_discard(void) {
  uint32_t in[16];
  uint32_t out[16];
  int n;
  int before;
  int ok;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* Two writes wait, BME falls, the second is discarded and the first was already sent */
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 4, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 1;
  n = build_mwr(in, HOST_BAR2 + 0x20, 1, 0xF, 0, HOST_RID, 5, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12300010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 4);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "first write");
  now += 1;
  set_port(SECURE, 0, 0, now);
  now += 40;
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  n = build_piece(out, 0x12300020ull, 1, 0, 1, 0xF, 0, SECURE_RID, 5);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "write sent while Bus Master Enable is clear is found");
  now += 100;

  /* The counter may read 0 or 1 until the discard is settled at the end */
  check(ipn_model_final_check(now) == before + 1, "BME test counts one error");
  axi_read(0x02B4, 1, &ok);
  check(ok, "BME_DISCARD on port S");
}

static void test_port_reset(void) {
  uint32_t in[16];
  uint32_t out[16];
  int n;
  int before;
  int ok;
  long long cycle;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* A write toward S is queued when S resets; it must not leave afterwards */
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 6, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 2;
  for (cycle = now; cycle < now + 10; cycle++) ipn_model_port_reset(SECURE, cycle);
  now += 12;
  set_port(SECURE, 0, 1, now);
  now += 30;
  release_posted(HOST, 1);
  n = build_piece(out, 0x12300010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 6);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "write sent after the reset is found");
  now += 60;
  axi_read(0x02B0, 1, &ok);
  check(ok, "RESET_DISCARD on port S");

  /* Requests toward S while it is in reset are refused by rule 6 */
  for (cycle = now; cycle < now + 20; cycle++) ipn_model_port_reset(SECURE, cycle);
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 6, 0, 0);
  ipn_model_rx_tlp(HOST, now + 10, now + 10, in, n, 2, 0);
  now += 60;
  release_posted(HOST, 1);
  axi_read(0x020C, 1, &ok);
  check(ok, "DROP_POSTED on port H");
  axi_read(0x02B0, 1, &ok);
  check(ok, "RESET_DISCARD leaves out the write refused by rule 6");
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "reset test counts one error");
}

/* A ring whose start beat comes while S is in reset is discarded and counted, the scratchpad
 * write beside it is not. A write that may have been lost in the pipeline counts at most once. */
static void test_reset_ring(void) {
  uint32_t in[16];
  int n;
  int before;
  int wrong = 0;

  start();
  ipn_model_set_features(0, 1, 0);
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  reset_port(SECURE, 3);
  n = build_mwr(in, HOST_BAR0 + 0x8, 1, 0xF, 0, HOST_RID, 40, 0, 0);
  in[3] = 0x10;
  ipn_model_rx_tlp(HOST, now - 1, now - 1, in, n, 1, 0);
  reset_port(SECURE, 1);
  n = build_mwr(in, HOST_BAR0 + 0x100, 1, 0xF, 0, HOST_RID, 41, 0, 0);
  ipn_model_rx_tlp(HOST, now - 1, now - 1, in, n, 1, 0);
  reset_port(SECURE, 3);
  set_port(SECURE, 0, 1, now);
  now += 60;
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  check(accepts(0x02B0, 1), "RESET_DISCARD counts the ring");
  check(refuses(0x02B0, 2, &wrong), "RESET_DISCARD of the scratchpad write found");
  check(accepts(0x020C, 0), "a discarded ring is no drop");

  /* A write toward S ends 3 cycles before H resets: lost, or forwarded and discarded */
  n = build_mwr(in, HOST_BAR2 + 0x40, 1, 0xF, 0, HOST_RID, 42, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 3;
  reset_port(HOST, 5);
  set_port(HOST, 0, 1, now);
  now += 60;
  check(accepts(0x0230, 0) && accepts(0x0230, 1), "RESET_DISCARD with and without the lost write");
  check(refuses(0x0230, 2, &wrong), "RESET_DISCARD of a lost write found");
  now += 100;
  check(ipn_model_final_check(now) == before + wrong, "ring reset ends with the planted faults");
}

static void test_bme_counting(void) {
  uint32_t in[16];
  int n;
  int before;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* Decided by rule 10 long before the fall, then discarded at egress */
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 21, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 100;
  set_port(SECURE, 0, 0, now);
  now += 2;

  /* Arrives as the fall is seen, so rule 6 and rule 10 are both legal */
  n = build_mwr(in, HOST_BAR2 + 0x20, 1, 0xF, 0, HOST_RID, 22, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 10;
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  now += 100;

  check(accepts(0x0204, 1) && accepts(0x0204, 2), "FWD_POSTED counts the decided write");
  check(!accepts(0x0204, 0), "FWD_POSTED without the discarded write found");
  check(!accepts(0x0204, 3), "FWD_POSTED too high found");
  check(accepts(0x020C, 0) && accepts(0x020C, 1), "DROP_POSTED either rule");
  check(!accepts(0x020C, 2), "DROP_POSTED of the discarded write found");
  check(ipn_model_final_check(now) == before + 3, "BME counting ends with the three wrong reads");

  /* The discard of a waiting write is only settled at the end */
  check(accepts(0x02B4, 1) && accepts(0x02B4, 2) && !accepts(0x02B4, 0), "BME_DISCARD on port S");
}

static void test_split_write_reset(void) {
  uint32_t in[80];
  uint32_t out[80];
  int n;
  int before;
  int wrong = 0;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  set_port(HOST, 1, 1, now);
  now += 20;
  before = ipn_model_error_count();

  /* Two 256-byte writes from H leave S as 128-byte pieces */
  n = build_mwr(in, HOST_BAR2 + 0x1000, 64, 0xF, 0xF, HOST_RID, 23, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 5;
  n = build_mwr(in, HOST_BAR2 + 0x2000, 64, 0xF, 0xF, HOST_RID, 24, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 10;
  n = build_piece(out, 0x12301000ull, 64, 0, 32, 0xF, 0xF, SECURE_RID, 23);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 0) == IPN_MODEL_OK, "first piece");
  now += 3;

  /* H resets while the second piece leaves: it finishes poisoned */
  reset_port(HOST, 1);
  n = build_piece(out, 0x12301000ull, 64, 32, 32, 0xF, 0xF, SECURE_RID, 23);
  out[n - 1] ^= 0xFFFF;
  ipn_model_port_reset(HOST, now);
  check(ipn_model_tx_tlp(SECURE, now - 2, now, out, n, 1) == IPN_MODEL_OK,
        "piece on its way finished poisoned");
  now++;
  reset_port(HOST, 6);

  /* The other write had not started, so none of it may leave */
  n = build_piece(out, 0x12302000ull, 64, 0, 32, 0xF, 0xF, SECURE_RID, 24);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 0) == IPN_MODEL_MISMATCH,
        "write that had not started is found");
  wrong++;
  now += 60;
  check(accepts(0x0230, 1), "RESET_DISCARD counts the unstarted write");
  check(refuses(0x0230, 0, &wrong), "RESET_DISCARD without the unstarted write found");

  /* Three pieces: the second may have been offered before the reset, the third never */
  n = build_mwr(in, HOST_BAR2 + 0x3040, 64, 0xF, 0xF, HOST_RID, 25, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 10;
  n = build_piece(out, 0x12303040ull, 64, 0, 16, 0xF, 0xF, SECURE_RID, 25);
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_OK, "first piece again");
  now += 3;
  reset_port(HOST, 5);
  n = build_piece(out, 0x12303040ull, 64, 16, 32, 0xF, 0xF, SECURE_RID, 25);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 1) == IPN_MODEL_OK,
        "second piece stalled across the reset");
  now += 3;
  n = build_piece(out, 0x12303040ull, 64, 48, 16, 0xF, 0xF, SECURE_RID, 25);
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 1) == IPN_MODEL_MISMATCH,
        "later piece after the reset is found");
  wrong++;
  now += 10;

  /* A piece on its way at the reset must be poisoned */
  n = build_mwr(in, HOST_BAR2 + 0x4000, 64, 0xF, 0xF, HOST_RID, 26, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 10;
  reset_port(HOST, 1);
  n = build_piece(out, 0x12304000ull, 64, 0, 32, 0xF, 0xF, SECURE_RID, 26);
  ipn_model_port_reset(HOST, now);
  check(ipn_model_tx_tlp(SECURE, now - 1, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "clean piece across the reset is found");
  wrong++;
  now++;
  reset_port(HOST, 3);
  now += 10;

  /* A first beat offered to a stalled TX stream before the reset may be taken later */
  n = build_mwr(in, HOST_BAR2 + 0x5000, 64, 0xF, 0xF, HOST_RID, 27, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 10;
  reset_port(HOST, 4);
  now += 4;
  n = build_piece(out, 0x12305000ull, 64, 0, 32, 0xF, 0xF, SECURE_RID, 27);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 1) == IPN_MODEL_OK,
        "stalled piece finished poisoned");
  now += 3;
  n = build_piece(out, 0x12305000ull, 64, 32, 32, 0xF, 0xF, SECURE_RID, 27);
  check(ipn_model_tx_tlp(SECURE, now, now + 2, out, n, 1) == IPN_MODEL_MISMATCH,
        "only one stalled piece");
  wrong++;
  now += 100;
  check(ipn_model_final_check(now) == before + wrong, "split write reset ends with the planted faults");
}

static void test_reset_edge(void) {
  uint32_t in[16];
  uint32_t out[16];
  uint32_t header[4];
  int n;
  int before;
  int wrong = 0;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* A write toward S waits, another ends just before S resets. The second may be decided by
   * rule 6 or rule 10 and is discarded either way. */
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 28, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 30;
  n = build_mwr(in, HOST_BAR2 + 0x20, 1, 0xF, 0, HOST_RID, 33, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 2;
  reset_port(SECURE, 10);
  set_port(SECURE, 0, 1, now);
  now += 20;
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  n = build_piece(out, 0x12300020ull, 1, 0, 1, 0xF, 0, SECURE_RID, 33);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "write sent after the reset is found");
  wrong++;
  now += 60;
  check(accepts(0x0204, 1) && accepts(0x0204, 2) && !accepts(0x0204, 0), "FWD_POSTED either rule");
  check(accepts(0x020C, 0) && accepts(0x020C, 1) && !accepts(0x020C, 2), "DROP_POSTED either rule");
  wrong += 2;
  check(accepts(0x02B0, 1) && accepts(0x02B0, 2), "RESET_DISCARD follows the later write");
  check(refuses(0x02B0, 3, &wrong), "RESET_DISCARD above the forwarded writes found");

  /* An error request queued before H resets is discarded with the queue */
  n = build_mwr(in, 0x70000000ull, 1, 0xF, 0, HOST_RID, 29, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 0, 0);
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  now += 30;

  /* A UR write whose end beat comes 3 cycles before the reset may vanish */
  n = build_mwr(in, 0x70001000ull, 1, 0xF, 0, HOST_RID, 30, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 0, 0);
  now += 3;
  reset_port(HOST, 5);
  now += 60;
  check(accepts(0x0200, 3) && accepts(0x0200, 4), "RX_TLP with and without the lost TLP");
  check(!accepts(0x0200, 2), "RX_TLP without a counted TLP found");
  check(accepts(0x0210, 1) && accepts(0x0210, 2) && !accepts(0x0210, 0), "UR counter");
  wrong += 2;
  check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_MISMATCH,
        "error request from before the reset is found");
  wrong++;
  now += 100;
  check(ipn_model_final_check(now) == before + wrong, "reset edge ends with the planted faults");
}

/* A write that gains a decision after its credits were tallied is counted once */
static void test_credits_counted_once(void) {
  uint32_t in[80];
  uint32_t header[4];
  int n;
  int before;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 31, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 2;

  /* A malformed write enters containment inside the first write's decision window */
  n = build_mwr(in, HOST_BAR2 + 0x100, 64, 0xF, 0xF, HOST_RID, 32, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 10;
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 18, header) == IPN_MODEL_OK, "malformed reported");
  release_posted(HOST, 1);
  release_posted(HOST, 64);
  now += 200;
  check(ipn_model_final_check(now) == before, "credits of the dropped write counted once");
}

/* A write outside every window: dropped and reported UR, its credits released */
static void host_stray_write(uint32_t seed) {
  uint32_t in[8];
  uint32_t header[4];
  int n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, seed, 0, 0);

  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  now += 10;
  ipn_model_err_req(HOST, now, 20, header);
  release_posted(HOST, 1);
  now += 30;
}

/* RX_TLP across port resets: a reset that cut off nothing adds nothing, a TLP cut off just
 * after its start beat may count or not, and one whose start beat came earlier counts */
static void test_reset_cut(void) {
  int before;
  int wrong = 0;

  start();
  before = ipn_model_error_count();
  host_stray_write(40);
  reset_port(HOST, 5);
  now += 60;
  check(accepts(0x0200, 1), "RX_TLP after a reset that cut off nothing");
  check(refuses(0x0200, 2, &wrong), "RX_TLP above a reset without a cut found");

  host_stray_write(41);
  ipn_model_rx_cut(HOST, now - 2, now);
  reset_port(HOST, 5);
  now += 60;
  check(accepts(0x0200, 2) && accepts(0x0200, 3), "RX_TLP with and without a TLP cut early");
  check(refuses(0x0200, 4, &wrong), "RX_TLP above one cut TLP found");

  ipn_model_rx_cut(HOST, now - 40, now);
  reset_port(HOST, 5);
  now += 60;
  check(accepts(0x0200, 3) && accepts(0x0200, 4), "a TLP cut late counts once");
  check(refuses(0x0200, 2, &wrong), "RX_TLP without a TLP cut late found");
  now += 100;
  check(ipn_model_final_check(now) == before + wrong, "reset cuts end with the planted faults");
}

/* A receiver overflow in two-way mode owes its credits, which come back as a dropped TLP's */
static void test_overflow_credits(int released) {
  uint32_t in[8];
  uint32_t header[4];
  int before;
  int k;
  int n;

  start();
  before = ipn_model_error_count();
  for (k = 0; k < 65; k++) {
    n = build_mwr(in, HOST_BAR0 + 0x400, 1, 0xF, 0, HOST_RID, (uint32_t)(50 + k), 0, 0);
    ipn_model_rx_tlp(HOST, now, now, in, n, 1, 0);
    now += 2;
  }
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  now += 10;
  check(ipn_model_err_req(HOST, now, 17, header) == IPN_MODEL_OK, "receiver overflow reported");
  now += 20;
  for (k = 0; k < released; k++) release_posted(HOST, 1);
  now += 100;
  if (released == 65)
    check(ipn_model_final_check(now) == before, "overflow credits released");
  else
    check(ipn_model_final_check(now) == before + 2, "overflow credits kept found");
}

static void test_credits(void) {
  uint32_t in[16];
  int n;
  int before;

  start();
  before = ipn_model_error_count();

  /* Outside every window: dropped, UR reported, one PH and one PD released */
  n = build_mwr(in, HOST_BAR2 + 0x10, 1, 0xF, 0, HOST_RID, 1, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 10;
  {
    uint32_t header[4] = {in[0], in[1], in[2], 0};

    check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_OK, "posted UR reported");
  }
  ipn_model_rx_release(HOST, now, 1, 1, 0, 0);
  check(ipn_model_error_count() == before, "release of a received write accepted");
  ipn_model_rx_release(HOST, now, 1, 0, 0, 0);
  check(ipn_model_error_count() == before, "release may cover a TLP still arriving");

  /* Nothing started in time to cover it */
  now += 100;
  axi_write(0x0044, 0);
  check(ipn_model_error_count() == before + 1, "release beyond what was received found");

  /* A second write whose credits never come back */
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 10;
  {
    uint32_t header[4] = {in[0], in[1], in[2], 0};

    ipn_model_err_req(HOST, now, 20, header);
  }
  now += 100;
  check(ipn_model_final_check(now) == before + 2, "missing PD release found");
}

static void test_registers(void) {
  int ok;
  int data;
  int mask;

  start();
  axi_read(0x0000, 0x49504E31, &ok);
  check(ok, "ID");
  axi_read(0x0004, 0x107, &ok);
  check(ok, "BUILD");
  axi_write(0x0020, 7);
  axi_read(0x0020, 50, &ok);
  check(ok, "CPL_TIMEOUT clamped");
  check(ipn_model_axi_write(now, 0x0024, 3, 0x3) == 2, "partial strobe refused");
  axi_read(0x0024, 425, &ok);
  check(ok, "TICK_DIV kept");
  axi_read(0x0034, 0x00460000, &ok);
  check(ok, "CONTAIN_MASK reset");
  axi_write(0x0034, 0);
  axi_read(0x0034, 0x00020000, &ok);
  check(ok, "CONTAIN_MASK bit 17");
  axi_read(0x0028, 0x00040004, &ok);
  check(ok, "PACER_CREDITS reset");
  axi_write(0x0028, 0xFFFFFFFFu);
  axi_read(0x0028, 0x00FFF0FF, &ok);
  check(ok, "PACER_CREDITS reserved bits");

  /* Locked commit of a host window onto a secure range is refused */
  axi_write(0x0490, 0x00100001u);
  axi_write(0x0498, 0x001FF000u);
  axi_write(0x0010, 1);
  now += 300;
  axi_read(0x0014, 0x00010004, &ok);
  check(ok, "first commit done");
  axi_write(0x0018, 1);
  axi_write(0x0400, 0x1407);
  axi_write(0x0408, 0x00100000u);
  axi_write(0x0010, 1);
  now += 300;
  axi_read(0x0014, 0x00010006, &ok);
  check(ok, "second commit refused");
  ipn_model_axi_read(now, 0x0800, &data, &mask);
  check(data == 0 && mask == -1, "live window still closed");
  ipn_model_axi_read(now, 0x0040, &data, &mask);
  check((data & 3) == 3 && (mask & 3) == 3, "commit done and refused interrupts");
}

static void test_lookup_window(void) {
  uint32_t in[16];
  uint32_t out[16];
  int n;
  int before;
  int ok;

  start();
  ipn_model_set_features(1, 0, 0);
  before = ipn_model_error_count();

  /* 1 MB lookup-table window on H's BAR4, 8 KB segments, segment 3 valid */
  ipn_model_set_cfg(HOST, now, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2,
                    0xC0000000ll, 0, 2, 1, 0, 0);
  now += 20;
  axi_write(0x0410, 1 | 3u << 1 | 20u << 8);
  axi_write(0x1018, 0x00346001u);
  axi_write(0x101C, 0x2);
  axi_read(0x1018, 0x00346001u, &ok);
  check(ok, "segment word reads back");
  axi_write(0x0010, 1);
  now += 300;
  axi_read(0x0014, 0x00010004, &ok);
  now += 20;

  /* Segment 3 covers 0x6000 to 0x7FFF; the target keeps bits above 13 */
  n = build_mwr(in, 0xC0006010ull, 1, 0xF, 0, HOST_RID, 12, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 4, 0);
  now += 12;
  n = build_piece(out, 0x200346010ull, 1, 0, 1, 0xF, 0, SECURE_RID, 12);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "segment translation");
  release_posted(HOST, 1);

  /* Segment 4 is invalid: outside the window */
  n = build_mwr(in, 0xC0008010ull, 1, 0xF, 0, HOST_RID, 13, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 4, 0);
  now += 12;
  {
    uint32_t header[4] = {in[0], in[1], in[2], 0};

    check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_OK, "invalid segment is UR");
  }
  release_posted(HOST, 1);
  now += 100;
  check(ipn_model_final_check(now) == before, "lookup-table test ends clean");
}

static void test_one_way(void) {
  uint32_t in[16];
  uint32_t out[16];
  uint32_t header[4];
  int n;
  int before;

  start();
  axi_write(0x0480, 1);
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* H sends: its reads get CA by rule 5, its writes pass */
  n = build_mrd(in, HOST_BAR2 + 0x40, 1, 0xF, 0, 0x0300, 0x41);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 4, 4, 0x0300, 0x41, 0x40, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "sender read answered CA");
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 15, header) == IPN_MODEL_OK, "CA reported");
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  n = build_mwr(in, HOST_BAR2 + 0x80, 1, 0xF, 0, HOST_RID, 14, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12300080ull, 1, 0, 1, 0xF, 0, SECURE_RID, 14);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "sender write passes");
  release_posted(HOST, 1);

  /* S receives: its writes are dropped by rule 7 and nothing reaches H */
  n = build_mwr(in, SECURE_BAR2 + 0x80, 1, 0xF, 0, SECURE_RID, 15, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x00500080ull, 1, 0, 1, 0xF, 0, HOST_RID, 15);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "receiver write reaching the sender is found");
  release_posted(SECURE, 1);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "one-way test counts one error");
}

/* One-way mode, host sending. The flip shows on irq, so the pacer's ticks are known. */

static void irq_commit(uint32_t mode, long long flip) {
  axi_write(0x0044, 1);
  axi_write(0x0040, 1);
  axi_write(0x0480, mode);
  axi_write(0x0010, 1);
  now = flip + 1;
  ipn_model_irq(now, 1);
  now++;
  axi_write(0x0040, 1);
  ipn_model_irq(now, 0);
  now++;
}

/* One-DW host write number k, arriving in cycle at and leaving port S in cycle out */
static void host_write(int k, long long at) {
  uint32_t in[8];
  int n = build_mwr(in, HOST_BAR2 + 0x100 + 4 * (uint64_t)k, 1, 0xF, 0, HOST_RID, 40 + k, 0, 0);

  ipn_model_rx_tlp(HOST, at, at, in, n, 2, 0);
}

static int host_write_leaves(int k, long long out_at) {
  uint32_t out[8];
  int n = build_piece(out, 0x12300100ull + 4 * (uint64_t)k, 1, 0, 1, 0xF, 0, SECURE_RID, 40 + k);

  return ipn_model_tx_tlp(SECURE, out_at, out_at, out, n, 0);
}

/* Pacer of 2 headers and 2 data credits every 10 cycles, counted from cycle 1001, the first
 * cycle of the new set after the flip in cycle 1000. Six one-DW writes come in cycles 1002 to
 * 1013. fault selects a planted error. */
static int pacer_run(int fault) {
  static const long long arrival[6] = {1002, 1004, 1006, 1008, 1011, 1013};
  int before;
  int k;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  axi_write(0x0028, 2 | (2 << 12));
  axi_write(0x002C, 10);
  now = 900;
  irq_commit(1, 1000);
  before = ipn_model_error_count();
  for (k = 0; k < 6; k++) {
    now = arrival[k];
    host_write(k, now);
  }
  for (k = 0; k < 6; k++) host_write_leaves(k, 1016 + 2 * k);
  switch (fault) {
  case 0:
    ipn_model_rx_release(HOST, 1011, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1021, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1031, 2, 2, 0, 0);
    break;
  case 1:
    /* A record's own release between ticks */
    ipn_model_rx_release(HOST, 1011, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1018, 1, 1, 0, 0);
    ipn_model_rx_release(HOST, 1021, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1031, 1, 1, 0, 0);
    break;
  case 2:
    /* Above the cap */
    ipn_model_rx_release(HOST, 1011, 3, 2, 0, 0);
    ipn_model_rx_release(HOST, 1021, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1031, 1, 2, 0, 0);
    break;
  case 3:
    /* The owed credits stop draining */
    ipn_model_rx_release(HOST, 1011, 2, 2, 0, 0);
    break;
  case 4:
    /* First tick one cycle late */
    ipn_model_rx_release(HOST, 1012, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1022, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1032, 2, 2, 0, 0);
    break;
  default:
    /* More than the sender was ever owed */
    ipn_model_rx_release(HOST, 1011, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1021, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1031, 2, 2, 0, 0);
    ipn_model_rx_release(HOST, 1041, 1, 0, 0, 0);
    break;
  }
  now = 1400;
  return ipn_model_final_check(now) - before;
}

static void test_pacer(void) {
  check(pacer_run(0) == 0, "pacer releases at the rate and the cap");
  check(pacer_run(1) > 0, "release between pacer ticks found");
  check(pacer_run(2) > 0, "release above PACER_CREDITS found");
  check(pacer_run(3) > 0, "owed credits not drained found");
  check(pacer_run(4) > 0, "ticks off the interval found");
  check(pacer_run(5) > 0, "release beyond the owed count found");
}

/* Four writes in the mode with a pacer that has not ticked yet, two of them still queued at
 * the flip out of the mode in cycle 1250. From fault 4 on the last one is still queued when
 * port S resets in cycles 1400 to 1419, and H sends a 32-DW write in cycles 1403 to 1407 that
 * rule 6 refuses. The reset releases both at once, the second before its end beat. */
static int exit_run(int fault) {
  uint32_t in[80];
  int before;
  int n;
  int k;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  axi_write(0x002C, 30000);
  now = 900;
  irq_commit(1, 1000);
  before = ipn_model_error_count();
  for (k = 0; k < 4; k++) host_write(k, 1002 + 2 * k);
  now = 1030;
  host_write_leaves(0, 1030);
  host_write_leaves(1, 1032);
  now = 1200;
  if (fault == 1) ipn_model_rx_release(HOST, 1220, 1, 1, 0, 0);
  irq_commit(0, 1250);
  ipn_model_rx_release(HOST, 1252, fault == 2 ? 4 : 2, fault == 2 ? 4 : 2, 0, 0);
  now = 1300;
  host_write_leaves(2, 1300);
  if (fault != 3) ipn_model_rx_release(HOST, 1302, 1, 1, 0, 0);
  if (fault >= 4) {
    for (now = 1400; now <= 1419; now++) {
      ipn_model_port_reset(SECURE, now);
      if (now == 1402) ipn_model_rx_release(HOST, now, 1, 1, 0, 0);
      if (now == 1405) ipn_model_rx_release(HOST, now, fault == 5 ? 2 : 1, fault == 5 ? 16 : 8,
                                            0, 0);
      if (now == 1407) {
        n = build_mwr(in, HOST_BAR2 + 0x200, 32, 0xF, 0xF, HOST_RID, 60, 0, 0);
        ipn_model_rx_tlp(HOST, 1403, now, in, n, 2, 0);
      }
    }
    set_port(SECURE, 0, 1, now);
    now = 1600;
    return ipn_model_final_check(now) - before;
  }
  host_write_leaves(3, 1310);
  if (fault != 3) ipn_model_rx_release(HOST, 1312, 1, 1, 0, 0);
  else ipn_model_rx_release(HOST, 1400, 2, 2, 0, 0);
  now = 1600;
  return ipn_model_final_check(now) - before;
}

static void test_exit(void) {
  check(exit_run(0) == 0, "owed credits released after the flip out of the mode");
  check(exit_run(1) > 0, "release while the leaving commit runs found");
  check(exit_run(2) > 0, "credits of queued records released at the flip found");
  check(exit_run(3) > 0, "a record's credits released late found");
  check(exit_run(4) == 0, "a port S reset releases a refused write before its end beat");
  check(exit_run(5) > 0, "a port S reset releasing more than it discarded found");
}

/* The receiver stalls: writes beyond the room may be dropped, and the drops count on it */
static void test_overflow_drops(void) {
  int before;
  int k;
  int dropped = 0;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  axi_write(0x0028, 64 | (1024 << 12));
  axi_write(0x002C, 1);
  now = 900;
  irq_commit(1, 1000);
  before = ipn_model_error_count();
  for (k = 0; k < 60; k++) {
    host_write(k, 1002 + 2 * k);
    ipn_model_rx_release(HOST, 1002 + 2 * k, 1, 1, 0, 0);
  }
  now = 1200;
  check(host_write_leaves(0, now) == IPN_MODEL_OK, "first write leaves");
  for (k = 1; k < 60; k++) {
    if (k >= 50 && k % 3 == 0) {
      dropped++;
      continue;
    }
    now += 2;
    check(host_write_leaves(k, now) == IPN_MODEL_OK, "write in order after drops");
  }
  now += 100;
  ipn_model_settle(now);
  now += 60;
  check(accepts(0x02AC, (uint32_t)dropped), "OVERFLOW_DROP of the receiver counts the drops");
  check(!accepts(0x02AC, (uint32_t)dropped + 1), "OVERFLOW_DROP above the drops found");
  check(accepts(0x022C, 0) && accepts(0x0228, 0), "sender counts no drop and no overflow");
  check(accepts(0x0204, (uint32_t)(60 - dropped)), "FWD_POSTED counts the forwarded writes");
  now += 20;
  check(ipn_model_final_check(now) == before, "overflow drops end clean");

  /* A drop before the queue can be full is an error */
  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  now = 900;
  irq_commit(1, 1000);
  before = ipn_model_error_count();
  for (k = 0; k < 10; k++) host_write(k, 1002 + 2 * k);
  now = 1200;
  host_write_leaves(0, now);
  check(host_write_leaves(2, now + 2) == IPN_MODEL_MISMATCH, "drop with room found");
}

/* A write of the receiver still queued toward the sender when the mode goes live */
static void test_entry_drain(void) {
  uint32_t in[8];
  uint32_t out[8];
  int n;
  int before;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  now = 900;
  before = ipn_model_error_count();
  n = build_mwr(in, SECURE_BAR2 + 0x80, 1, 0xF, 0, SECURE_RID, 15, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now, in, n, 2, 0);
  now += 40;
  irq_commit(1, 1000);
  n = build_piece(out, 0x00500080ull, 1, 0, 1, 0xF, 0, HOST_RID, 15);
  ipn_model_tx_tlp(HOST, 1010, 1010, out, n, 0);
  ipn_model_rx_release(SECURE, 1012, 1, 1, 0, 0);
  now = 1200;
  check(ipn_model_final_check(now) > before, "receiver write left after the flip found");

  /* The receiver's BAR0 write that reaches a scratchpad with its second DW is dropped by rule
   * 2 before the size rule, with no error request */
  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  now = 900;
  irq_commit(1, 1000);
  before = ipn_model_error_count();
  n = build_mwr(in, SECURE_BAR0 + 0xFC, 2, 0xF, 0xF, SECURE_RID, 16, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now, in, n, 1, 0);
  ipn_model_rx_release(SECURE, now + 10, 1, 1, 0, 0);
  now += 60;
  check(accepts(0x028C, 1) && accepts(0x0290, 0), "rule 2 counted in DROP_POSTED, not UR");
  now += 20;
  check(ipn_model_final_check(now) == before, "rule 2 write ends clean");
}

static void test_poisoned_request(void) {
  uint32_t in[16];
  uint32_t out[16];
  uint32_t header[4];
  int n;
  int before;
  int ok;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  /* A poisoned write is dropped and reported */
  n = build_mwr(in, HOST_BAR2 + 0x80, 2, 0xF, 0xF, HOST_RID, 16, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 1);
  now += 10;
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 12, header) == IPN_MODEL_OK, "poisoned write reported");
  release_posted(HOST, 2);

  /* A poisoned IO write is answered UR with Byte Count 4 */
  in[0] = 0x42004001u;
  in[1] = (0x0300u << 16) | (0x42u << 8) | 0xF;
  in[2] = 0x00001000u;
  in[3] = 0x12345678u;
  ipn_model_rx_tlp(HOST, now, now, in, 4, 0, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 4, 0x0300, 0x42, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "poisoned IO write UR");
  memcpy(header, in, 3 * sizeof(uint32_t));
  check(ipn_model_err_req(HOST, now, 12, header) == IPN_MODEL_OK, "reported as poisoned");
  ipn_model_rx_release(HOST, now, 0, 0, 1, 1);
  now += 60;
  axi_read(0x021C, 2, &ok);
  check(ok, "POISONED counter");
  now += 100;
  check(ipn_model_final_check(now) == before, "poison test ends clean");
}


/* Read path */

static void start_reads(int host_mps, int secure_mrrs) {
  ipn_model_init(1, 1, 1);
  ipn_model_set_features(0, 0, 1);
  now = 10;
  ipn_model_global_reset(now);
  now++;
  ipn_model_set_cfg(HOST, now, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2, 0, host_mps,
                    2, 1, 0, 0);
  ipn_model_set_cfg(SECURE, now, 0x02, 0x02, (long long)SECURE_BAR0, (long long)SECURE_BAR2, 0, 1,
                    secure_mrrs, 1, 0, 0);
  now += 20;
  open_windows(0x50000000ull, 0x40000000ull, 3);
}

static uint32_t memory_word(uint64_t addr) {
  return (uint32_t)(addr * 0x9E3779B1u) ^ 0xA5A50000u;
}

/* MRd piece as the bridge issues it on S for a read from H */
static int piece_mrd(uint32_t *dw, uint64_t addr, int len, int first_be, int last_be, int tag) {
  return build_mrd(dw, addr, len, first_be, last_be, SECURE_RID, tag);
}

/* Completion from S's memory for DWs [from, from + len) of a piece at addr */
static int memory_cpl(uint32_t *dw, uint64_t addr, int from, int len, int byte_count, int lower,
                      int tag) {
  uint32_t data[64];
  int i;

  for (i = 0; i < len; i++) data[i] = memory_word(addr + 4ull * (uint64_t)(from + i));
  return build_cpl(dw, 0x0777, 0, byte_count, SECURE_RID, tag, lower, data, len);
}

static int returned_cpl(uint32_t *dw, uint64_t target, int from, int len, int byte_count, int lower,
                        int rid, int tag) {
  uint32_t data[64];
  int i;

  for (i = 0; i < len; i++) data[i] = memory_word(target + 4ull * (uint64_t)(from + i));
  return build_cpl(dw, HOST_RID, 0, byte_count, rid, tag, lower, data, len);
}

static void test_read_forward(void) {
  uint32_t in[8];
  uint32_t out[80];
  int n;
  int before;
  int piece;

  /* 512 bytes from H at window offset 0x1000, MRRS 128 on S: four pieces */
  start_reads(0, 0);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x1000, 128, 0xF, 0xF, 0x0300, 0x21);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  for (piece = 0; piece < 4; piece++) {
    n = piece_mrd(out, 0x50001000ull + 128ull * (uint64_t)piece, 32, 0xF, 0xF, 10 + piece);
    check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "read piece issued");
    now += 2;
  }
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);

  /* Each piece answered in two 64-byte completions, the last piece first */
  for (piece = 3; piece >= 0; piece--) {
    uint64_t addr = 0x50001000ull + 128ull * (uint64_t)piece;

    n = memory_cpl(out, addr, 0, 16, 128, (int)(addr & 0x7F), 10 + piece);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    now += 3;
    n = memory_cpl(out, addr, 16, 16, 64, (int)((addr + 64) & 0x7F), 10 + piece);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    now += 3;
  }

  /* A completion split at 64 bytes is refused, then 128-byte completions are taken */
  n = returned_cpl(out, 0x50001000ull, 0, 16, 512, 0, 0x0300, 0x21);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH, "64-byte return refused");
  check(ipn_model_error_count() > before, "64-byte return counted");
  start_reads(0, 0);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x1000, 64, 0xE, 0x7, 0x0300, 0x22);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  for (piece = 0; piece < 2; piece++) {
    n = piece_mrd(out, 0x50001000ull + 128ull * (uint64_t)piece, 32, piece ? 0xF : 0xE,
                  piece ? 0x7 : 0xF, 7 + piece);
    check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "piece with byte enables");
    now += 2;
  }
  n = memory_cpl(out, 0x50001000ull, 0, 32, 127, 1, 7);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 3;
  n = memory_cpl(out, 0x50001080ull, 0, 32, 127, 0, 8);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 3;
  n = returned_cpl(out, 0x50001000ull, 0, 32, 254, 1, 0x0300, 0x22);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "first 128 bytes returned");
  now += 2;
  n = returned_cpl(out, 0x50001000ull, 32, 32, 127, 0, 0x0300, 0x22);
  out[3 + 5] ^= 1;
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH, "wrong data refused");
  now += 50;
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  check(ipn_model_error_count() == before + 1, "one error for the wrong data");
}

static void test_read_stamp(void) {
  uint32_t in[80];
  uint32_t out[80];
  int n;
  int before;

  /* A write from H toward S, then a read: the piece may not pass the write */
  start_reads(1, 2);
  before = ipn_model_error_count();
  n = build_mwr(in, HOST_BAR2 + 0x200, 4, 0xF, 0xF, 0x0300, 5, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 1, in, n, 2, 0);
  now += 4;
  n = build_mrd(in, HOST_BAR2 + 0x400, 1, 0xF, 0, 0x0300, 0x30);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50000400ull, 1, 0xF, 0, 3);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH, "piece passing a write");
  check(ipn_model_error_count() > before, "stamp error counted");
}

static void test_read_orphan(void) {
  uint32_t in[8];
  uint32_t out[80];
  uint32_t header[4];
  int n;
  int before;

  /* 256 bytes at MRRS 128: UR on the first piece, the second piece's data is discarded */
  start_reads(1, 0);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x2000, 64, 0xF, 0xF, 0x0300, 0x40);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50002000ull, 32, 0xF, 0xF, 1);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  now += 2;
  n = piece_mrd(out, 0x50002080ull, 32, 0xF, 0xF, 2);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  now += 10;
  n = build_cpl(out, 0x0777, 1, 128, SECURE_RID, 1, 0, NULL, 0);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 5;
  n = memory_cpl(out, 0x50002080ull, 0, 32, 128, 0, 2);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 256, 0x0300, 0x40, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "UR passed on");
  now += 60;
  axi_read(0x0220 + 0x80, 0, &n);
  check(n, "no unexpected completion on S");
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  check(ipn_model_final_check(now) == before, "orphan test ends clean");

  /* A duplicate completion for a finished piece is unexpected */
  start_reads(1, 2);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x3000, 1, 0x3, 0, 0x0300, 0x41);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50003000ull, 1, 0x3, 0, 9);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  now += 10;
  n = memory_cpl(out, 0x50003000ull, 0, 1, 2, 0, 9);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 3;
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  memcpy(header, out, 3 * sizeof(uint32_t));
  header[3] = 0;
  now += 10;
  check(ipn_model_err_req(SECURE, now, 16, header) == IPN_MODEL_OK, "duplicate reported unexpected");
  n = returned_cpl(out, 0x50003000ull, 0, 1, 2, 0, 0x0300, 0x41);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "one DW returned");
  now += 60;
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  check(ipn_model_final_check(now) == before, "duplicate test ends clean");
}

static void test_read_timeout(void) {
  uint32_t in[8];
  uint32_t out[80];
  uint32_t header[4];
  int n;
  int before;

  /* 50 us at one cycle per microsecond: the piece times out 49 to 50 cycles after issue */
  start_reads(1, 2);
  axi_write(0x0024, 1);
  axi_write(0x0020, 50);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x4000, 2, 0xF, 0x1, 0x0300, 0x50);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50004000ull, 2, 0xF, 0x1, 77);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  memcpy(header, out, 3 * sizeof(uint32_t));
  header[3] = 0;
  now += 700;
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  check(ipn_model_err_req(SECURE, now, 14, header) == IPN_MODEL_OK, "timeout reported on S");
  n = build_cpl(out, HOST_RID, 4, 5, 0x0300, 0x50, 0, NULL, 0);
  out[3] = 0;
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "CA to the requester");
  check(ipn_model_err_req(HOST, now, 15, out) == IPN_MODEL_OK, "CA reported on H");
  now += 5;
  n = memory_cpl(out, 0x50004000ull, 0, 2, 5, 0, 77);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  memcpy(header, out, 3 * sizeof(uint32_t));
  now += 10;
  check(ipn_model_err_req(SECURE, now, 16, header) == IPN_MODEL_OK, "stale completion unexpected");
  now += 60;
  axi_read(0x0224 + 0x80, 1, &n);
  check(n, "CPL_TIMEOUT counted on S");
  axi_read(0x0214, 1, &n);
  check(n, "CA counted on H");
  check(ipn_model_final_check(now) == before, "timeout test ends clean");
}



static void test_read_limits(void) {
  uint32_t dw[8];
  int n;
  int i;
  int refused = 0;

  /* 130 one-DW reads: the 129th live piece and a reused live tag are refused */
  start_reads(1, 2);
  for (i = 0; i < 130; i++) {
    n = build_mrd(dw, HOST_BAR2 + 0x100ull * (uint64_t)i, 1, 0xF, 0, 0x0300, i);
    ipn_model_rx_tlp(HOST, now, now, dw, n, 2, 0);
    now++;
  }
  now += 20;
  n = piece_mrd(dw, 0x50000000ull, 1, 0xF, 0, 0);
  check(ipn_model_tx_tlp(SECURE, now, now, dw, n, 0) == IPN_MODEL_OK, "first piece");
  now++;
  n = piece_mrd(dw, 0x50000100ull, 1, 0xF, 0, 0);
  check(ipn_model_tx_tlp(SECURE, now, now, dw, n, 0) == IPN_MODEL_MISMATCH, "live tag reused");
  now++;
  for (i = 2; i < 130; i++) {
    n = piece_mrd(dw, 0x50000000ull + 0x100ull * (uint64_t)i, 1, 0xF, 0, i);
    refused += ipn_model_tx_tlp(SECURE, now, now, dw, n, 0) == IPN_MODEL_MISMATCH;
    now++;
  }
  check(refused == 1, "only the 129th live piece refused");

  /* Pieces of one read out of order */
  start_reads(1, 0);
  n = build_mrd(dw, HOST_BAR2 + 0x800, 64, 0xF, 0xF, 0x0300, 1);
  ipn_model_rx_tlp(HOST, now, now, dw, n, 2, 0);
  now += 20;
  n = piece_mrd(dw, 0x50000880ull, 32, 0xF, 0xF, 4);
  check(ipn_model_tx_tlp(SECURE, now, now, dw, n, 0) == IPN_MODEL_MISMATCH, "second piece first");
}

/* A bridge that follows the rules, run against the model: random reads both ways, split at
 * MRRS, answered with data in 64-byte pieces, UR, CA, poison or not at all. The model must
 * accept every TLP and error request and end with no error. */

typedef struct {
  int port;
  uint64_t addr;
  uint64_t target;
  int len;
  int first_be;
  int last_be;
  int rid;
  int tag;
  int pieces;
  int piece_first[32];
  int piece_len[32];
  int piece_tag[32];
  int piece_fate[32];
  uint32_t piece_header[32][4];
  int fail;
  int fail_status;
  unsigned char poison[1024];
} emu_read_t;

enum { FATE_DATA, FATE_UR, FATE_CA, FATE_SILENT, FATE_POISON };

static unsigned emu_seed = 12345;

static unsigned emu_rand(unsigned range) {
  emu_seed = emu_seed * 1103515245u + 12345u;
  return (emu_seed >> 8) % range;
}

static int emu_bytes(const emu_read_t *read, int from) {
  int trailing = 0;

  if (read->len == 1) {
    int first = 0;
    int last = 3;

    if (!read->first_be) return 1;
    while (!(read->first_be & (1 << first))) first++;
    while (!(read->first_be & (1 << last))) last--;
    return last - first + 1;
  }
  while (trailing < 4 && !(read->last_be & (8 >> trailing))) trailing++;
  if (from == 0) {
    int lead = 0;

    while (!(read->first_be & (1 << lead))) lead++;
    return 4 * read->len - lead - trailing;
  }
  return 4 * (read->len - from) - trailing;
}

static int emu_lower(const emu_read_t *read, uint64_t base, int dw) {
  int lead = 0;

  if (dw == 0 && read->first_be)
    while (!(read->first_be & (1 << lead))) lead++;
  return (int)((base + 4ull * (uint64_t)dw + (dw == 0 ? (uint64_t)lead : 0)) & 0x7F);
}

/* Byte count of a piece from DW from, as the completer counts it from the piece's header */
static int emu_piece_bytes(const emu_read_t *read, int piece, int from) {
  int first_be = (int)(read->piece_header[piece][1] & 0xF);
  int last_be = (int)((read->piece_header[piece][1] >> 4) & 0xF);
  int len = read->piece_len[piece];
  int lead = 0;
  int trailing = 0;

  if (len == 1) {
    int last = 3;

    if (!first_be) return 1;
    while (!(first_be & (1 << lead))) lead++;
    while (!(first_be & (1 << last))) last--;
    return last - lead + 1;
  }
  while (!(first_be & (1 << lead))) lead++;
  while (!(last_be & (8 >> trailing))) trailing++;
  return 4 * (len - from) - (from == 0 ? lead : 0) - trailing;
}

/* Lower address of a piece's completion from DW from */
static int emu_piece_lower(const emu_read_t *read, int piece, int from) {
  int first_be = (int)(read->piece_header[piece][1] & 0xF);
  uint64_t byte = read->target + 4ull * (uint64_t)(read->piece_first[piece] + from);
  int lead = 0;

  if (from == 0 && first_be)
    while (!(first_be & (1 << lead))) lead++;
  return (int)((byte + (uint64_t)lead) & 0x7F);
}

static void emu_round(int reads_per_port, int host_mps, int secure_mrrs, int fault_percent) {
  static emu_read_t reads[2][24];
  uint32_t dw[1100];
  uint32_t header[4];
  int n;
  int p;
  int r;
  int k;
  int before;
  int next_tag[2] = {3, 3};
  int mrrs_bytes = 128 << secure_mrrs;

  start_reads(host_mps, secure_mrrs);
  ipn_model_set_cfg(HOST, now, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2, 0, host_mps,
                    secure_mrrs, 1, 0, 0);
  axi_write(0x0024, 20);
  axi_write(0x0020, 50);
  now += 20;
  before = ipn_model_error_count();

  /* Requests */
  for (r = 0; r < reads_per_port; r++)
    for (p = 0; p < 2; p++) {
      emu_read_t *read = &reads[p][r];
      int room;

      memset(read, 0, sizeof(*read));
      read->port = p;
      read->addr = (p ? SECURE_BAR2 : HOST_BAR2) + 0x1000ull * (uint64_t)r + 4ull * emu_rand(64);
      read->target = (p ? 0x40000000ull : 0x50000000ull) + (read->addr & 0xFFFFF);
      room = (int)((4096 - (read->addr & 0xFFF)) / 4);
      read->len = 1 + (int)emu_rand((unsigned)(room < 300 ? room : 300));
      read->first_be = read->len == 1 ? (int)emu_rand(16) : 1 + (int)emu_rand(15);
      read->last_be = read->len == 1 ? 0 : 1 + (int)emu_rand(15);
      read->rid = p ? 0x0B20 : 0x0A10;
      read->tag = r;
      read->fail = -1;
      n = build_mrd(dw, read->addr, read->len, read->first_be, read->last_be, read->rid, read->tag);
      ipn_model_rx_tlp(p, now, now, dw, n, 2, 0);
      now += 2;
    }
  now += 20;

  /* Pieces, in request order on each port, every tag fresh */
  for (r = 0; r < reads_per_port; r++)
    for (p = 0; p < 2; p++) {
      emu_read_t *read = &reads[p][r];
      int cut = mrrs_bytes;
      int dw_at = 0;

      while (dw_at < read->len) {
        uint64_t addr = read->target + 4ull * (uint64_t)dw_at;
        int room = (int)(((uint64_t)cut - addr % (uint64_t)cut) / 4);
        int len = read->len - dw_at < room ? read->len - dw_at : room;
        int piece = read->pieces++;
        int first_be = dw_at == 0 ? read->first_be : (dw_at == read->len - 1 ? read->last_be : 0xF);
        int last_be = len == 1 ? 0 : (dw_at + len == read->len ? read->last_be : 0xF);
        int hdr = addr >> 32 ? 4 : 3;
        unsigned roll = emu_rand(100);

        read->piece_first[piece] = dw_at;
        read->piece_len[piece] = len;
        read->piece_tag[piece] = next_tag[1 - p]++;
        read->piece_fate[piece] = roll < (unsigned)fault_percent / 4 ? FATE_UR
                                  : roll < (unsigned)fault_percent / 2 ? FATE_CA
                                  : roll < (unsigned)fault_percent * 3 / 4 ? FATE_SILENT
                                  : roll < (unsigned)fault_percent ? FATE_POISON
                                                                   : FATE_DATA;
        dw[0] = ((uint32_t)(hdr == 4 ? 1 : 0) << 29) | (uint32_t)(len & 0x3FF);
        dw[1] = ((uint32_t)(p ? HOST_RID : SECURE_RID) << 16) |
                ((uint32_t)read->piece_tag[piece] << 8) | ((uint32_t)last_be << 4) | (uint32_t)first_be;
        if (hdr == 4) {
          dw[2] = (uint32_t)(addr >> 32);
          dw[3] = (uint32_t)addr;
        } else {
          dw[2] = (uint32_t)addr;
          dw[3] = 0;
        }
        memcpy(read->piece_header[piece], dw, sizeof(read->piece_header[piece]));
        check(ipn_model_tx_tlp(1 - p, now, now, dw, hdr, 0) == IPN_MODEL_OK, "emulated piece taken");
        now++;
        dw_at += len;
      }
      ipn_model_rx_release(p, now, 0, 0, 1, 0);
    }
  now += 10;

  /* Completions, each piece in 64-byte steps */
  for (r = 0; r < reads_per_port; r++)
    for (p = 0; p < 2; p++) {
      emu_read_t *read = &reads[p][r];

      for (k = 0; k < read->pieces; k++) {
        int fate = read->piece_fate[k];
        int from = 0;
        uint64_t base = read->target;

        if (fate == FATE_SILENT) {
          if (read->fail < 0) {
            read->fail = k;
            read->fail_status = 4;
          }
          continue;
        }
        if (fate == FATE_UR || fate == FATE_CA) {
          n = build_cpl(dw, 0x0777, fate == FATE_UR ? 1 : 4, emu_piece_bytes(read, k, 0),
                        p ? HOST_RID : SECURE_RID, read->piece_tag[k], emu_piece_lower(read, k, 0),
                        NULL, 0);
          ipn_model_rx_tlp(1 - p, now, now, dw, n, 0, 0);
          now += 2;
          if (read->fail < 0) {
            read->fail = k;
            read->fail_status = fate == FATE_UR ? 1 : 4;
          }
          continue;
        }
        while (from < read->piece_len[k]) {
          int dw_index = read->piece_first[k] + from;
          uint64_t addr = base + 4ull * (uint64_t)dw_index;
          int take = (int)((64 - addr % 64) / 4);
          int i;
          int poisoned = fate == FATE_POISON && from == 0;
          uint32_t data[16];

          if (take > read->piece_len[k] - from) take = read->piece_len[k] - from;
          for (i = 0; i < take; i++) data[i] = memory_word(addr + 4ull * (uint64_t)i);
          n = build_cpl(dw, 0x0777, 0, emu_piece_bytes(read, k, from) & 0xFFF,
                        p ? HOST_RID : SECURE_RID, read->piece_tag[k], emu_piece_lower(read, k, from),
                        data, take);
          ipn_model_rx_tlp(1 - p, now, now, dw, n, 0, poisoned);
          if (poisoned && (read->fail < 0 || k < read->fail || read->piece_fate[read->fail] == FATE_SILENT)) {
            memcpy(header, dw, 3 * sizeof(uint32_t));
            header[3] = 0;
            check(ipn_model_err_req(1 - p, now + 3, 12, header) == IPN_MODEL_OK,
                  "emulated poison reported");
            for (i = 0; i < take; i++) read->poison[dw_index + i] = 1;
          }
          now += 1 + (int)emu_rand(3);
          from += take;
        }
      }
    }

  /* Timeouts of the silent pieces */
  now += 1700;
  for (r = 0; r < reads_per_port; r++)
    for (p = 0; p < 2; p++)
      for (k = 0; k < reads[p][r].pieces; k++)
        if (reads[p][r].piece_fate[k] == FATE_SILENT)
          check(ipn_model_err_req(1 - p, now, 14, reads[p][r].piece_header[k]) == IPN_MODEL_OK,
                "emulated timeout reported");

  /* Returns, in request order, 128-byte steps up to the requester's MPS */
  for (r = 0; r < reads_per_port; r++)
    for (p = 0; p < 2; p++) {
      emu_read_t *read = &reads[p][r];
      int mps = p ? 256 : (host_mps ? 256 : 128);
      int stop = read->fail < 0 ? read->len : read->piece_first[read->fail];
      int dw_at = 0;
      int completer = p ? SECURE_RID : HOST_RID;

      while (dw_at < stop) {
        uint64_t addr = read->addr + 4ull * (uint64_t)dw_at;
        int take = (int)((128 - addr % 128) / 4);
        int i;
        int poisoned = 0;
        uint32_t data[64];

        while (take + 32 <= mps / 4 && dw_at + take < stop) take += 32;
        if (take > mps / 4) take = mps / 4;
        if (take > stop - dw_at) take = stop - dw_at;
        for (i = 0; i < take; i++) {
          data[i] = memory_word(read->target + 4ull * (uint64_t)(dw_at + i));
          poisoned |= read->poison[dw_at + i];
        }
        n = build_cpl(dw, completer, 0, emu_bytes(read, dw_at) & 0xFFF, read->rid, read->tag,
                      emu_lower(read, read->addr, dw_at), data, take);
        check(ipn_model_tx_tlp(p, now, now, dw, n, poisoned) == IPN_MODEL_OK, "emulated return taken");
        now++;
        dw_at += take;
      }
      if (read->fail >= 0) {
        n = build_cpl(dw, completer, read->fail_status, emu_bytes(read, stop) & 0xFFF, read->rid,
                      read->tag, emu_lower(read, read->addr, stop), NULL, 0);
        dw[3] = 0;
        check(ipn_model_tx_tlp(p, now, now, dw, n, 0) == IPN_MODEL_OK, "emulated status taken");
        if (read->piece_fate[read->fail] == FATE_SILENT)
          check(ipn_model_err_req(p, now, 15, dw) == IPN_MODEL_OK, "emulated CA reported");
        now++;
      }
    }
  now += 100;
  check(ipn_model_final_check(now) == before, "emulated round ends clean");
}

static void test_read_emulated(void) {
  emu_round(6, 0, 0, 0);
  emu_round(6, 1, 2, 0);
  emu_round(10, 0, 0, 40);
  emu_round(10, 1, 1, 60);
  emu_round(4, 1, 5, 30);
}

/* Audit records of a commit, a malformed write and the containment it enters: accepted in any
 * order of sources, a wrong field refused, and an empty log with a record unread refused */
static void test_audit_log(void) {
  uint32_t in[80];
  uint32_t record[5];
  uint32_t entry[5] = {0, 0, 0, 0, 9u | 18u << 4};
  uint32_t commit[5] = {0, 0, 0, 0, 1u << 10};
  int errors;
  int n;
  int ok;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  n = build_mwr(in, HOST_BAR2 + 0x40, 64, 0xF, 0xF, HOST_RID, 9, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 200;
  record[0] = in[0];
  record[1] = in[1];
  record[2] = in[2];
  record[3] = 0;
  record[4] = 1u | 18u << 4 | 1u << 10 | 1u << 11;

  errors = ipn_model_error_count();
  record[4] ^= 1u << 10;
  check(ipn_model_audit_record(now, record) == IPN_MODEL_MISMATCH, "audit: wrong epoch refused");
  record[4] ^= 1u << 10;
  check(ipn_model_audit_record(now, entry) == IPN_MODEL_OK, "audit: containment entry");
  check(ipn_model_audit_record(now, record) == IPN_MODEL_OK, "audit: malformed write");
  check(ipn_model_audit_record(now, commit) == IPN_MODEL_OK, "audit: commit record");
  check(ipn_model_audit_record(now, commit) == IPN_MODEL_MISMATCH, "audit: second commit refused");
  check(ipn_model_error_count() == errors + 2, "audit: two refusals counted");
  axi_read(0x0050, 0, &ok);
  check(ipn_model_error_count() == errors + 2, "audit: empty log after every record");

  /* A record that never shows */
  n = build_mwr(in, HOST_BAR2 + 0x80, 64, 0xF, 0xF, HOST_RID, 10, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 200;
  axi_read(0x0050, 0, &ok);
  check(ipn_model_error_count() == errors + 3, "audit: missing record found");
  n = build_mwr(in, HOST_BAR2 + 0xC0, 64, 0xF, 0xF, HOST_RID, 11, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 4, in, n, 2, 0);
  now += 200;
  axi_read(0x0050, 1u << 16, &ok);
  check(ipn_model_error_count() == errors + 3, "audit: a counted drop covers it");
}

int main(void) {
  test_forward_split();
  test_posted_order();
  test_unsupported_read();
  test_bar0_stamp();
  test_malformed_containment();
  test_commit_either_set();
  test_commit_hold();
  test_commit_chain();
  test_mps_change();
  test_bme_discard();
  test_port_reset();
  test_reset_ring();
  test_bme_counting();
  test_split_write_reset();
  test_reset_edge();
  test_credits_counted_once();
  test_credits();
  test_reset_cut();
  test_overflow_credits(65);
  test_overflow_credits(64);
  test_registers();
  test_lookup_window();
  test_one_way();
  test_pacer();
  test_exit();
  test_overflow_drops();
  test_entry_drain();
  test_poisoned_request();
  test_read_forward();
  test_read_stamp();
  test_read_orphan();
  test_read_timeout();
  test_read_emulated();
  test_read_limits();
  test_audit_log();
  printf("%d passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}
