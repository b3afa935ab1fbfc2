/* Self-test: registers and the lookup-table window. Compiled as part of test_model.c. */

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

/* The bridge's own MSI-X write has T9 and T8 zero */
static void test_msix_tags(void) {
  static const uint32_t entry[4] = {0xFEE00010u, 0, 0x00C0FFEEu, 0};
  uint32_t in[8];
  uint32_t out[8];
  int n;
  int i;
  int before;

  start();
  ipn_model_set_features(0, 1, 0);
  ipn_model_set_cfg(HOST, now, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2, 0, 0, 2, 1,
                    1, 0);
  now += 20;
  before = ipn_model_error_count();
  for (i = 0; i < 4; i++) {
    n = build_mwr(in, HOST_BAR0 + 0x2000 + 4ull * (uint64_t)i, 1, 0xF, 0, 0x0300, 50, 0, 0);
    in[3] = entry[i];
    ipn_model_rx_tlp(HOST, now, now, in, n, 1, 0);
    now += 40;
    release_posted(HOST, 1);
  }
  n = build_mwr(in, HOST_BAR0 + 0x4, 1, 0xF, 0, 0x0300, 51, 0, 0);
  in[3] = 0;
  ipn_model_rx_tlp(HOST, now, now, in, n, 1, 0);
  now += 40;
  release_posted(HOST, 1);
  n = build_mwr(in, SECURE_BAR0 + 0x8, 1, 0xF, 0, 0x0400, 52, 0, 0);
  in[3] = 1;
  ipn_model_rx_tlp(SECURE, now, now, in, n, 1, 0);
  now += 40;
  release_posted(SECURE, 1);

  out[0] = 0x40000001u;
  out[1] = ((uint32_t)HOST_RID << 16) | 0x0F;
  out[2] = entry[0];
  out[3] = entry[2];
  out[0] |= 1u << 23;
  check(ipn_model_tx_tlp(HOST, now, now, out, 4, 0) == IPN_MODEL_MISMATCH, "MSI-X write with T9 refused");
  now += 2;
  out[0] ^= 1u << 23 | 1u << 19;
  check(ipn_model_tx_tlp(HOST, now, now, out, 4, 0) == IPN_MODEL_MISMATCH, "MSI-X write with T8 refused");
  now += 2;
  out[0] ^= 1u << 19;
  check(ipn_model_tx_tlp(HOST, now, now, out, 4, 0) == IPN_MODEL_OK, "MSI-X write taken");
  now += 100;
  check(ipn_model_final_check(now) == before + 2, "MSI-X tag test ends with two errors");
}

/* A one-DW BAR0 write of value at offset */
static void bar0_write(int port, int offset, uint32_t value, uint32_t seed) {
  uint32_t in[8];
  uint64_t base = port == HOST ? HOST_BAR0 : SECURE_BAR0;
  int n = build_mwr(in, base + (uint64_t)offset, 1, 0xF, 0, 0x0300, seed, 0, 0);

  in[3] = value;
  ipn_model_rx_tlp(port, now, now, in, n, 1, 0);
}

/* A one-DW BAR0 read at offset */
static void bar0_request(int port, int offset, int tag) {
  uint32_t in[8];
  uint64_t base = port == HOST ? HOST_BAR0 : SECURE_BAR0;
  int n = build_mrd(in, base + (uint64_t)offset, 1, 0xF, 0, 0x0300, tag);

  ipn_model_rx_tlp(port, now, now, in, n, 1, 0);
}

/* The completion of that read returning value, and the model's verdict on it */
static int bar0_answer(int port, int offset, int tag, uint32_t value) {
  uint32_t out[8];
  int n = build_cpl(out, port == HOST ? HOST_RID : SECURE_RID, 0, 4, 0x0300, tag, offset & 0x7F,
                    &value, 1);
  int status = ipn_model_tx_tlp(port, now, now, out, n, 0);

  ipn_model_rx_release(port, now, 0, 0, 1, 0);
  return status;
}

/* A read and, wait cycles later, its completion */
static int bar0_read(int port, int offset, int tag, int wait, uint32_t value) {
  bar0_request(port, offset, tag);
  now += wait;
  return bar0_answer(port, offset, tag, value);
}

/* Both ports up with register writes in order behind data */
static void start_registers(void) {
  start();
  ipn_model_set_features(0, 1, 0);
  open_windows(0x12300000ull, 0x00500000ull, 3);
}

/* H's 64-byte write toward S, which its later register writes queue behind */
static void host_data(uint32_t seed) {
  uint32_t in[32];
  int n = build_mwr(in, HOST_BAR2 + 0x40, 16, 0xF, 0xF, HOST_RID, seed, 0, 0);

  ipn_model_rx_tlp(HOST, now, now + 1, in, n, 2, 0);
  now += 4;
}

static void host_data_leaves(uint32_t seed) {
  uint32_t out[32];
  int n = build_piece(out, 0x12300040ull, 16, 0, 16, 0xF, 0xF, SECURE_RID, seed);

  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_OK, "data leaves S");
  release_posted(HOST, 16);
}

/* A scratchpad write queued behind the writer's data lands after it, and the writer's own read
 * waits for it */
