/* Self-test: one-way mode. Compiled as part of test_model.c. */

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
  commit_mode(mode);
  now = flip + 1;
  see_flip();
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

/* A commit enters the mode with H sending and closes S's window in the same commit. A write of
 * S that comes between the COMMIT write and the flip meets the receiver's filter under the old
 * set, so rule 7 drops it, where the new set alone would refuse it by rule 4. */
static void test_entry_filter(void) {
  uint32_t in[8];
  int n;
  int before;

  start();
  open_windows(0x12300000ull, 0x00500000ull, 3);
  now = 900;
  axi_write(0x0044, 1);
  axi_write(0x0040, 1);
  axi_write(0x0480, 1);
  axi_write(0x0440, 0);
  axi_write(0x0010, 1);
  before = ipn_model_error_count();
  now = 950;
  n = build_mwr(in, SECURE_BAR2 + 0x80, 1, 0xF, 0, SECURE_RID, 17, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now, in, n, 2, 0);
  ipn_model_rx_release(SECURE, now + 10, 1, 1, 0, 0);
  now = 1001;
  see_flip();
  now += 60;
  check(accepts(0x028C, 1) && accepts(0x0290, 0),
        "receiver write under the old window dropped by rule 7 at the entry");
  now += 20;
  check(ipn_model_final_check(now) == before, "entry filter under the old window ends clean");

  /* After the flip only the new set decides, so rule 4 refuses the same write */
  now += 20;
  before = ipn_model_error_count();
  n = build_mwr(in, SECURE_BAR2 + 0x80, 1, 0xF, 0, SECURE_RID, 18, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now, in, n, 2, 0);
  ipn_model_rx_release(SECURE, now + 10, 1, 1, 0, 0);
  now += 60;
  check(!accepts(0x028C, 2), "rule 7 drop after the flip found");
  check(accepts(0x0290, 1), "receiver write outside the new window refused by rule 4");
}

/* A commit enters the mode with H sending while H writes its DB_MASK in every fourth cycle
 * and no read has to drain. The flip must still come within 2,000 cycles of the COMMIT write,
 * because H's RX stream is held once only its own register writes hold the flip. The flip is
 * placed 2,000 cycles after the write, and 2,001 with the fault. */
static int entry_bound_run(int fault) {
  long long accepted;
  long long rise;
  int before;

  start_registers();
  now = 900;
  commit_mode(1);
  accepted = now - 2;
  before = ipn_model_error_count();
  rise = accepted + 2001 + fault;
  for (now = accepted; now < rise - 40; now += 4) {
    bar0_write(HOST, 0x0004, 0xFFFFFFFFu, 0x40 + (uint32_t)now % 64);
    ipn_model_rx_release(HOST, now + 3, 1, 1, 0, 0);
  }
  now = rise;
  see_flip();
  now += 100;
  return ipn_model_final_check(now) - before;
}

static void test_entry_bound(void) {
  check(entry_bound_run(0) == 0, "entry live 2,000 cycles after its COMMIT write");
  check(entry_bound_run(1) > 0, "entry held by the sender's register writes found");
}
