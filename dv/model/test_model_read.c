/* Self-test: read path. Compiled as part of test_model.c. */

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

/* H's read at window offset, given 20 cycles to reach S */
static void host_read(uint64_t offset, int len, int first_be, int last_be, int tag) {
  uint32_t in[8];
  int n = build_mrd(in, HOST_BAR2 + offset, len, first_be, last_be, 0x0300, tag);

  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
}

/* Header of a TLP for an error request */
static void keep_header(uint32_t *header, const uint32_t *tlp) {
  memcpy(header, tlp, 3 * sizeof(uint32_t));
  header[3] = 0;
}

/* The bridge's status to H for a whole 256-byte read, with out left as the header of its error
 * request. Returns the model's verdict. */
static int status_to_host(uint32_t *out, int status, int tag) {
  int n = build_cpl(out, HOST_RID, status, 256, 0x0300, tag, 0, NULL, 0);

  out[3] = 0;
  return ipn_model_tx_tlp(HOST, now, now, out, n, 0);
}

/* A read decided just before a one-cycle reset of S ends with CA before its first piece, so a
 * later read's piece passing it does not show that it was refused */
static void test_read_reset_edge(void) {
  uint32_t in[8];
  uint32_t out[80];
  uint32_t header[4];
  int n;
  int before;

  start_reads(1, 2);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x400, 4, 0xF, 0xF, 0x0300, 0x31);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 6;
  reset_port(SECURE, 1);
  now += 20;
  host_read(0x800, 1, 0xF, 0, 0x32);
  n = piece_mrd(out, 0x50000800ull, 1, 0xF, 0, 3);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK,
        "a later read's piece passes the read the reset ended");
  now += 5;
  n = build_cpl(out, HOST_RID, 4, 16, 0x0300, 0x31, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "CA of the read the reset ended");
  keep_header(header, out);
  now += 2;
  check(ipn_model_err_req(HOST, now, 15, header) == IPN_MODEL_OK, "its Completer Abort reported");
  now += 5;
  n = memory_cpl(out, 0x50000800ull, 0, 1, 4, 0, 3);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 10;
  n = returned_cpl(out, 0x50000800ull, 0, 1, 4, 0, 0x0300, 0x32);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "the later read's data");
  ipn_model_rx_release(HOST, now, 0, 0, 2, 0);
  now += 100;
  check(ipn_model_final_check(now) == before, "read at a reset edge ends clean");
}

static void test_read_bme_prefix(void) {
  uint32_t out[80];
  int n;
  int before;

  /* 256 bytes at MRRS 128: the first piece is out when S's Bus Master Enable falls with the
   * second one due. Its data comes after the end, so the CA covers the whole read. */
  start_reads(1, 0);
  before = ipn_model_error_count();
  host_read(0x5000, 64, 0xF, 0xF, 0x0F);
  n = piece_mrd(out, 0x50005000ull, 32, 0xF, 0xF, 4);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "first piece issued");
  now += 10;
  ipn_model_set_cfg(SECURE, now, 0x02, 0x02, (long long)SECURE_BAR0, (long long)SECURE_BAR2, 0, 1,
                    0, 0, 0, 0);
  now += 20;
  check(status_to_host(out, 4, 0x0F) == IPN_MODEL_OK, "CA for the whole read");
  check(ipn_model_err_req(HOST, now, 15, out) == IPN_MODEL_OK, "CA reported on H");
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 100;
  n = memory_cpl(out, 0x50005000ull, 0, 32, 128, 0, 4);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 60;
  axi_read(0x0214, 1, &n);
  check(n, "CA counted on H");
  axi_read(0x0220 + 0x80, 0, &n);
  check(n, "no unexpected completion on S");
  check(ipn_model_final_check(now) == before, "Bus Master Enable prefix test ends clean");
}

/* A read of 256 bytes from H at window offset 6000h, cut in two pieces at MRRS 128 with proxy
 * tags 1 and 2, and the completer's status on the second piece. Returns the error count from
 * before the read. */