static void test_register_order(void) {
  int before;

  start_registers();
  before = ipn_model_error_count();

  host_data(60);
  bar0_write(HOST, 0x11C, 0xF1A60010u, 61);
  now += 2;
  check(bar0_read(HOST, 0x11C, 0x70, 40, 0xF1A60010u) == IPN_MODEL_MISMATCH,
        "own read completion ahead of the data found");

  host_data_leaves(60);
  release_posted(HOST, 1);
  now += 100;
  check(bar0_read(HOST, 0x11C, 0x73, 10, 0) == IPN_MODEL_MISMATCH,
        "own read of the old value found");
  check(bar0_read(HOST, 0x11C, 0x74, 10, 0xF1A60010u) == IPN_MODEL_OK, "own read of the new value");
  check(bar0_read(SECURE, 0x11C, 0x71, 10, 0xF1A60010u) == IPN_MODEL_OK, "other side reads it");

  /* Two writes of one port land in order, and its read returns the second */
  bar0_write(HOST, 0x104, 0x11111111u, 62);
  now += 1;
  bar0_write(HOST, 0x104, 0x22222222u, 63);
  now += 1;
  check(bar0_read(HOST, 0x104, 0x75, 6, 0x11111111u) == IPN_MODEL_MISMATCH,
        "own read of the first of two writes found");
  check(bar0_read(HOST, 0x104, 0x76, 6, 0x22222222u) == IPN_MODEL_OK, "own read of the second");
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  now += 100;
  check(ipn_model_final_check(now) == before + 3, "register order ends with the planted faults");
}

/* A reset of either port discards the scratchpad write queued behind data. H's MSI-X table write
 * is discarded by H's reset and kept by S's. */
static void test_register_discard(void) {
  int before;
  int victim;

  for (victim = 0; victim < 2; victim++) {
    start_registers();
    bar0_write(HOST, 0x11C, 0x0000AAAAu, 70);
    bar0_write(HOST, 0x2000, 0xFEE00100u, 71);
    now += 60;
    release_posted(HOST, 1);
    release_posted(HOST, 1);
    before = ipn_model_error_count();

    host_data(72);
    bar0_write(HOST, 0x11C, 0xF1A60010u, 73);
    now += 1;
    bar0_write(HOST, 0x2000, 0xFEE00200u, 74);
    now += 50;
    reset_port(victim == 0 ? HOST : SECURE, 4);
    set_port(victim == 0 ? HOST : SECURE, 0, 1, now);
    if (victim == 1) ipn_model_rx_release(HOST, now, 3, 6, 0, 0);
    now += 20;
    check(bar0_read(SECURE, 0x11C, 0x77, 10, 0xF1A60010u) == IPN_MODEL_MISMATCH,
          "discarded scratchpad write seen");
    check(bar0_read(SECURE, 0x11C, 0x78, 10, 0x0000AAAAu) == IPN_MODEL_OK, "old scratchpad value");
    check(bar0_read(HOST, 0x11C, 0x79, 10, 0x0000AAAAu) == IPN_MODEL_OK,
          "the writer reads the old value too");
    if (victim == 1) {
      check(bar0_read(HOST, 0x2000, 0x7A, 10, 0xFEE00100u) == IPN_MODEL_MISMATCH,
            "MSI-X entry from before the write kept by S's reset found");
      check(bar0_read(HOST, 0x2000, 0x7B, 10, 0xFEE00200u) == IPN_MODEL_OK,
            "MSI-X table write kept by S's reset");
    }
    now += 100;
    check(ipn_model_final_check(now) == before + 1 + victim, "register discard ends with the planted faults");
  }
}

/* The data ahead of a scratchpad write leaves the queue once its last piece is on offer, so the
 * writer's read may return the new value before that piece has left. A read answered before the
 * offer is still found. */
static void test_register_offer(void) {
  uint32_t in[32];
  uint32_t out[32];
  int n;
  int before;

  start();
  ipn_model_set_features(0, 1, 0);
  open_windows(0x12300000ull, 0x00500000ull, 3);
  before = ipn_model_error_count();

  n = build_mwr(in, HOST_BAR2 + 0x40, 16, 0xF, 0xF, HOST_RID, 80, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 1, in, n, 2, 0);
  now += 4;
  bar0_write(HOST, 0x11C, 0xF1A60020u, 81);
  now += 2;
  bar0_request(HOST, 0x11C, 0x80);
  now += 1;
  bar0_request(HOST, 0x11C, 0x81);
  now += 20;
  check(bar0_answer(HOST, 0x11C, 0x80, 0xF1A60020u) == IPN_MODEL_MISMATCH,
        "own read completion ahead of the data's offer found");

  /* S's TX holds ready low, so the piece waits on offer */
  n = build_piece(out, 0x12300040ull, 16, 0, 16, 0xF, 0xF, SECURE_RID, 80);
  now += 1;
  ipn_model_tx_offer(SECURE, now, out);
  now += 6;
  check(bar0_answer(HOST, 0x11C, 0x81, 0xF1A60020u) == IPN_MODEL_OK,
        "own read after the data's offer returns the new value");
  now += 4;
  check(ipn_model_tx_tlp(SECURE, now - 1, now, out, n, 0) == IPN_MODEL_OK, "data leaves S");
  release_posted(HOST, 16);
  release_posted(HOST, 1);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "register offer ends with the planted fault");
}

