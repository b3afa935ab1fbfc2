/* Reference model of the egress TLP builder: posted pieces, local and returned completions,
   read pieces and MSI-X writes. */

#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MODEL_WRITES 1024
#define MODEL_MAX_DWS 80
#define MODEL_CBUF_DWS (512 * 16)

typedef struct {
  uint64_t addr;
  int length;
  int first_be;
  int last_be;
  int tc;
  int attr;
  uint32_t payload[64];
} model_write;

static model_write writes[MODEL_WRITES];
static uint32_t tlp[MODEL_MAX_DWS];
static int tlp_size;
static uint32_t cbuf[MODEL_CBUF_DWS];

static uint32_t requester_id(int bus, int device) {
  return ((uint32_t)(bus & 0xFF) << 8) | ((uint32_t)(device & 0x1F) << 3);
}

/* DW0 as laid out in the PCI Express Base Specification: Fmt, Type, T9, TC, T8, Attr,
   Length. tag is the whole 10-bit tag, of which DW0 carries bits 9 and 8. */
static uint32_t header_dw0(int fmt, int type, int tag, int tc, int attr, int length) {
  return ((uint32_t)fmt << 29) | ((uint32_t)type << 24) | ((uint32_t)((tag >> 9) & 1) << 23) |
         ((uint32_t)(tc & 7) << 20) | ((uint32_t)((tag >> 8) & 1) << 19) |
         ((uint32_t)((attr >> 2) & 1) << 18) | ((uint32_t)(attr & 3) << 12) |
         (uint32_t)(length & 0x3FF);
}

void bm_write_define(int id, int addr_hi, int addr_lo, int length, int first_be, int last_be,
                     int tc, int attr) {
  model_write *w = &writes[id % MODEL_WRITES];
  memset(w, 0, sizeof(*w));
  w->addr = ((uint64_t)(uint32_t)addr_hi << 32) | (uint32_t)addr_lo;
  w->length = length;
  w->first_be = first_be;
  w->last_be = last_be;
  w->tc = tc;
  w->attr = attr;
}

void bm_write_payload(int id, int index, int value) {
  writes[id % MODEL_WRITES].payload[index & 63] = (uint32_t)value;
}

/* The piece of write id that starts offset DWs into it, with the given MPS encoding.
   Returns its DW count and leaves the whole TLP in tlp[]. */
int bm_posted_piece(int id, int offset, int mps, int bus, int device) {
  const model_write *w = &writes[id % MODEL_WRITES];
  uint64_t address = (w->addr & ~(uint64_t)3) + 4 * (uint64_t)offset;
  int mps_bytes = (mps == 0) ? 128 : 256;
  int left = w->length - offset;
  int room = (mps_bytes - (int)(address % mps_bytes)) / 4;
  int count = left < room ? left : room;
  int first = offset == 0;
  int last = count == left;
  int first_be;
  int last_be;
  int header;
  int k;

  if (count == 1) {
    first_be = first ? w->first_be : (last ? w->last_be : 0xF);
    last_be = 0;
  } else {
    first_be = first ? w->first_be : 0xF;
    last_be = last ? w->last_be : 0xF;
  }

  header = (address >> 32) != 0 ? 4 : 3;
  tlp[0] = header_dw0(header == 4 ? 3 : 2, 0, 0, w->tc, w->attr, count);
  tlp[1] = (requester_id(bus, device) << 16) | ((uint32_t)last_be << 4) | (uint32_t)first_be;
  if (header == 4) {
    tlp[2] = (uint32_t)(address >> 32);
    tlp[3] = (uint32_t)address;
  } else {
    tlp[2] = (uint32_t)address;
  }
  for (k = 0; k < count; k++) {
    tlp[header + k] = w->payload[offset + k];
  }
  tlp_size = header + count;
  return count;
}

/* A local completion: Cpl or CplLk without data, CplD with 1 or 2 DWs */
int bm_cpl(int status, int byte_count, int lower_addr, int requester, int tag, int tc, int attr,
           int length, int data_lo, int data_hi, int locked, int bus, int device) {
  int fmt = length ? 2 : 0;
  int type = locked ? 0x0B : 0x0A;

  tlp[0] = header_dw0(fmt, type, tag, tc, attr, length);
  tlp[1] = (requester_id(bus, device) << 16) | ((uint32_t)(status & 7) << 13) |
           (uint32_t)(byte_count & 0xFFF);
  tlp[2] = ((uint32_t)(requester & 0xFFFF) << 16) | ((uint32_t)(tag & 0xFF) << 8) |
           (uint32_t)(lower_addr & 0x7F);
  tlp_size = 3;
  if (length >= 1) {
    tlp[tlp_size++] = (uint32_t)data_lo;
  }
  if (length >= 2) {
    tlp[tlp_size++] = (uint32_t)data_hi;
  }
  return tlp_size;
}