static int ended_read(int tag, int status, uint32_t *first_header) {
  uint32_t out[8];
  int before = ipn_model_error_count();
  int n;
  int piece;

  host_read(0x6000, 64, 0xF, 0xF, tag);
  for (piece = 0; piece < 2; piece++) {
    n = piece_mrd(out, 0x50006000ull + 128ull * (uint64_t)piece, 32, 0xF, 0xF, 1 + piece);
    ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
    if (piece == 0) keep_header(first_header, out);
    now += 2;
  }
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 10;
  n = build_cpl(out, 0x0777, status, 128, SECURE_RID, 2, 0, NULL, 0);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  return before;
}

/* The first piece's data, delay cycles after ended_read, and then its header */
static void late_first_piece(int delay, int poisoned, uint32_t *header) {
  uint32_t out[40];
  int n;

  now += delay;
  n = memory_cpl(out, 0x50006000ull, 0, 32, 128, 0, 1);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, poisoned);
  keep_header(header, out);
  now += 10;
}

/* The completer's status on the second piece ends the read while the first still waits, so the
 * first piece's data, status or timeout that comes later has no part in the outcome */
static void test_read_late_data(void) {
  uint32_t out[80];
  uint32_t header[4];
  int n;
  int before;
  int reported;
  int right;

  /* Data that came after the UR is not returned */
  start_reads(1, 0);
  before = ended_read(0x51, 1, header);
  late_first_piece(100, 0, header);
  n = returned_cpl(out, 0x50006000ull, 0, 32, 256, 0, 0x0300, 0x51);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "data that came after the end refused");
  check(ipn_model_error_count() == before + 1, "one error for the late data");

  /* The UR covers the whole read, and the late poisoned data leaves no report */
  start_reads(1, 0);
  before = ended_read(0x52, 1, header);
  late_first_piece(100, 1, header);
  check(status_to_host(out, 1, 0x52) == IPN_MODEL_OK, "UR for the whole read");
  check(ipn_model_err_req(SECURE, now, 12, header) == IPN_MODEL_MISMATCH,
        "poison of an orphan after the grace refused");
  now += 60;
  check(ipn_model_final_check(now) == before + 1, "one error for the orphan's report");

  /* Poisoned data within 8 cycles of the UR may be reported, or not */
  for (reported = 0; reported < 2; reported++) {
    start_reads(1, 0);
    before = ended_read(0x53, 1, header);
    late_first_piece(4, 1, header);
    if (reported)
      check(ipn_model_err_req(SECURE, now, 12, header) == IPN_MODEL_OK,
            "poison in the grace reported");
    check(status_to_host(out, 1, 0x53) == IPN_MODEL_OK, "UR after poison in the grace");
    now += 60;
    check(ipn_model_final_check(now) == before, "poison in the grace ends clean");
  }

  /* The first piece's own UR, after the CA on the second, is not the outcome */
  for (right = 0; right < 2; right++) {
    start_reads(1, 0);
    before = ended_read(0x54, 4, header);
    now += 20;
    n = build_cpl(out, 0x0777, 1, 128, SECURE_RID, 1, 0, NULL, 0);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    now += 10;
    check(status_to_host(out, right ? 4 : 1, 0x54) == (right ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          right ? "CA of the second piece passed on" : "later UR of the first piece refused");
    now += 60;
    if (right) check(ipn_model_final_check(now) == before, "CA of the second piece ends clean");
  }

  /* A timeout of the first piece, long after the UR, leaves the UR as the outcome */
  for (right = 0; right < 2; right++) {
    start_reads(1, 0);
    axi_write(0x0024, 4);
    axi_write(0x0020, 50);
    before = ended_read(0x55, 1, header);
    now += 1000;
    check(ipn_model_err_req(SECURE, now, 14, header) == IPN_MODEL_OK, "orphan's timeout reported");
    check(status_to_host(out, right ? 1 : 4, 0x55) == (right ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          right ? "UR after the orphan's timeout" : "bridge CA after the orphan's timeout refused");
    now += 60;
    if (right) check(ipn_model_final_check(now) == before, "orphan's timeout ends clean");
  }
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

  /* 130 one-DW reads: the 129th live piece and a reused live tag are refused. Each read's
   * credit comes back as it leaves the queue, so none is beyond the credits. */
  start_reads(1, 2);
  for (i = 0; i < 130; i++) {
    n = build_mrd(dw, HOST_BAR2 + 0x100ull * (uint64_t)i, 1, 0xF, 0, 0x0300, i);
    ipn_model_rx_tlp(HOST, now, now, dw, n, 2, 0);
    ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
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

/* Ten-bit tags. The read's tag returns in all ten bits, and a completion with T9 or T8 set
 * belongs to no piece, whatever its low byte. */
static void test_read_tags(void) {
  static const int seen_tags[3] = {0x0A5, 0x3A5, 0x2A4};
  uint32_t in[8];
  uint32_t out[80];
  uint32_t header[4];
  int n;
  int before;
  int piece;
  int k;

  /* 256 bytes from H with tag 2A5h, two pieces at MRRS 128 with proxy tags A5h and A6h */
  start_reads(1, 0);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x1000, 64, 0xF, 0xF, 0x0300, 0x2A5);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  for (piece = 0; piece < 2; piece++) {
    n = piece_mrd(out, 0x50001000ull + 128ull * (uint64_t)piece, 32, 0xF, 0xF, 0xA5 + piece);
    check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_OK, "piece of a ten-bit read");
    now += 2;
  }
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);

  /* Copies of piece A5h's first completion with tags 1A5h, 2A5h and 3A5h */
  for (k = 1; k < 4; k++) {
    n = memory_cpl(out, 0x50001000ull, 0, 16, 128, 0, 0xA5 | k << 8);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    memcpy(header, out, 3 * sizeof(uint32_t));
    header[3] = 0;
    now += 10;
    check(ipn_model_err_req(SECURE, now, 16, header) == IPN_MODEL_OK,
          "completion with T9 or T8 and a live piece's low byte is unexpected");
  }
  for (piece = 0; piece < 2; piece++) {
    uint64_t addr = 0x50001000ull + 128ull * (uint64_t)piece;

    n = memory_cpl(out, addr, 0, 16, 128, 0, 0xA5 + piece);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    now += 3;
    n = memory_cpl(out, addr, 16, 16, 64, 0x40, 0xA5 + piece);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    now += 3;
  }
  n = returned_cpl(out, 0x50001000ull, 0, 32, 256, 0, 0x0300, 0x2A5);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "first return with tag 2A5h");
  now += 2;
  n = returned_cpl(out, 0x50001000ull, 32, 32, 128, 0, 0x0300, 0x2A5);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "last return with tag 2A5h");
  now += 60;
  check(accepts(0x02A0, 3), "UNEXPECTED_CPL of S counts the three copies");
  check(ipn_model_final_check(now) == before, "ten-bit read ends clean");

  /* Returns with tag 0A5h, 3A5h and 2A4h where 2A5h is due */
  start_reads(1, 2);
  before = ipn_model_error_count();
  for (k = 0; k < 3; k++) {
    uint64_t offset = 0x100ull * (uint64_t)k;

    n = build_mrd(in, HOST_BAR2 + 0x2000 + offset, 1, 0xF, 0, 0x0300, 0x2A5);
    ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
    now += 20;
    n = piece_mrd(out, 0x50002000ull + offset, 1, 0xF, 0, 0x10 + k);
    ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
    ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
    now += 10;
    n = memory_cpl(out, 0x50002000ull + offset, 0, 1, 4, 0, 0x10 + k);
    ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
    now += 10;
    n = returned_cpl(out, 0x50002000ull + offset, 0, 1, 4, 0, 0x0300, seen_tags[k]);
    check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
          "return with the wrong ten-bit tag refused");
    now += 10;
  }
  check(ipn_model_error_count() == before + 3, "one error for each wrong tag");

  /* A return that lost T9 is reported once, and the rest of its read is checked as usual */
  start_reads(1, 2);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x2800, 64, 0xF, 0xF, 0x0300, 0x2A5);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50002800ull, 64, 0xF, 0xF, 0x30);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 10;
  n = memory_cpl(out, 0x50002800ull, 0, 64, 256, 0, 0x30);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 10;
  n = returned_cpl(out, 0x50002800ull, 0, 32, 256, 0, 0x0300, 0x0A5);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH, "return without T9 refused");
  now += 2;
  n = returned_cpl(out, 0x50002800ull, 32, 32, 128, 0, 0x0300, 0x2A5);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "rest of the read still checked");
  now += 60;
  check(ipn_model_final_check(now) == before + 1, "a lost T9 is one error");

  /* A piece the bridge issues with T8 set is refused */
  start_reads(1, 2);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x3000, 1, 0xF, 0, 0x0300, 0x011);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50003000ull, 1, 0xF, 0, 0x105);
  check(ipn_model_tx_tlp(SECURE, now, now, out, n, 0) == IPN_MODEL_MISMATCH, "piece with T8 refused");
  check(ipn_model_error_count() == before + 1, "one error for the piece");

  /* UR passed on for tag 140h, CA of the bridge after a timeout for tag 350h */
  start_reads(1, 2);
  axi_write(0x0024, 1);
  axi_write(0x0020, 50);
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x4000, 1, 0xF, 0, 0x0300, 0x140);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50004000ull, 1, 0xF, 0, 0x21);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 10;
  n = build_cpl(out, 0x0777, 1, 4, SECURE_RID, 0x21, 0, NULL, 0);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 4, 0x0300, 0x040, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH, "UR without T8 refused");
  check(ipn_model_error_count() == before + 1, "one error for the UR without T8");
  before = ipn_model_error_count();
  n = build_mrd(in, HOST_BAR2 + 0x4100, 1, 0xF, 0, 0x0300, 0x140);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50004100ull, 1, 0xF, 0, 0x22);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 10;
  n = build_cpl(out, 0x0777, 1, 4, SECURE_RID, 0x22, 0, NULL, 0);
  ipn_model_rx_tlp(SECURE, now, now, out, n, 0, 0);
  now += 10;
  n = build_cpl(out, HOST_RID, 1, 4, 0x0300, 0x140, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "UR passed on with tag 140h");
  n = build_mrd(in, HOST_BAR2 + 0x4200, 1, 0xF, 0, 0x0300, 0x350);
  ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
  now += 20;
  n = piece_mrd(out, 0x50004200ull, 1, 0xF, 0, 0x23);
  ipn_model_tx_tlp(SECURE, now, now, out, n, 0);
  memcpy(header, out, 3 * sizeof(uint32_t));
  header[3] = 0;
  ipn_model_rx_release(HOST, now, 0, 0, 1, 0);
  now += 700;
  check(ipn_model_err_req(SECURE, now, 14, header) == IPN_MODEL_OK, "timeout of the piece of 350h");
  n = build_cpl(out, HOST_RID, 4, 4, 0x0300, 0x350, 0, NULL, 0);
  out[3] = 0;
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "bridge CA with tag 350h");
  check(ipn_model_err_req(HOST, now, 15, out) == IPN_MODEL_OK, "CA reported with tag 350h");
  now += 60;
  check(ipn_model_final_check(now) == before, "ten-bit status returns end clean");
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
  int ended;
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
          /* The first status in time ends the read, even behind a silent piece */
          if (read->fail < 0) read->fail = k;
          if (!read->ended) {
            read->ended = 1;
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
          if (poisoned && !read->ended) {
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
        if (!read->ended)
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
