// Environment of the top-level testbench
package ipn_tb_env_pkg;
  import ipn_tb_pkg::*;

  // AXI register map
  localparam int REG_ID = 'h0000;
  localparam int REG_BUILD = 'h0004;
  localparam int REG_COMMIT = 'h0010;
  localparam int REG_COMMIT_STATUS = 'h0014;
  localparam int REG_LOCK = 'h0018;
  localparam int REG_CPL_TIMEOUT = 'h0020;
  localparam int REG_TICK_DIV = 'h0024;
  localparam int REG_PACER_CREDITS = 'h0028;
  localparam int REG_PACER_INTERVAL = 'h002C;
  localparam int REG_CONTAIN_STATUS = 'h0030;
  localparam int REG_CONTAIN_MASK = 'h0034;
  localparam int REG_IRQ_STATUS = 'h0040;
  localparam int REG_IRQ_ENABLE = 'h0044;
  localparam int REG_LOG_STATUS = 'h0050;
  localparam int REG_LOG_POP = 'h0054;
  localparam int REG_TIME_US = 'h0058;
  localparam int REG_LOG_DATA = 'h0060;
  localparam int REG_COUNTERS = 'h0200;
  localparam int REG_SHADOW = 'h0400;
  localparam int REG_MODE = 'h0480;
  localparam int REG_SECURE_RANGE = 'h0490;
  localparam int COUNTER_COUNT = 15;

  // Header encodings
  localparam bit [2:0] FMT_3DW = 3'b000;
  localparam bit [2:0] FMT_4DW = 3'b001;
  localparam bit [2:0] FMT_3DW_DATA = 3'b010;
  localparam bit [2:0] FMT_4DW_DATA = 3'b011;
  localparam bit [4:0] TYPE_MEM = 5'b00000;
  localparam bit [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam bit [4:0] TYPE_IO = 5'b00010;
  localparam bit [4:0] TYPE_CFG0 = 5'b00100;
  localparam bit [4:0] TYPE_CFG1 = 5'b00101;
  localparam bit [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam bit [4:0] TYPE_SWAP = 5'b01101;
  localparam bit [4:0] TYPE_CAS = 5'b01110;
  localparam bit [4:0] TYPE_MSG_LOCAL = 5'b10100;
  localparam bit [4:0] TYPE_MSG_ROUTED = 5'b10000;

  // BAR0 map
  localparam int BAR0_DB_STATUS = 'h0000;
  localparam int BAR0_DB_MASK = 'h0004;
  localparam int BAR0_DB_RING = 'h0008;
  localparam int BAR0_DROP_COUNT = 'h000C;
  localparam int BAR0_SCRATCH = 'h0100;
  localparam int BAR0_MSIX_TABLE = 'h2000;
  localparam int BAR0_MSIX_PBA = 'h3000;

  // Counter indexes
  localparam int CNT_RX_TLP = 0;
  localparam int CNT_FWD_POSTED = 1;
  localparam int CNT_DROP_POSTED = 3;
  localparam int CNT_POISONED = 7;
  localparam int CNT_UNEXPECTED_CPL = 8;
  localparam int CNT_CPL_TIMEOUT = 9;
  localparam int CNT_OVERFLOW = 10;
  localparam int CNT_OVERFLOW_DROP = 11;
  localparam int CNT_RESET_DISCARD = 12;
  localparam int CNT_ERR_SENT = 14;

  typedef struct {
    bit [31:0] word[5];
  } audit_record_t;

  // Audit records are checked against the model as they are popped
  import "DPI-C" function int ipn_model_audit_record(
    input longint cycle,
    input int unsigned words[5]
  );

  `include "ipn_env_base.sv"
  `include "ipn_env.sv"
endpackage
