/* Self-test: audit log. Compiled as part of test_model.c. */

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
