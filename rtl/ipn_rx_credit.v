// Receive-credit releases and initial credits of one port

`include "ipn_defs.vh"

module ipn_rx_credit (
    input wire clk,
    input wire rst_n,

    input wire                            posted_release_valid,
    input wire [      `IPN_REL_HDR_W-1:0] posted_release_ph,
    input wire [     `IPN_REL_DATA_W-1:0] posted_release_pd,
    input wire                            np_release_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits,
    input wire                            read_release_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                            rx_posted_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits,
    input wire                            rx_posted_has_entry,

    // one-way pacer
    input  wire        oneway_sender,
    input  wire        pacer_stop,
    input  wire [ 7:0] pacer_header_credits,
    input  wire [11:0] pacer_data_credits,
    input  wire [15:0] pacer_interval,
    output wire        exit_ready,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire [  `IPN_REL_HDR_W-1:0] rx_release_ph,
    output wire [ `IPN_REL_DATA_W-1:0] rx_release_pd,
    output wire [  `IPN_REL_HDR_W-1:0] rx_release_nph,
    output wire [ `IPN_REL_DATA_W-1:0] rx_release_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_ph,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_pd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_nph,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_npd,
    output wire [ `IPN_HDR_CRED_W-1:0] rx_init_cplh,
    output wire [`IPN_DATA_CRED_W-1:0] rx_init_cpld
);

  // Posted release path
  // The one-way pacer takes over this block, so it stays apart from the rest.
  wire [ `IPN_REL_HDR_W-1:0] posted_ph_next = posted_release_valid ? posted_release_ph : 0;
  wire [`IPN_REL_DATA_W-1:0] posted_pd_next = posted_release_valid ? posted_release_pd : 0;

  // Non-posted release path
  // A forwarded read releases its header from the read path, a local completion from the
  // local completer, and both may come in one cycle. Reads carry no data.
  wire [ `IPN_REL_HDR_W-1:0] np_ph_next;
  wire [`IPN_REL_DATA_W-1:0] np_pd_next;

  assign np_ph_next = {{(`IPN_REL_HDR_W - 1) {1'b0}}, np_release_valid} +
      {{(`IPN_REL_HDR_W - 1) {1'b0}}, read_release_valid};
  assign np_pd_next = np_release_valid ? {3'd0, np_release_data_credits} : 12'd0;

  // Release registers
  reg [ `IPN_REL_HDR_W-1:0] release_ph_reg;
  reg [`IPN_REL_DATA_W-1:0] release_pd_reg;
  reg [ `IPN_REL_HDR_W-1:0] release_nph_reg;
  reg [`IPN_REL_DATA_W-1:0] release_npd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_ph_reg  <= 0;
      release_pd_reg  <= 0;
      release_nph_reg <= 0;
      release_npd_reg <= 0;
    end else begin
      release_ph_reg  <= posted_ph_next;
      release_pd_reg  <= posted_pd_next;
      release_nph_reg <= np_ph_next;
      release_npd_reg <= np_pd_next;
    end
  end

  assign rx_release_ph  = release_ph_reg;
  assign rx_release_pd  = release_pd_reg;
  assign rx_release_nph = release_nph_reg;
  assign rx_release_npd = release_npd_reg;

  assign exit_ready     = 1'b1;

  // Advertised credits
  assign rx_init_ph     = `IPN_INIT_PH;
  assign rx_init_pd     = `IPN_INIT_PD;
  assign rx_init_nph    = `IPN_INIT_NPH;
  assign rx_init_npd    = `IPN_INIT_NPD;
  assign rx_init_cplh   = `IPN_INIT_CPLH;
  assign rx_init_cpld   = `IPN_INIT_CPLD;

endmodule