/* An MSI-X write of one DW from the port, for a 32-bit entry address */
static int msix_leaves(int port, uint32_t address, uint32_t data) {
  uint32_t out[4];

  out[0] = 0x40000001u;
  out[1] = ((uint32_t)(port == HOST ? HOST_RID : SECURE_RID) << 16) | 0x0F;
  out[2] = address;
  out[3] = data;
  return ipn_model_tx_tlp(port, now, now, out, 4, 0);
}

/* H masks vector 3 in its table and then unmasks doorbell bit 3, which is set, both behind its
 * data toward S. The unmask lands after the table write, so no MSI-X write may leave before the
 * data has left. */
static void test_mask_order(void) {
  int before;

  start_registers();
  ipn_model_set_cfg(HOST, now, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2, 0, 0, 2, 1,
                    1, 0);
  now += 20;
  bar0_write(HOST, 0x2030, 0xFEE00030u, 80);
  now += 2;
  bar0_write(HOST, 0x2038, 0xD0000003u, 81);
  now += 2;
  bar0_write(HOST, 0x203C, 0, 82);
  now += 2;
  bar0_write(SECURE, 0x0008, 1u << 3, 83);
  now += 60;
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  release_posted(SECURE, 1);
  before = ipn_model_error_count();

  host_data(84);
  bar0_write(HOST, 0x203C, 1, 85);
  now += 1;
  bar0_write(HOST, 0x0004, ~(1u << 3), 86);
  now += 30;
  check(msix_leaves(HOST, 0xFEE00030u, 0xD0000003u) == IPN_MODEL_MISMATCH,
        "MSI-X write of an unmask still queued behind data found");

  now += 100;
  host_data_leaves(84);
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  now += 100;

  /* The event went to the PBA, and the vector's unmask sends it */
  bar0_write(HOST, 0x203C, 0, 87);
  now += 30;
  check(msix_leaves(HOST, 0xFEE00030u, 0xD0000003u) == IPN_MODEL_OK, "owed MSI-X write sent");
  release_posted(HOST, 1);
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "mask order ends with the planted fault");
}

/* S rings bit 5 of H, which H has unmasked, and H masks the bit again 3 cycles later, before
 * the ring can have landed. The ring may find the bit masked, so H's PBA may show vector 5 clear.
 * Without the mask write the ring surely raised an event, which waits in the PBA. */
static void test_ring_mask_race(void) {
  int before;
  int masked;

  for (masked = 0; masked < 2; masked++) {
    start_registers();
    bar0_write(HOST, 0x0004, ~(1u << 5), 90);
    now += 60;
    release_posted(HOST, 1);
    now += 100;
    before = ipn_model_error_count();

    bar0_write(SECURE, 0x0008, 1u << 5, 91);
    now += 3;
    if (masked) bar0_write(HOST, 0x0004, 0xFFFFFFFFu, 92);
    now += 40;
    release_posted(SECURE, 1);
    if (masked) release_posted(HOST, 1);
    now += 100;
    if (masked) {
      check(bar0_read(HOST, 0x3000, 0x60, 10, 0) == IPN_MODEL_OK,
            "ring that met the mask write raised nothing");
      check(bar0_read(HOST, 0x3000, 0x61, 10, 1u << 5) == IPN_MODEL_OK,
            "ring that landed before the mask write is pending");
    } else {
      check(bar0_read(HOST, 0x3000, 0x62, 10, 0) == IPN_MODEL_MISMATCH,
            "event of an unmasked ring missing from the PBA found");
    }
    now += 100;
    check(ipn_model_final_check(now) == before + !masked, "ring and mask race ends as planted");
  }
}

/* H rings bit 7 of S and resets 10 cycles later, when the ring may still be on its way, so S's
 * PBA may show vector 7 clear. A reset 40 cycles after the ring comes after its latest landing,
 * and the event must then be pending. */
static void test_ring_reset_race(void) {
  int before;
  int gap;

  for (gap = 10; gap <= 40; gap += 30) {
    start_registers();
    bar0_write(SECURE, 0x0004, ~(1u << 7), 95);
    now += 60;
    release_posted(SECURE, 1);
    now += 100;
    before = ipn_model_error_count();

    bar0_write(HOST, 0x0008, 1u << 7, 96);
    now += 2;
    release_posted(HOST, 1);
    now += gap - 2;
    reset_port(HOST, 4);
    set_port(HOST, 0, 1, now);
    now += 100;
    check(bar0_read(SECURE, 0x3000, 0x64, 10, 0) == (gap == 10 ? IPN_MODEL_OK : IPN_MODEL_MISMATCH),
          gap == 10 ? "ring cut by its port's reset raised nothing"
                    : "event of a ring that landed before the reset missing from the PBA found");
    now += 100;
    check(ipn_model_final_check(now) == before + (gap == 40), "ring and reset race ends as planted");
  }
}