/* Completion buffer as the testbench filled it, one DW at a time in lane order */
void bm_cbuf_write(int row, int lane, int value) {
  cbuf[((row & 511) * 16 + (lane & 15)) % MODEL_CBUF_DWS] = (uint32_t)value;
}

/* Address DWs of a memory request: 3-DW form below 4 GB, 4-DW form above */
static int request_address(uint64_t address) {
  if ((address >> 32) != 0) {
    tlp[2] = (uint32_t)(address >> 32);
    tlp[3] = (uint32_t)address & ~3u;
    return 4;
  }
  tlp[2] = (uint32_t)address & ~3u;
  return 3;
}

/* A read piece: MRd without data, Length 0 meaning 1024 DWs is carried as is. The bridge's
   own tags have eight bits, so T9 and T8 are zero. */
int bm_mrd(int addr_hi, int addr_lo, int length, int first_be, int last_be, int tag, int tc,
           int attr, int bus, int device) {
  uint64_t address = ((uint64_t)(uint32_t)addr_hi << 32) | (uint32_t)addr_lo;
  int header = (address >> 32) != 0 ? 4 : 3;

  tlp[0] = header_dw0(header == 4 ? 1 : 0, 0, 0, tc, attr, length);
  tlp[1] = (requester_id(bus, device) << 16) | ((uint32_t)(tag & 0xFF) << 8) |
           ((uint32_t)(last_be & 0xF) << 4) | (uint32_t)(first_be & 0xF);
  tlp_size = request_address(address);
  return tlp_size;
}

/* A returned completion: Cpl without data or CplD whose data starts at (row, lane) of the
   completion buffer and runs on in lane order, wrapping at the end of the buffer */
int bm_rcpl(int status, int byte_count, int lower_addr, int requester, int tag, int tc, int attr,
            int length, int row, int lane, int bus, int device) {
  int start = (row & 511) * 16 + (lane & 15);
  int k;

  tlp[0] = header_dw0(length ? 2 : 0, 0x0A, tag, tc, attr, length);
  tlp[1] = (requester_id(bus, device) << 16) | ((uint32_t)(status & 7) << 13) |
           (uint32_t)(byte_count & 0xFFF);
  tlp[2] = ((uint32_t)(requester & 0xFFFF) << 16) | ((uint32_t)(tag & 0xFF) << 8) |
           (uint32_t)(lower_addr & 0x7F);
  tlp_size = 3;
  for (k = 0; k < length; k++) {
    tlp[tlp_size++] = cbuf[(start + k) % MODEL_CBUF_DWS];
  }
  return tlp_size;
}

/* An MSI-X write: MWr of one DW, TC 0, no attributes, tag 0, BEs 0000 and 1111 */
int bm_msix(int addr_hi, int addr_lo, int data, int bus, int device) {
  uint64_t address = ((uint64_t)(uint32_t)addr_hi << 32) | (uint32_t)addr_lo;
  int header = (address >> 32) != 0 ? 4 : 3;

  tlp[0] = header_dw0(header == 4 ? 3 : 2, 0, 0, 0, 0, 1);
  tlp[1] = (requester_id(bus, device) << 16) | 0xFu;
  tlp_size = request_address(address);
  tlp[tlp_size++] = (uint32_t)data;
  return tlp_size;
}

int bm_tlp_size(void) { return tlp_size; }

int bm_tlp_dw(int index) { return (int)tlp[index]; }

/* Data credits of a payload: 16 bytes each, rounded up */
int bm_data_credits(int dws) { return (dws * 4 + 15) / 16; }

/* PCIe flow control gate: (limit - (consumed + need)) mod 2^W <= 2^(W-1) */
int bm_credit_ok(int limit, int consumed, int need, int width) {
  uint32_t mask = (1u << width) - 1;
  uint32_t margin = ((uint32_t)limit - ((uint32_t)consumed + (uint32_t)need)) & mask;
  return margin <= (1u << (width - 1));
}

#ifdef __cplusplus
}
#endif
