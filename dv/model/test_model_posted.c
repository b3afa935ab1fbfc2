/* Self-test: posted writes, local completions and poisoned requests. Compiled as part of
 * test_model.c. */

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

/* Local completions carry all ten bits of the request's tag: UR outside a window, CA of the
 * window policy, CplLk of an MRdLk and BAR0 read data. Each request is first answered with the
 * wrong tag, which the model refuses, then sent again and answered right. */
static void test_local_tags(void) {
  uint32_t in[8];
  uint32_t out[8];
  uint32_t zero[2] = {0, 0};
  uint32_t header[4];
  int n;
  int before;
  int k;

  start();
  before = ipn_model_error_count();
  for (k = 0; k < 2; k++) {
    n = build_mrd(in, HOST_BAR2 + 0x1044, 2, 0xE, 0x7, 0x0300, 0x2A5);
    ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
    now += 10;
    n = build_cpl(out, HOST_RID, 1, 6, 0x0300, k ? 0x2A5 : 0x0A5, 0x45, NULL, 0);
    check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == (k ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          k ? "UR with tag 2A5h" : "UR with tag 0A5h for 2A5h refused");
    memcpy(header, in, 3 * sizeof(uint32_t));
    header[3] = 0;
    check(ipn_model_err_req(HOST, now + 1, 20, header) == IPN_MODEL_OK, "UR reported with T9");
    ipn_model_rx_release(HOST, now + 2, 0, 0, 1, 0);
    now += 10;

    n = build_mrd(in, HOST_BAR2 + 0x2000, 1, 0xF, 0, 0x0300, 0x200);
    in[0] |= 1u << 24;
    ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
    now += 10;
    n = build_cpl(out, HOST_RID, 1, 4, 0x0300, k ? 0x200 : 0x000, 0, NULL, 0);
    out[0] |= 1u << 24;
    check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == (k ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          k ? "CplLk with tag 200h" : "CplLk without T9 refused");
    memcpy(header, in, 3 * sizeof(uint32_t));
    check(ipn_model_err_req(HOST, now + 1, 20, header) == IPN_MODEL_OK, "MRdLk reported");
    ipn_model_rx_release(HOST, now + 2, 0, 0, 1, 0);
    now += 10;

    n = build_mrd(in, HOST_BAR0 + 0x8, 2, 0xF, 0xF, 0x0300, 0x3F0);
    ipn_model_rx_tlp(HOST, now, now, in, n, 1, 0);
    now += 10;
    n = build_cpl(out, HOST_RID, 0, 8, 0x0300, k ? 0x3F0 : 0x1F0, 0x08, zero, 2);
    check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == (k ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          k ? "BAR0 read data with tag 3F0h" : "BAR0 read data with tag 1F0h for 3F0h refused");
    ipn_model_rx_release(HOST, now + 2, 0, 0, 1, 0);
    now += 10;
  }

  /* Window policy without non-posted traffic: CA */
  open_windows(0x12300000ull, 0x00500000ull, 1);
  for (k = 0; k < 2; k++) {
    n = build_mrd(in, HOST_BAR2 + 0x3000, 1, 0x6, 0, 0x0300, 0x1C3);
    ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
    now += 10;
    n = build_cpl(out, HOST_RID, 4, 2, 0x0300, k ? 0x1C3 : 0x2C3, 0x01, NULL, 0);
    check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == (k ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          k ? "policy CA with tag 1C3h" : "policy CA with tag 2C3h for 1C3h refused");
    memcpy(header, in, 3 * sizeof(uint32_t));
    header[3] = 0;
    check(ipn_model_err_req(HOST, now + 1, 15, header) == IPN_MODEL_OK, "policy CA reported with T8");
    ipn_model_rx_release(HOST, now + 2, 0, 0, 1, 0);
    now += 10;
  }
  now += 100;
  check(ipn_model_final_check(now) == before + 4, "ten-bit local completions end with four errors");
}