/* S writes its MSI-X entry and SCRATCH3 while port H is in reset. The reset flushes S's queue,
 * so the writes take effect within 72 cycles of the reset's first cycle and the message of a
 * later ring carries the new entry. The scratchpad write started after the reset's first cycle, so
 * it is kept as well. */
static void test_flushed_write(void) {
  int before;
  int fault;
  int i;

  for (fault = 0; fault < 2; fault++) {
    start_registers();
    ipn_model_set_cfg(SECURE, now, 0x02, 0x02, (long long)SECURE_BAR0, (long long)SECURE_BAR2, 0,
                      0, 2, 1, 1, 0);
    now += 20;
    bar0_write(SECURE, 0x0004, 0, 90);
    now += 2;
    bar0_write(SECURE, 0x2050, 0xFEE05000u, 91);
    now += 2;
    bar0_write(SECURE, 0x2058, 0x01D00005u, 92);
    now += 2;
    bar0_write(SECURE, 0x205C, 0, 93);
    now += 60;
    for (i = 0; i < 4; i++) release_posted(SECURE, 1);
    before = ipn_model_error_count();

    for (i = 0; i < 40; i++) {
      ipn_model_port_reset(HOST, now);
      if (i == 10) bar0_write(SECURE, 0x2050, 0xFEE09000u, 94);
      if (i == 12) bar0_write(SECURE, 0x2058, 0xC0DEF00Du, 95);
      if (i == 14) bar0_write(SECURE, 0x010C, 0x5C3A7C40u, 97);
      if (i == 30) {
        release_posted(SECURE, 1);
        release_posted(SECURE, 1);
        release_posted(SECURE, 1);
      }
      now++;
    }
    set_port(HOST, 0, 1, now);
    now += 50;
    bar0_write(HOST, 0x0008, 1u << 5, 96);
    now += 40;
    if (fault)
      check(msix_leaves(SECURE, 0xFEE05000u, 0x01D00005u) == IPN_MODEL_MISMATCH,
            "MSI-X write with the entry from before the reset found");
    else
      check(msix_leaves(SECURE, 0xFEE09000u, 0xC0DEF00Du) == IPN_MODEL_OK,
            "MSI-X write with the entry written during the reset");
    release_posted(HOST, 1);
    now += 20;
    check(bar0_read(HOST, 0x010C, 0x7D, 10, 0x5C3A7C40u) == IPN_MODEL_OK,
          "scratchpad write during the other port's reset is kept");
    check(bar0_read(SECURE, 0x010C, 0x7E, 10, 0) == IPN_MODEL_MISMATCH,
          "scratchpad write during the other port's reset lost");
    now += 100;

    /* The message with the old entry is refused, so the vector's message is still owed */
    check(ipn_model_final_check(now) == before + 2 * fault + 1,
          "write during the other port's reset ends with the planted faults");
  }
}

/* H writes SCRATCH1 = 0x5C4A7C0A with its start beat one cycle before, in or one and two cycles
 * after the first cycle of a 30-cycle reset of S. The first two are discarded and the others
 * kept. A write in the cycle before the reset may have landed first, so both values stay open. */
static void test_scratch_reset_edge(void) {
  int before;
  int offset;

  for (offset = -1; offset <= 2; offset++) {
    long long first;
    int i;

    start_registers();
    bar0_write(HOST, 0x0104, 0x01D0000Au, 140);
    now += 60;
    release_posted(HOST, 1);
    before = ipn_model_error_count();

    first = now + 1;
    for (i = -1; i < 30; i++) {
      if (i >= 0) ipn_model_port_reset(SECURE, now);
      if (i == offset) {
        bar0_write(HOST, 0x0104, 0x5C4A7C0Au, 141);
        release_posted(HOST, 1);
      }
      now++;
    }
    set_port(SECURE, 0, 1, now);
    now = first + 120;
    if (offset == -1) {
      check(bar0_read(SECURE, 0x0104, 0x40, 10, 0x01D0000Au) == IPN_MODEL_OK,
            "write just before the reset may be discarded");
      check(bar0_read(HOST, 0x0104, 0x41, 10, 0x5C4A7C0Au) == IPN_MODEL_OK,
            "write just before the reset may have landed");
    } else if (offset == 0) {
      check(bar0_read(HOST, 0x0104, 0x42, 10, 0x01D0000Au) == IPN_MODEL_OK,
            "write in the reset's first cycle discarded");
      check(bar0_read(SECURE, 0x0104, 0x43, 10, 0x5C4A7C0Au) == IPN_MODEL_MISMATCH,
            "write in the reset's first cycle seen");
    } else {
      check(bar0_read(HOST, 0x0104, 0x44, 10, 0x5C4A7C0Au) == IPN_MODEL_OK,
            "write after the reset's first cycle kept");
      check(bar0_read(SECURE, 0x0104, 0x45, 10, 0x01D0000Au) == IPN_MODEL_MISMATCH,
            "write after the reset's first cycle lost");
    }
    now += 100;
    check(ipn_model_final_check(now) == before + (offset >= 0),
          "scratchpad write at the reset's edge ends with the planted fault");
  }
}

/* H writes SCRATCH2 during a reset of S, and a read of S may still see the old value until the
 * walk's bound, 72 cycles after the reset's first cycle. H's data toward S after the reset may
 * not pass the write, so once its piece is on offer at S the write has landed. */
