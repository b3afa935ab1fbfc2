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
