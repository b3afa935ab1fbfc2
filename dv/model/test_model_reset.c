/* Self-test: config changes, resets and credits. Compiled as part of test_model.c. */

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

/* A UR write that ends 3 cycles before its port's reset may still be in the pipeline, so its
 * request may come after the reset. One that ended 20 cycles before was queued and is lost. */
static void test_reset_late_report(void) {
  uint32_t in[16];
  uint32_t early[4];
  uint32_t late[4];
  int n;
  int before;

  start();
  before = ipn_model_error_count();
  n = build_mwr(in, 0x70000000ull, 1, 0xF, 0, HOST_RID, 31, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 0, 0);
  memcpy(early, in, 3 * sizeof(uint32_t));
  early[3] = 0;
  now += 17;
  n = build_mwr(in, 0x70001000ull, 1, 0xF, 0, HOST_RID, 32, 0, 0);
  ipn_model_rx_tlp(HOST, now, now, in, n, 0, 0);
  memcpy(late, in, 3 * sizeof(uint32_t));
  late[3] = 0;
  now += 3;
  reset_port(HOST, 3);
  now += 2;
  check(ipn_model_err_req(HOST, now, 20, late) == IPN_MODEL_OK,
        "request of a TLP just before the reset comes after it");
  now += 2;
  check(ipn_model_err_req(HOST, now, 20, early) == IPN_MODEL_MISMATCH,
        "request queued before the reset found after it");
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "late report ends with the planted fault");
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
  ipn_model_rx_cut(HOST, now - 2, now, 0x40000001);
  reset_port(HOST, 5);
  now += 60;
  check(accepts(0x0200, 2) && accepts(0x0200, 3), "RX_TLP with and without a TLP cut early");
  check(refuses(0x0200, 4, &wrong), "RX_TLP above one cut TLP found");

  ipn_model_rx_cut(HOST, now - 40, now, 0x40000001);
  reset_port(HOST, 5);
  now += 60;
  check(accepts(0x0200, 3) && accepts(0x0200, 4), "a TLP cut late counts once");
  check(refuses(0x0200, 2, &wrong), "RX_TLP without a TLP cut late found");
  now += 100;
  check(ipn_model_final_check(now) == before + wrong, "reset cuts end with the planted faults");
}

/* A write of H cut off by H's reset whose start beat came while S was in reset was discarded
 * by S's reset, so its credits may come back before the cut. Without S's reset they may not. */
static void cut_write_released(int other_reset) {
  long long first = now;
  long long c;

  for (c = first; c < first + 13; c++) {
    if (other_reset) ipn_model_port_reset(SECURE, c);
    if (c == first + 7) ipn_model_rx_release(HOST, c, 1, 16, 0, 0);
    if (c == first + 9) ipn_model_rx_cut(HOST, first + 4, c, 0x40000040);
    if (c >= first + 9) ipn_model_port_reset(HOST, c);
  }
  now = c + 100;
  axi_write(0x0044, 0);
}

static void test_reset_cut_credits(void) {
  int before;

  start();
  before = ipn_model_error_count();
  cut_write_released(1);
  check(ipn_model_error_count() == before, "credits of a cut write discarded by the other reset");
  cut_write_released(0);
  check(ipn_model_error_count() == before + 2, "credits of a cut write without the other reset");
  now += 100;
  check(ipn_model_final_check(now) == before + 2, "cut write credits end with the planted faults");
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

/* A read beyond the advertised non-posted credits is a receiver overflow without a completion,
 * and its credits come back with those of the reads before it */
static void test_np_overflow(void) {
  uint32_t in[8];
  uint32_t out[8];
  uint32_t header[4];
  int before;
  int k;
  int n;

  start();
  before = ipn_model_error_count();
  for (k = 0; k < 33; k++) {
    n = build_mrd(in, HOST_BAR2 + 0x1000, 1, 0xF, 0, 0x0300, k);
    ipn_model_rx_tlp(HOST, now, now, in, n, 2, 0);
    now += 2;
  }
  now += 10;
  for (k = 0; k < 32; k++) {
    n = build_mrd(in, HOST_BAR2 + 0x1000, 1, 0xF, 0, 0x0300, k);
    memcpy(header, in, 3 * sizeof(uint32_t));
    header[3] = 0;
    check(ipn_model_err_req(HOST, now, 20, header) == IPN_MODEL_OK, "UR of a read with credit");
    n = build_cpl(out, HOST_RID, 1, 4, 0x0300, k, 0, NULL, 0);
    check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_OK, "UR completion of a read");
    now += 2;
  }
  n = build_mrd(in, HOST_BAR2 + 0x1000, 1, 0xF, 0, 0x0300, 32);
  memcpy(header, in, 3 * sizeof(uint32_t));
  header[3] = 0;
  check(ipn_model_err_req(HOST, now, 17, header) == IPN_MODEL_OK, "non-posted overflow reported");
  n = build_cpl(out, HOST_RID, 1, 4, 0x0300, 32, 0, NULL, 0);
  check(ipn_model_tx_tlp(HOST, now, now, out, n, 0) == IPN_MODEL_MISMATCH,
        "completion of the overflow found");
  ipn_model_rx_release(HOST, now + 1, 0, 0, 3, 0);
  ipn_model_rx_release(HOST, now + 2, 0, 0, 30, 0);
  now += 100;
  check(accepts(0x0228, 1), "OVERFLOW counts the read beyond the credits");
  check(ipn_model_final_check(now) == before + 1, "non-posted overflow ends with the planted fault");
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