static void test_scratch_reset_data(void) {
  uint32_t in[32];
  uint32_t out[32];
  long long first;
  int before;
  int n;
  int i;

  start_registers();
  bar0_write(HOST, 0x0108, 0x01D0000Bu, 150);
  now += 60;
  release_posted(HOST, 1);
  before = ipn_model_error_count();

  first = now;
  for (i = 0; i < 10; i++) {
    ipn_model_port_reset(SECURE, now);
    if (i == 5) {
      bar0_write(HOST, 0x0108, 0x5C4A7C0Bu, 151);
      release_posted(HOST, 1);
    }
    now++;
  }
  set_port(SECURE, 0, 1, now);
  now = first + 20;
  check(bar0_read(SECURE, 0x0108, 0x50, 4, 0x01D0000Bu) == IPN_MODEL_OK,
        "old value while the walk may still run");

  n = build_mwr(in, HOST_BAR2 + 0x40, 16, 0xF, 0xF, HOST_RID, 152, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 1, in, n, 2, 0);
  now += 12;
  n = build_piece(out, 0x12300040ull, 16, 0, 16, 0xF, 0xF, SECURE_RID, 152);
  ipn_model_tx_offer(SECURE, now, out);
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_OK, "data leaves S");
  release_posted(HOST, 16);
  now += 2;
  check(bar0_read(SECURE, 0x0108, 0x51, 4, 0x01D0000Bu) == IPN_MODEL_MISMATCH,
        "old value after later data of the writer left found");
  check(bar0_read(SECURE, 0x0108, 0x52, 4, 0x5C4A7C0Bu) == IPN_MODEL_OK,
        "new value once later data of the writer left");
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "write in the reset and data end with the planted fault");
}

/* A 4-cycle reset of S flushes up to 64 entries, and the queue from H goes through them for up to
 * 72 cycles. H's SCRATCH3 write 10 cycles into it comes after the reset and waits for that, so S
 * may read the old value 45 cycles after the reset's first cycle. H's SCRATCH4 write during the
 * reset is kept, but a reset of either port before it has landed discards it, or it landed
 * first. */
static void test_scratch_walk_reset(void) {
  long long first;
  int before;
  int further;
  int i;

  start_registers();
  bar0_write(HOST, 0x010C, 0x01D0000Cu, 170);
  now += 60;
  release_posted(HOST, 1);
  before = ipn_model_error_count();

  first = now;
  reset_port(SECURE, 4);
  set_port(SECURE, 0, 1, now);
  now = first + 10;
  bar0_write(HOST, 0x010C, 0x5C4A7C0Cu, 171);
  release_posted(HOST, 1);
  now = first + 45;
  check(bar0_read(SECURE, 0x010C, 0x60, 4, 0x01D0000Cu) == IPN_MODEL_OK,
        "old value while the queue may still go through the flushed entries");
  now = first + 100;
  check(bar0_read(SECURE, 0x010C, 0x61, 4, 0x01D0000Cu) == IPN_MODEL_MISMATCH,
        "old value after the bound found");
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "write in the walk ends with the planted fault");

  for (further = HOST; further <= SECURE; further++) {
    start_registers();
    bar0_write(HOST, 0x0110, 0x01D0000Du, 172);
    now += 60;
    release_posted(HOST, 1);
    before = ipn_model_error_count();

    first = now;
    for (i = 0; i < 4; i++) {
      ipn_model_port_reset(SECURE, now);
      if (i == 2) {
        bar0_write(HOST, 0x0110, 0x5C4A7C0Du, 173);
        release_posted(HOST, 1);
      }
      now++;
    }
    set_port(SECURE, 0, 1, now);
    now = first + 20;
    reset_port(further, 3);
    set_port(further, 0, 1, now);
    now = first + 150;
    check(bar0_read(SECURE, 0x0110, 0x62, 4, 0x01D0000Du) == IPN_MODEL_OK,
          "write in the walk discarded by a further reset");
    check(bar0_read(HOST, 0x0110, 0x63, 4, 0x5C4A7C0Du) == IPN_MODEL_OK,
          "write in the walk landed before a further reset");
    now += 100;
    check(ipn_model_final_check(now) == before, "further reset ends clean");
  }
}

/* S resets while a commit that makes H the sender runs, and H writes SCRATCH5 after the reset's
 * first cycle. The write may have landed at its decision or wait for the walk, so a further
 * reset of S within the walk's bound may have discarded it. */
static void test_scratch_walk_entry(void) {
  long long first;
  int before;

  start_registers();
  bar0_write(HOST, 0x0114, 0x01D0000Eu, 174);
  now += 60;
  release_posted(HOST, 1);
  before = ipn_model_error_count();

  commit_mode(1);
  now += 10;
  first = now;
  reset_port(SECURE, 4);
  set_port(SECURE, 0, 1, now);
  now = first + 10;
  bar0_write(HOST, 0x0114, 0x5C4A7C0Eu, 175);
  release_posted(HOST, 1);
  now = first + 50;
  reset_port(SECURE, 3);
  set_port(SECURE, 0, 1, now);
  now = first + 100;
  see_flip();
  now = first + 150;
  check(bar0_read(SECURE, 0x0114, 0x64, 4, 0x01D0000Eu) == IPN_MODEL_OK,
        "new sender's write in the walk discarded by a further reset");
  check(bar0_read(HOST, 0x0114, 0x65, 4, 0x5C4A7C0Eu) == IPN_MODEL_OK,
        "new sender's write landed before a further reset");
  now += 100;
  check(ipn_model_final_check(now) == before, "new sender's write in the walk ends clean");
}

