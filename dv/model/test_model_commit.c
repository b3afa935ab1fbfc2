/* Self-test: commits. Compiled as part of test_model.c. */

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
