/* Shared definitions of the read path testbench: signal slots and the stimulus interface */

#ifndef READ_PATH_H
#define READ_PATH_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Inputs of the unit, in the order of in_vec[] in the testbench */
enum {
  IN_RST_N,
  IN_REQ_RST_N,
  IN_CPL_RST_N,
  IN_NP_VALID,
  IN_NP_ADDR_LO,
  IN_NP_ADDR_HI,
  IN_NP_LENGTH,
  IN_NP_FIRST_BE,
  IN_NP_LAST_BE,
  IN_NP_RID,
  IN_NP_TAG,
  IN_NP_TC,
  IN_NP_ATTR,
  IN_NP_STAMP,
  IN_NP_WINDOW,
  IN_NP_EPOCH,
  IN_FWD_RETIRE,
  IN_FWD_ARRIVAL,
  IN_RET_RETIRE,
  IN_RET_ARRIVAL,
  IN_MRRS,
  IN_BME,
  IN_BUS,
  IN_DEVICE,
  IN_MPS,
  IN_CONTAINMENT,
  IN_US_TICK,
  IN_TIME_US,
  IN_TIMEOUT_US,
  IN_PIECE_READY,
  IN_BEAT_VALID,
  IN_BEAT_SOP,
  IN_BEAT_EOP,
  IN_BEAT_BV_LO,
  IN_BEAT_BV_HI,
  IN_CPL_VALID,
  IN_CPL_POISONED,
  IN_CPL_MALFORMED,
  IN_CPL_STAMP,
  IN_RCPL_READY,
  IN_RCPL_SENT,
  IN_CBUF_RD_EN,
  IN_CBUF_RD_ROW,
  IN_EXT_TAG,
  IN_COUNT
};

/* Outputs of the unit, in the order of out_vec[] */
enum {
  OUT_NP_RELEASE,
  OUT_PIECE_VALID,
  OUT_PIECE_ADDR_LO,
  OUT_PIECE_ADDR_HI,
  OUT_PIECE_LENGTH,
  OUT_PIECE_FIRST_BE,
  OUT_PIECE_LAST_BE,
  OUT_PIECE_TAG,
  OUT_PIECE_TC,
  OUT_PIECE_ATTR,
  OUT_RCPL_VALID,
  OUT_RCPL_STATUS,
  OUT_RCPL_BYTE_COUNT,
  OUT_RCPL_LOWER_ADDR,
  OUT_RCPL_RID,
  OUT_RCPL_TAG,
  OUT_RCPL_TC,
  OUT_RCPL_ATTR,
  OUT_RCPL_LENGTH,
  OUT_RCPL_ROW,
  OUT_RCPL_DW,
  OUT_RCPL_POISON,
  OUT_RCPL_CREDITS,
  OUT_EV_CPL_VALID,
  OUT_EV_CPL_TYPE,
  OUT_EV_CPL_REASON,
  OUT_EV_CPL_EPOCH,
  OUT_EV_TIMEOUT_VALID,
  OUT_EV_TIMEOUT_EPOCH,
  OUT_EV_ABORT_VALID,
  OUT_EV_ABORT_EPOCH,
  OUT_WIN_BUSY,
  OUT_EMPTY,
  OUT_COUNT
};

/* Event headers, four DWs each, in ev_header[] */
enum { EVH_CPL = 0, EVH_TIMEOUT = 4, EVH_ABORT = 8, EVH_COUNT = 12 };

/* PCIe constants */
#define ST_SC 0
#define ST_UR 1
#define ST_CRS 2
#define ST_CA 4

#define ERR_POISONED 12
#define ERR_UNEXPECTED 16
#define REASON_POISONED 2
#define REASON_UNEXPECTED 13

#define CBUF_ROWS 512
#define MAX_LIVE_PIECES 128
#define GRANULES 128

/* Tag classes of the completer port's Extended Tag Field Enable: clear allows tags 0 to 31
   and fewer than 16 live pieces, set allows 0 to 255 and fewer than 128 */
#define TAGS 256
#define SHORT_TAGS 32
#define SHORT_MAX_LIVE 16

/* Events the tests must have seen */
enum {
  COUNT_TIMEOUTS,
  COUNT_UNEXPECTED,
  COUNT_POISONED,
  COUNT_ABORTS,
  COUNT_ORPHAN_CPLS,
  COUNT_TAG_REUSE,
  COUNT_TIE_WON,
  COUNT_TIE_LOST,
  COUNT_RETURN_128,
  COUNT_RETURN_256,
  COUNT_RETURN_POISON,
  COUNT_STATUS_UR,
  COUNT_STATUS_CA,
  COUNT_ISSUE_SHORT,
  COUNT_ISSUE_LONG,
  COUNT_ISSUE_SHORT_EXTENDED,
  COUNT_REUSE_SHORT,
  COUNT_REUSE_LONG,
  COUNT_EXT_WITHDRAW,
  COUNT_CAP_HELD,
  COUNT_KINDS
};

/* Stimulus, implemented in read_path_stim.c */
void stim_init(const char *test, unsigned seed);
int stim_drive(long long cycle, int *in, int *beat, int *header);
void stim_observe(long long cycle, const int *in, const int *out, const int *event_header);
int stim_finish(void);

/* Model services the stimulus may use to shape traffic */
long long model_oldest_fwd_stamp(void);
long long model_oldest_ret_stamp(void);
int model_quiet(void);
int model_max_live(void);
int model_max_granules(void);
long long model_count(int kind);
void model_fail(long long cycle, const char *format, ...);

/* Helpers shared by both sides */
uint32_t rp_hash(uint32_t a, uint32_t b);
int rp_byte_count(int length, int first_be, int last_be);
int rp_first_offset(int first_be);
int rp_mrrs_bytes(int code);
int rp_mps_bytes(int code);

#ifdef __cplusplus
}
#endif

#endif
