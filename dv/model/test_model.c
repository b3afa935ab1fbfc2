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

/* T9 and T8 of a ten-bit tag in header DW0 */
static uint32_t tag_high_bits(int tag) {
  return ((uint32_t)(tag & 0x200) << 14) | ((uint32_t)(tag & 0x100) << 11);
}

static int build_mrd(uint32_t *dw, uint64_t addr, int len, int first_be, int last_be, int rid,
                     int tag) {
  int hdr = addr >> 32 ? 4 : 3;

  dw[0] = ((uint32_t)(hdr == 4 ? 1 : 0) << 29) | tag_high_bits(tag) | (uint32_t)(len & 0x3FF);
  dw[1] = ((uint32_t)rid << 16) | ((uint32_t)(tag & 0xFF) << 8) | ((uint32_t)last_be << 4) |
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

  dw[0] = ((uint32_t)(len ? 2 : 0) << 29) | (0x0Au << 24) | tag_high_bits(tag) | (uint32_t)len;
  dw[1] = ((uint32_t)completer << 16) | ((uint32_t)status << 13) | (uint32_t)(byte_count & 0xFFF);
  dw[2] = ((uint32_t)rid << 16) | ((uint32_t)(tag & 0xFF) << 8) | (uint32_t)lower;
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

/* Commit of a new MODE with the commit interrupt enabled and its status clear */
static void commit_mode(uint32_t mode) {
  axi_write(0x0044, 1);
  axi_write(0x0040, 1);
  axi_write(0x0480, mode);
  axi_write(0x0010, 1);
}

/* The commit's flip as irq shows it, and the status cleared again */
static void see_flip(void) {
  ipn_model_irq(now, 1);
  now++;
  axi_write(0x0040, 1);
  ipn_model_irq(now, 0);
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

#include "test_model_posted.c"
#include "test_model_commit.c"
#include "test_model_reset.c"
#include "test_model_regs.c"
#include "test_model_oneway.c"
#include "test_model_read.c"
#include "test_model_tags.c"
#include "test_model_audit.c"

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
  test_reset_late_report();
  test_credits_counted_once();
  test_credits();
  test_reset_cut();
  test_reset_cut_credits();
  test_overflow_credits(65);
  test_overflow_credits(64);
  test_np_overflow();
  test_registers();
  test_lookup_window();
  test_msix_tags();
  test_register_order();
  test_register_discard();
  test_register_offer();
  test_mask_order();
  test_ring_mask_race();
  test_ring_reset_race();
  test_flushed_write();
  test_scratch_reset_edge();
  test_scratch_reset_data();
  test_flushed_passed();
  test_scratch_walk_reset();
  test_scratch_walk_entry();
  test_scratch_fold_order();
  test_entry_order();
  test_entry_reset();
  test_entry_held();
  test_exit_order();
  test_scratch_passes_data();
  test_scratch_reset_early();
  test_one_way();
  test_pacer();
  test_exit();
  test_overflow_drops();
  test_entry_drain();
  test_entry_filter();
  test_entry_bound();
  test_poisoned_request();
  test_read_forward();
  test_read_stamp();
  test_read_reset_edge();
  test_read_orphan();
  test_read_bme_prefix();
  test_read_late_data();
  test_read_timeout();
  test_read_emulated();
  test_read_limits();
  test_read_tags();
  test_read_tag_caps();
  test_local_tags();
  test_audit_log();
  printf("%d passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}
