// Egress builder of the one-way sender: once every returned completion it holds has read
// its rows and none is issued, the completion buffer is not read

`include "ipn_defs.vh"

module ipn_egress_buffer_harness #(
    // 0 leaves out the helper invariant, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    // Cycle of the flip condition
    input wire enter,

    // Every input of the builder is free, but for cmd_return
    input wire                                    flush,
    input wire                                    cmd_valid,
    input wire                                    cmd_posted,
    input wire [                  `IPN_HDR_W-1:0] cmd_header,
    input wire                                    cmd_header_4dw,
    input wire [             `IPN_RCPL_LEN_W-1:0] cmd_length,
    input wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw,
    input wire [                            63:0] cmd_data,
    input wire                                    cmd_last_piece,
    input wire [       `IPN_RCPL_DATA_CRED_W-1:0] cmd_data_credits,
    input wire                                    cmd_return,
    input wire                                    cmd_poison,
    input wire [             `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row,
    input wire [              `IPN_DW_LANE_W-1:0] cmd_cbuf_dw,
    input wire                                    discard_req,
    input wire [                 `IPN_DATA_W-1:0] pay_rd_data,
    input wire [                 `IPN_DATA_W-1:0] cbuf_rd_data,
    input wire                                    m_tx_ready
);

  // Reset: held in the first cycle only, X's own port reset free after it
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  reg quiet_reg;
  wire quiet = quiet_reg || enter;

  always @(posedge clk) begin
    if (!started_reg) begin
      quiet_reg <= 1'b0;
    end else begin
      quiet_reg <= quiet;
    end
  end

  // At the flip condition every returned completion the builder holds has read its rows,
  // and from then on the arbiter issues none
  wire buffer_read_idle = !dut.cbuf_fetch0 && !dut.cbuf_fetch1 && !dut.cbuf_inflight_reg;

  always @* begin
    if (enter && !quiet_reg) begin
      assume (buffer_read_idle);
    end
    if (quiet) begin
      assume (!cmd_return);
    end
  end

  // Outputs of the builder, which connects by name
  wire                            cmd_ready;
  wire                            idle;
  wire                            posted_idle;
  wire                            refund_valid;
  wire [                     1:0] refund_ph;
  wire [ `IPN_RCPL_DATA_CRED_W:0] refund_pd;
  wire                            pay_rd_en;
  wire [       `IPN_PQ_ROW_W-1:0] pay_rd_row;
  wire                            head_retire;
  wire                            head_discard;
  wire                            head_started;
  wire                            bme_discard;
  wire                            cbuf_rd_en;
  wire [     `IPN_CBUF_ROW_W-1:0] cbuf_rd_row;
  wire                            rcpl_sent;
  wire [         `IPN_DATA_W-1:0] m_tx_data;
  wire                            m_tx_valid;
  wire                            m_tx_sop;
  wire                            m_tx_eop;
  wire [           `IPN_BV_W-1:0] m_tx_byte_valid;
  wire                            m_tx_poison;

  always @(posedge clk) begin
    if (INVARIANTS != 0 && started_reg && quiet_reg) begin
      assert (buffer_read_idle);
    end
    if (started_reg && quiet) begin
      a_buffer_quiet : assert (!cbuf_rd_en);
    end
  end

  ipn_tx_builder dut (.*);

endmodule