/* H's MSI-X entry write waits behind its data toward S when S resets, so it lands in the walk.
 * H's data after the reset may pass it there, so a message that leaves after that data may still
 * carry the old entry. */
static void test_flushed_passed(void) {
  uint32_t in[32];
  uint32_t out[32];
  long long first;
  int before;
  int n;
  int i;

  start_registers();
  ipn_model_set_cfg(HOST, now, 0x01, 0x01, (long long)HOST_BAR0, (long long)HOST_BAR2, 0, 0, 2, 1,
                    1, 0);
  now += 20;
  bar0_write(HOST, 0x0004, 0, 160);
  now += 2;
  bar0_write(HOST, 0x2060, 0xFEE06000u, 161);
  now += 2;
  bar0_write(HOST, 0x2068, 0x01D00006u, 162);
  now += 2;
  bar0_write(HOST, 0x206C, 0, 163);
  now += 60;
  for (i = 0; i < 4; i++) release_posted(HOST, 1);
  before = ipn_model_error_count();

  host_data(164);
  bar0_write(HOST, 0x2068, 0xC0DE0006u, 165);
  now += 30;
  first = now;
  reset_port(SECURE, 4);
  set_port(SECURE, 0, 1, now);
  release_posted(HOST, 16);
  release_posted(HOST, 1);
  now = first + 8;

  n = build_mwr(in, HOST_BAR2 + 0x80, 16, 0xF, 0xF, HOST_RID, 166, 0, 0);
  ipn_model_rx_tlp(HOST, now, now + 1, in, n, 2, 0);
  now += 10;
  n = build_piece(out, 0x12300080ull, 16, 0, 16, 0xF, 0xF, SECURE_RID, 166);
  ipn_model_tx_offer(SECURE, now, out);
  check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_OK, "later data leaves S");
  release_posted(HOST, 16);
  now += 2;
  bar0_write(SECURE, 0x0008, 1u << 6, 167);
  now += 6;
  check(msix_leaves(HOST, 0xFEE06000u, 0x01D00006u) == IPN_MODEL_OK,
        "message with the old entry while the walk may still run");
  release_posted(SECURE, 1);
  now += 100;
  check(ipn_model_final_check(now) == before, "flushed write passed by later data ends clean");
}

/* H and S each write SCRATCH9 behind their data toward the other port, and both data writes
 * leave in the same cycle, so either register write may land last. 9,000 cycles later H writes
 * the low byte, and the other bytes may still come from either write. */
static void test_scratch_fold_order(void) {
  uint32_t in[32];
  uint32_t out[32];
  int before;
  int n;

  start_registers();
  before = ipn_model_error_count();
  host_data(180);
  bar0_write(HOST, 0x0124, 0x11111111u, 181);
  now += 2;
  n = build_mwr(in, SECURE_BAR2 + 0x40, 16, 0xF, 0xF, SECURE_RID, 182, 0, 0);
  ipn_model_rx_tlp(SECURE, now, now + 1, in, n, 2, 0);
  now += 4;
  bar0_write(SECURE, 0x0124, 0x22222222u, 183);
  now += 100;
  host_data_leaves(180);
  n = build_piece(out, 0x00500040ull, 16, 0, 16, 0xF, 0xF, HOST_RID, 182);
  check(ipn_model_tx_tlp(HOST, now, now + 1, out, n, 0) == IPN_MODEL_OK, "S's data leaves H");
  release_posted(SECURE, 16);
  release_posted(HOST, 1);
  release_posted(SECURE, 1);
  now += 9000;
  n = build_mwr(in, HOST_BAR0 + 0x0124, 1, 0x1, 0, 0x0300, 184, 0, 0);
  in[3] = 0x44444444u;
  ipn_model_rx_tlp(HOST, now, now, in, n, 1, 0);
  release_posted(HOST, 1);
  now += 100;
  check(bar0_read(SECURE, 0x0124, 0x70, 4, 0x11111144u) == IPN_MODEL_OK, "S's write landed first");
  check(bar0_read(SECURE, 0x0124, 0x71, 4, 0x22222244u) == IPN_MODEL_OK, "H's write landed first");
  check(bar0_read(SECURE, 0x0124, 0x72, 4, 0x80808044u) == IPN_MODEL_MISMATCH,
        "value that neither write explains found");
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "fold order ends with the planted fault");
}

/* H writes SCRATCH0 = 1 behind its data toward S, a commit into one-way mode with H sending
 * starts, and H writes SCRATCH0 = 2 meanwhile. The writes land in order, so H reads 2 after the
 * flip. */
