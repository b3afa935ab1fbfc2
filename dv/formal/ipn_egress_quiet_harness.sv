// Egress arbiter toward the one-way sender: once the queue offers no head, no posted
// candidate, command or discard follows

`include "ipn_defs.vh"

module ipn_egress_quiet_harness (
    input wire clk,
    input wire rst_n,

    // Cycle from which the queue toward this port offers no head
    input wire enter,

    // Every input of the arbiter is free, but for head_valid
    input wire                               head_valid,
    input wire [            `IPN_ADDR_W-1:0] head_addr,
    input wire [             `IPN_LEN_W-1:0] head_length,
    input wire [              `IPN_BE_W-1:0] head_first_be,
    input wire [              `IPN_BE_W-1:0] head_last_be,
    input wire [              `IPN_TC_W-1:0] head_tc,
    input wire [            `IPN_ATTR_W-1:0] head_attr,
    input wire [          `IPN_PQ_ROW_W-1:0] head_row,
    input wire                               head_retire,
    input wire                               flush,
    input wire [             `IPN_SEQ_W-1:0] retire_count,
    input wire [             `IPN_SEQ_W-1:0] arrival_count,
    input wire                               oneway_sender,
    input wire                               cpl_valid,
    input wire [      `IPN_CPL_STATUS_W-1:0] cpl_status,
    input wire [            `IPN_BCNT_W-1:0] cpl_byte_count,
    input wire [           `IPN_LADDR_W-1:0] cpl_lower_addr,
    input wire [             `IPN_RID_W-1:0] cpl_requester_id,
    input wire [         `IPN_REQ_TAG_W-1:0] cpl_tag,
    input wire [              `IPN_TC_W-1:0] cpl_tc,
    input wire [            `IPN_ATTR_W-1:0] cpl_attr,
    input wire [                        1:0] cpl_length,
    input wire [                       63:0] cpl_data,
    input wire                               cpl_locked,
    input wire                               cpl_stamp_en,
    input wire [             `IPN_SEQ_W-1:0] cpl_stamp,
    input wire                               piece_valid,
    input wire [            `IPN_ADDR_W-1:0] piece_addr,
    input wire [             `IPN_LEN_W-1:0] piece_length,
    input wire [              `IPN_BE_W-1:0] piece_first_be,
    input wire [              `IPN_BE_W-1:0] piece_last_be,
    input wire [             `IPN_TAG_W-1:0] piece_tag,
    input wire [              `IPN_TC_W-1:0] piece_tc,
    input wire [            `IPN_ATTR_W-1:0] piece_attr,
    input wire                               rcpl_valid,
    input wire [      `IPN_CPL_STATUS_W-1:0] rcpl_status,
    input wire [            `IPN_BCNT_W-1:0] rcpl_byte_count,
    input wire [           `IPN_LADDR_W-1:0] rcpl_lower_addr,
    input wire [             `IPN_RID_W-1:0] rcpl_requester_id,
    input wire [         `IPN_REQ_TAG_W-1:0] rcpl_tag,
    input wire [              `IPN_TC_W-1:0] rcpl_tc,
    input wire [            `IPN_ATTR_W-1:0] rcpl_attr,
    input wire [        `IPN_RCPL_LEN_W-1:0] rcpl_length,
    input wire [        `IPN_CBUF_ROW_W-1:0] rcpl_row,
    input wire [         `IPN_DW_LANE_W-1:0] rcpl_dw,
    input wire                               rcpl_poison,
    input wire [  `IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input wire                               msix_valid,
    input wire [            `IPN_ADDR_W-1:0] msix_addr,
    input wire [                       31:0] msix_data,
    input wire [        `IPN_HDR_CRED_W-1:0] partner_ph_limit,
    input wire [       `IPN_DATA_CRED_W-1:0] partner_pd_limit,
    input wire [        `IPN_HDR_CRED_W-1:0] partner_nph_limit,
    input wire [       `IPN_DATA_CRED_W-1:0] partner_npd_limit,
    input wire [        `IPN_HDR_CRED_W-1:0] partner_cplh_limit,
    input wire [       `IPN_DATA_CRED_W-1:0] partner_cpld_limit,
    input wire [      `IPN_CRED_CLASSES-1:0] partner_infinite,
    input wire [             `IPN_BUS_W-1:0] cfg_bus,
    input wire [          `IPN_DEVICE_W-1:0] cfg_device,
    input wire [             `IPN_MPS_W-1:0] cfg_mps,
    input wire                               cfg_bus_master_en,
    input wire                               cmd_ready,
    input wire                               builder_idle,
    input wire                               refund_valid,
    input wire [                        1:0] refund_ph,
    input wire [`IPN_RCPL_DATA_CRED_W:0] refund_pd
);

  // Reset: held in the first cycle only, X's own port reset free after it
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // From the cycle of the flip condition on, the queue holds only skip markers and offers
  // no head
  reg quiet_reg;
  wire quiet = quiet_reg || enter;

  always @(posedge clk) begin
    if (!started_reg) begin
      quiet_reg <= 1'b0;
    end else if (enter) begin
      quiet_reg <= 1'b1;
    end
  end

  always @* begin
    if (quiet) begin
      assume (!head_valid);
    end
  end

  // Outputs of the arbiter, which connects by name
  wire                                    cpl_ready;
  wire                                    piece_ready;
  wire                                    rcpl_ready;
  wire                                    msix_ready;
  wire                                    cmd_valid;
  wire                                    cmd_posted;
  wire [                  `IPN_HDR_W-1:0] cmd_header;
  wire                                    cmd_header_4dw;
  wire [             `IPN_RCPL_LEN_W-1:0] cmd_length;
  wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw;
  wire [                            63:0] cmd_data;
  wire                                    cmd_last_piece;
  wire [       `IPN_RCPL_DATA_CRED_W-1:0] cmd_data_credits;
  wire                                    cmd_return;
  wire                                    cmd_poison;
  wire [             `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row;
  wire [              `IPN_DW_LANE_W-1:0] cmd_cbuf_dw;
  wire                                    discard_req;

  always @(posedge clk) begin
    if (started_reg) begin
      if (quiet_reg) begin
        a_quiet_candidate : assert (!dut.posted_cand_reg);
      end
      if (quiet) begin
        a_quiet_command : assert (!cmd_posted && !discard_req);
      end
    end
  end

  ipn_tx_arbiter dut (.*);

endmodule
