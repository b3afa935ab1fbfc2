// Read path proof: once empty with no read pushed, it stays empty and sends nothing

`include "ipn_defs.vh"

module ipn_read_quiet_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire req_port_rst_n,
    input wire cpl_port_rst_n,
    input wire quiet_in,

    input wire                   np_push_valid,
    input wire [`IPN_ADDR_W-1:0] np_push_addr,
    input wire [ `IPN_LEN_W-1:0] np_push_length,
    input wire [  `IPN_BE_W-1:0] np_push_first_be,
    input wire [  `IPN_BE_W-1:0] np_push_last_be,
    input wire [ `IPN_RID_W-1:0] np_push_requester_id,
    input wire [ `IPN_TAG_W-1:0] np_push_tag,
    input wire [  `IPN_TC_W-1:0] np_push_tc,
    input wire [`IPN_ATTR_W-1:0] np_push_attr,
    input wire [ `IPN_SEQ_W-1:0] np_push_stamp,
    input wire                   np_push_window,
    input wire                   np_push_epoch,

    input wire [`IPN_SEQ_W-1:0] fwd_retire_count,
    input wire [`IPN_SEQ_W-1:0] fwd_arrival_count,
    input wire [`IPN_SEQ_W-1:0] ret_retire_count,
    input wire [`IPN_SEQ_W-1:0] ret_arrival_count,

    input wire [  `IPN_MRRS_W-1:0] cpl_cfg_mrrs,
    input wire                     cpl_cfg_bus_master_en,
    input wire                     cpl_cfg_ext_tag_en,
    input wire [   `IPN_BUS_W-1:0] cpl_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cpl_cfg_device,
    input wire [   `IPN_MPS_W-1:0] req_cfg_mps,
    input wire                     containment,
    input wire                     us_tick,
    input wire [    `IPN_US_W-1:0] time_us,
    input wire [    `IPN_US_W-1:0] cpl_timeout_us,

    input wire piece_ready,

    input wire                   cpl_beat_valid,
    input wire                   cpl_beat_sop,
    input wire                   cpl_beat_eop,
    input wire [`IPN_DATA_W-1:0] cpl_beat_data,
    input wire [  `IPN_BV_W-1:0] cpl_beat_byte_valid,
    input wire                   cpl_valid,
    input wire [ `IPN_HDR_W-1:0] cpl_header,
    input wire                   cpl_poisoned,
    input wire                   cpl_malformed,
    input wire [ `IPN_SEQ_W-1:0] cpl_stamp,

    input wire                       rcpl_ready,
    input wire                       rcpl_sent,
    input wire                       cbuf_rd_en,
    input wire [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row
);

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Port resets as the direction forms them
  wire req_rst_n = rst_n & req_port_rst_n;
  wire cpl_rst_n = rst_n & cpl_port_rst_n;

  wire quiet;
  reg  quiet_past_reg;
  wire empty;

  always @(posedge clk) quiet_past_reg <= rst_n & quiet;

  wire                             np_release_valid;
  wire                             piece_valid;
  wire [          `IPN_ADDR_W-1:0] piece_addr;
  wire [           `IPN_LEN_W-1:0] piece_length;
  wire [            `IPN_BE_W-1:0] piece_first_be;
  wire [            `IPN_BE_W-1:0] piece_last_be;
  wire [           `IPN_TAG_W-1:0] piece_tag;
  wire [            `IPN_TC_W-1:0] piece_tc;
  wire [          `IPN_ATTR_W-1:0] piece_attr;
  wire                             rcpl_valid;
  wire [    `IPN_CPL_STATUS_W-1:0] rcpl_status;
  wire [          `IPN_BCNT_W-1:0] rcpl_byte_count;
  wire [         `IPN_LADDR_W-1:0] rcpl_lower_addr;
  wire [           `IPN_RID_W-1:0] rcpl_requester_id;
  wire [           `IPN_TAG_W-1:0] rcpl_tag;
  wire [            `IPN_TC_W-1:0] rcpl_tc;
  wire [          `IPN_ATTR_W-1:0] rcpl_attr;
  wire [      `IPN_RCPL_LEN_W-1:0] rcpl_length;
  wire [      `IPN_CBUF_ROW_W-1:0] rcpl_row;
  wire [       `IPN_DW_LANE_W-1:0] rcpl_dw;
  wire                             rcpl_poison;
  wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits;
  wire [          `IPN_DATA_W-1:0] cbuf_rd_data;
  wire                             ev_cpl_valid;
  wire [      `IPN_ERR_TYPE_W-1:0] ev_cpl_err_type;
  wire [        `IPN_REASON_W-1:0] ev_cpl_reason;
  wire [           `IPN_HDR_W-1:0] ev_cpl_header;
  wire                             ev_cpl_epoch;
  wire                             ev_timeout_valid;
  wire [           `IPN_HDR_W-1:0] ev_timeout_header;
  wire                             ev_timeout_epoch;
  wire                             ev_abort_valid;
  wire [           `IPN_HDR_W-1:0] ev_abort_header;
  wire                             ev_abort_epoch;
  wire [         `IPN_WINDOWS-1:0] win_busy;

  ipn_read_path_quiet #(
      .INVARIANTS(INVARIANTS)
  ) u_path (
      .*
  );

  always @(posedge clk) begin
    if (rst_n && (INVARIANTS != 0)) begin
      a_inv_window : assert (!quiet_past_reg || quiet);
    end
  end

  // Fields of the returned completion and the abort event, a cycle ago
  localparam integer KeptW = `IPN_CPL_STATUS_W + `IPN_BCNT_W + `IPN_LADDR_W + `IPN_RID_W +
      `IPN_TAG_W + `IPN_TC_W + `IPN_ATTR_W + `IPN_RCPL_LEN_W + `IPN_CBUF_ROW_W +
      `IPN_DW_LANE_W + 1 + `IPN_RCPL_DATA_CRED_W + `IPN_HDR_W + 1;

  wire [KeptW-1:0] kept = {
    rcpl_status,
    rcpl_byte_count,
    rcpl_lower_addr,
    rcpl_requester_id,
    rcpl_tag,
    rcpl_tc,
    rcpl_attr,
    rcpl_length,
    rcpl_row,
    rcpl_dw,
    rcpl_poison,
    rcpl_data_credits,
    ev_abort_header,
    ev_abort_epoch
  };
  reg [KeptW-1:0] kept_reg;

  always @(posedge clk) kept_reg <= kept;

  // Properties: from the window's first cycle on, no piece, returned completion, credit
  // release, abort or timeout, and the path stays empty
  always @(posedge clk) begin
    if (rst_n && quiet) begin
      a_quiet_outputs :
      assert (empty && !piece_valid && !ev_timeout_valid && !rcpl_valid &&
                                !np_release_valid && !ev_abort_valid);
    end
    // From the second cycle on, the fields of the returned completion and of the abort event
    // keep their values
    if (rst_n && quiet_past_reg) begin
      a_quiet_fields_kept : assert (kept == kept_reg);
    end
    // A completion that arrives in the window finds no piece, so it is reported as
    // unexpected, with epoch 0
    if (rst_n && quiet_past_reg && ev_cpl_valid) begin
      a_quiet_cpl_unexpected :
      assert ((ev_cpl_err_type == `IPN_ERR_UNEXPECTED_CPL) &&
                                       (ev_cpl_reason == `IPN_REASON_UNEXPECTED_CPL) &&
                                       !ev_cpl_epoch);
    end
  end

endmodule