static void test_entry_order(void) {
  int before;
  int fault;

  for (fault = 0; fault < 2; fault++) {
    start_registers();
    now = 900;
    before = ipn_model_error_count();
    host_data(100);
    bar0_write(HOST, 0x0100, 1, 101);
    now += 10;
    commit_mode(1);
    now += 60;
    bar0_write(HOST, 0x0100, 2, 102);
    now += 60;
    host_data_leaves(100);
    release_posted(HOST, 1);
    release_posted(HOST, 1);
    now += 100;
    see_flip();
    now += 20;
    if (fault)
      check(bar0_read(HOST, 0x0100, 0x7C, 10, 1) == IPN_MODEL_MISMATCH,
            "first of two ordered writes read after the flip found");
    else
      check(bar0_read(HOST, 0x0100, 0x7C, 10, 2) == IPN_MODEL_OK,
            "second write read after the flip");
    now += 100;
    check(ipn_model_final_check(now) == before + fault,
          "entry order ends with the planted fault");
  }
}

/* H's data toward S waits and H writes SCRATCH0 = 2 behind it, with or without a commit into
 * one-way mode with H sending running. The write waits behind the data either way, and the
 * commit's flip waits for it, so a reset of H discards both and the old value stays. */
static void test_entry_reset(void) {
  uint32_t in[32];
  int n;
  int before;
  int entering;

  for (entering = 0; entering < 2; entering++) {
    start();
    ipn_model_set_features(0, 1, 0);
    open_windows(0x12300000ull, 0x00500000ull, 3);
    now = 900;
    bar0_write(HOST, 0x0100, 0x0000AAAAu, 110);
    now += 60;
    release_posted(HOST, 1);
    before = ipn_model_error_count();

    n = build_mwr(in, HOST_BAR2 + 0x40, 16, 0xF, 0xF, HOST_RID, 111, 0, 0);
    ipn_model_rx_tlp(HOST, now, now + 1, in, n, 2, 0);
    now += 4;
    if (entering) {
      commit_mode(1);
    }
    now += 60;
    bar0_write(HOST, 0x0100, 2, 112);
    now += 50;
    reset_port(HOST, 4);
    set_port(HOST, 0, 1, now);
    now += 20;
    if (entering) {
      see_flip();
      now += 20;
    }

    check(bar0_read(SECURE, 0x0100, 0x7D, 10, 2) == IPN_MODEL_MISMATCH,
          entering ? "write behind data during the entry seen after a reset of the writer"
                   : "write discarded behind data seen");
    check(bar0_read(HOST, 0x0100, 0x7E, 10, 0x0000AAAAu) == IPN_MODEL_OK,
          entering ? "old value after the writer's reset during the entry"
                   : "old value after the reset of the writer");
    check(bar0_read(SECURE, 0x0100, 0x7F, 10, 0x0000AAAAu) == IPN_MODEL_OK,
          "the other side reads the old value");
    now += 100;
    check(ipn_model_final_check(now) == before + 1, "entry reset ends with the planted fault");
  }
}

/* H writes SCRATCH1 behind its data toward S while a commit into one-way mode with H sending
 * runs. The flip waits for that write, so a flip while the data still waits is an error. */
static void test_entry_held(void) {
  long long flip;
  int before;

  start_registers();
  now = 900;
  before = ipn_model_error_count();
  host_data(120);
  commit_mode(1);
  now += 60;
  bar0_write(HOST, 0x0104, 7, 121);
  now += 100;
  flip = now;
  see_flip();
  now += 20;
  {
    uint32_t out[32];
    int n = build_piece(out, 0x12300040ull, 16, 0, 16, 0xF, 0xF, SECURE_RID, 120);

    ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0);
  }
  ipn_model_rx_release(HOST, flip + 256, 2, 5, 0, 0);
  now = flip + 300;
  check(ipn_model_final_check(now) == before + 1,
        "flip into one-way mode with a register write of the sender still queued found");
}

/* H sends in one-way mode with its data toward S held, and a commit leaves the mode in cycle
 * 1251. H's SCRATCH2 writes of cycles 1010 and 1240 arrived while the mode was live and take
 * effect when decided, the second after the flip. The write of cycle 1260 waits behind the
 * data again. S's reads are answered once the data has left S. */
static void test_exit_order(void) {
  int before;

  start_registers();
  axi_write(0x002C, 30000);
  now = 900;
  commit_mode(1);
  now = 1001;
  see_flip();
  before = ipn_model_error_count();

  now = 1003;
  host_data(130);
  now = 1010;
  bar0_write(HOST, 0x0108, 0x11110001u, 131);
  now = 1200;
  axi_write(0x0040, 1);
  axi_write(0x0480, 0);
  axi_write(0x0010, 1);
  now = 1240;
  bar0_write(HOST, 0x0108, 0x11110002u, 132);
  now = 1251;
  see_flip();
  now = 1260;
  bar0_write(HOST, 0x0108, 0x11110003u, 133);

  now = 1320;
  bar0_request(SECURE, 0x0108, 0x90);
  now++;
  bar0_request(SECURE, 0x0108, 0x91);
  now += 10;
  host_data_leaves(130);
  now += 4;
  check(bar0_answer(SECURE, 0x0108, 0x90, 0x11110001u) == IPN_MODEL_MISMATCH,
        "write taken after the exit flip missing from a later read found");
  now++;
  check(bar0_answer(SECURE, 0x0108, 0x91, 0x11110002u) == IPN_MODEL_OK,
        "write that arrived before the exit flip taken when decided after it");
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  release_posted(HOST, 1);
  now += 100;
  check(bar0_read(SECURE, 0x0108, 0x93, 10, 0x11110003u) == IPN_MODEL_OK,
        "write after the exit flip lands behind the data");
  check(bar0_read(HOST, 0x0108, 0x94, 10, 0x11110003u) == IPN_MODEL_OK,
        "the writer reads its last write");
  now += 100;
  check(ipn_model_final_check(now) == before + 1, "exit order ends with the planted fault");
}

/* S asks for SCRATCH3, then H writes 64 bytes toward S, which wait, and SCRATCH3 behind them.
 * In two-way mode the write lands behind the data, so S's completion may not carry it before
 * the data has left. With H the live one-way sender the write lands when decided, and S may
 * read it at once. */
static void test_scratch_passes_data(void) {
  uint32_t out[32];
  long long flip = 0;
  int before;
  int oneway;
  int n;

  for (oneway = 0; oneway < 2; oneway++) {
    start_registers();
    now = 900;
    if (oneway) {
      commit_mode(1);
      now = 1001;
      flip = now;
      see_flip();
    }
    before = ipn_model_error_count();

    now = 1003;
    bar0_request(SECURE, 0x010C, 0x92);
    now += 2;
    host_data(140);
    bar0_write(HOST, 0x010C, 0x5C5C0001u, 141);
    now += 10;
    if (oneway)
      check(bar0_answer(SECURE, 0x010C, 0x92, 0x5C5C0001u) == IPN_MODEL_OK,
            "one-way sender's scratchpad write read ahead of its data");
    else
      check(bar0_answer(SECURE, 0x010C, 0x92, 0x5C5C0001u) == IPN_MODEL_MISMATCH,
            "scratchpad write read ahead of the writer's data found");

    now += 20;
    n = build_piece(out, 0x12300040ull, 16, 0, 16, 0xF, 0xF, SECURE_RID, 140);
    check(ipn_model_tx_tlp(SECURE, now, now + 1, out, n, 0) == IPN_MODEL_OK, "data leaves S");
    if (oneway) {
      ipn_model_rx_release(HOST, flip + 256, 2, 5, 0, 0);
      now = flip + 300;
    } else {
      release_posted(HOST, 16);
      release_posted(HOST, 1);
      now += 100;
    }
    check(bar0_read(SECURE, 0x010C, 0x93, 10, 0x5C5C0001u) == IPN_MODEL_OK,
          "S reads the write after the data");
    now += 100;
    check(ipn_model_final_check(now) == before + !oneway,
          "scratchpad order ends with the planted fault");
  }
}

/* S resets in the cycle of H's SCRATCH6 write, while a commit leaves one-way mode with H sending
 * (flip seen later), enters it with H sending (flip seen later) or entered it a cycle before. The
 * write waited in the queue only in the second case, so only there is it discarded. */
static void test_scratch_reset_early(void) {
  long long first;
  int before;
  int variant;

  for (variant = 0; variant < 3; variant++) {
    int kept = variant != 1;

    start_registers();
    if (variant == 0) axi_write(0x002C, 30000);
    bar0_write(HOST, 0x0118, 0x01D00011u, 180);
    now += 60;
    release_posted(HOST, 1);
    now = 900;
    commit_mode(1);
    if (variant == 0) {
      now = 1001;
      see_flip();
      now = 1100;
      axi_write(0x0040, 1);
      axi_write(0x0480, 0);
      axi_write(0x0010, 1);
    }
    before = ipn_model_error_count();

    now += 10;
    first = now;
    ipn_model_port_reset(SECURE, now);
    bar0_write(HOST, 0x0118, 0x5C4A7C11u, 181);
    if (variant == 1) release_posted(HOST, 1);
    if (variant == 2) see_flip();
    else now++;
    while (now < first + 4) ipn_model_port_reset(SECURE, now++);
    set_port(SECURE, 0, 1, now);
    if (variant == 2) {
      ipn_model_rx_release(HOST, first + 256, 1, 1, 0, 0);
      now = first + 300;
    } else {
      now = first + 40;
      see_flip();
      if (variant == 0) release_posted(HOST, 1);
    }

    now = first + 350;
    check(bar0_read(HOST, 0x0118, 0x66, 4, kept ? 0x5C4A7C11u : 0x01D00011u) == IPN_MODEL_OK,
          kept ? "write taken at its decision kept by the receiver's reset"
               : "queued write in the reset's first cycle discarded");
    check(bar0_read(SECURE, 0x0118, 0x67, 4, kept ? 0x01D00011u : 0x5C4A7C11u) ==
              IPN_MODEL_MISMATCH,
          kept ? "write taken at its decision lost" : "discarded write seen");
    now += 100;
    check(ipn_model_final_check(now) == before + 1,
          "early write in the reset's first cycle ends with the planted fault");
  }
}
