// Reset from an unknown start: the netlist of ipn_top begins with every register and
// macro cell at X, and its control outputs must be known once the resets are released.
`include "ipn_defs.vh"

module tb_xreset;
  localparam integer ResetCycles = 16;
  localparam integer CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always begin
    #1177 clk = 1'b1;
    #1176 clk = 1'b0;
  end

  // Control outputs
  wire                        s_host_rx_ready;
  wire                        m_host_tx_valid;
  wire                        m_host_tx_sop;
  wire                        m_host_tx_eop;
  wire [  `IPN_REL_HDR_W-1:0] host_rx_release_ph;
  wire [ `IPN_REL_DATA_W-1:0] host_rx_release_pd;
  wire [  `IPN_REL_HDR_W-1:0] host_rx_release_nph;
  wire [ `IPN_REL_DATA_W-1:0] host_rx_release_npd;
  wire                        m_host_err_valid;
  wire                        s_secure_rx_ready;
  wire                        m_secure_tx_valid;
  wire                        m_secure_tx_sop;
  wire                        m_secure_tx_eop;
  wire [  `IPN_REL_HDR_W-1:0] secure_rx_release_ph;
  wire [ `IPN_REL_DATA_W-1:0] secure_rx_release_pd;
  wire [  `IPN_REL_HDR_W-1:0] secure_rx_release_nph;
  wire [ `IPN_REL_DATA_W-1:0] secure_rx_release_npd;
  wire                        m_secure_err_valid;
  wire                        s_axil_awready;
  wire                        s_axil_wready;
  wire                        s_axil_bvalid;
  wire [                 1:0] s_axil_bresp;
  wire                        s_axil_arready;
  wire                        s_axil_rvalid;
  wire [                 1:0] s_axil_rresp;
  wire                        irq;

  // Data outputs, not judged
  wire [     `IPN_DATA_W-1:0] m_host_tx_data;
  wire [       `IPN_BV_W-1:0] m_host_tx_byte_valid;
  wire                        m_host_tx_poison;
  wire [  `IPN_HDR_CRED_W-1:0] host_rx_init_ph;
  wire [ `IPN_DATA_CRED_W-1:0] host_rx_init_pd;
  wire [  `IPN_HDR_CRED_W-1:0] host_rx_init_nph;
  wire [ `IPN_DATA_CRED_W-1:0] host_rx_init_npd;
  wire [  `IPN_HDR_CRED_W-1:0] host_rx_init_cplh;
  wire [ `IPN_DATA_CRED_W-1:0] host_rx_init_cpld;
  wire [ `IPN_ERR_TYPE_W-1:0] m_host_err_type;
  wire [      `IPN_HDR_W-1:0] m_host_err_header;
  wire [     `IPN_DATA_W-1:0] m_secure_tx_data;
  wire [       `IPN_BV_W-1:0] m_secure_tx_byte_valid;
  wire                        m_secure_tx_poison;
  wire [  `IPN_HDR_CRED_W-1:0] secure_rx_init_ph;
  wire [ `IPN_DATA_CRED_W-1:0] secure_rx_init_pd;
  wire [  `IPN_HDR_CRED_W-1:0] secure_rx_init_nph;
  wire [ `IPN_DATA_CRED_W-1:0] secure_rx_init_npd;
  wire [  `IPN_HDR_CRED_W-1:0] secure_rx_init_cplh;
  wire [ `IPN_DATA_CRED_W-1:0] secure_rx_init_cpld;
  wire [ `IPN_ERR_TYPE_W-1:0] m_secure_err_type;
  wire [      `IPN_HDR_W-1:0] m_secure_err_header;
  wire [ `IPN_AXI_DATA_W-1:0] s_axil_rdata;

  // Idle inputs: no TLP, ready outputs, link partners with their usual credits
  ipn_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_rst_n(rst_n),
      .secure_rst_n(rst_n),
      .s_host_rx_data({`IPN_DATA_W{1'b0}}),
      .s_host_rx_valid(1'b0),
      .s_host_rx_ready(s_host_rx_ready),
      .s_host_rx_sop(1'b0),
      .s_host_rx_eop(1'b0),
      .s_host_rx_byte_valid({`IPN_BV_W{1'b0}}),
      .s_host_rx_bar_hit({`IPN_BAR_HIT_W{1'b0}}),
      .s_host_rx_poison(1'b0),
      .m_host_tx_data(m_host_tx_data),
      .m_host_tx_valid(m_host_tx_valid),
      .m_host_tx_ready(1'b1),
      .m_host_tx_sop(m_host_tx_sop),
      .m_host_tx_eop(m_host_tx_eop),
      .m_host_tx_byte_valid(m_host_tx_byte_valid),
      .m_host_tx_poison(m_host_tx_poison),
      .host_partner_ph_limit({`IPN_HDR_CRED_W{1'b0}}),
      .host_partner_pd_limit({`IPN_DATA_CRED_W{1'b0}}),
      .host_partner_nph_limit({`IPN_HDR_CRED_W{1'b0}}),
      .host_partner_npd_limit({`IPN_DATA_CRED_W{1'b0}}),
      .host_partner_cplh_limit({`IPN_HDR_CRED_W{1'b0}}),
      .host_partner_cpld_limit({`IPN_DATA_CRED_W{1'b0}}),
      .host_partner_infinite({`IPN_CRED_CLASSES{1'b1}}),
      .host_rx_release_ph(host_rx_release_ph),
      .host_rx_release_pd(host_rx_release_pd),
      .host_rx_release_nph(host_rx_release_nph),
      .host_rx_release_npd(host_rx_release_npd),
      .host_rx_init_ph(host_rx_init_ph),
      .host_rx_init_pd(host_rx_init_pd),
      .host_rx_init_nph(host_rx_init_nph),
      .host_rx_init_npd(host_rx_init_npd),
      .host_rx_init_cplh(host_rx_init_cplh),
      .host_rx_init_cpld(host_rx_init_cpld),
      .host_cfg_bus({`IPN_BUS_W{1'b0}}),
      .host_cfg_device({`IPN_DEVICE_W{1'b0}}),
      .host_cfg_bar0_base({`IPN_ADDR_W{1'b0}}),
      .host_cfg_bar2_base({`IPN_ADDR_W{1'b0}}),
      .host_cfg_bar4_base({`IPN_ADDR_W{1'b0}}),
      .host_cfg_mps({`IPN_MPS_W{1'b0}}),
      .host_cfg_mrrs({`IPN_MPS_W{1'b0}}),
      .host_cfg_bus_master_en(1'b1),
      .host_cfg_msix_en(1'b0),
      .host_cfg_msix_mask(1'b0),
      .host_cfg_ext_tag_en(1'b1),
      .m_host_err_valid(m_host_err_valid),
      .m_host_err_ready(1'b1),
      .m_host_err_type(m_host_err_type),
      .m_host_err_header(m_host_err_header),
      .s_secure_rx_data({`IPN_DATA_W{1'b0}}),
      .s_secure_rx_valid(1'b0),
      .s_secure_rx_ready(s_secure_rx_ready),
      .s_secure_rx_sop(1'b0),
      .s_secure_rx_eop(1'b0),
      .s_secure_rx_byte_valid({`IPN_BV_W{1'b0}}),
      .s_secure_rx_bar_hit({`IPN_BAR_HIT_W{1'b0}}),
      .s_secure_rx_poison(1'b0),
      .m_secure_tx_data(m_secure_tx_data),
      .m_secure_tx_valid(m_secure_tx_valid),
      .m_secure_tx_ready(1'b1),
      .m_secure_tx_sop(m_secure_tx_sop),
      .m_secure_tx_eop(m_secure_tx_eop),
      .m_secure_tx_byte_valid(m_secure_tx_byte_valid),
      .m_secure_tx_poison(m_secure_tx_poison),
      .secure_partner_ph_limit({`IPN_HDR_CRED_W{1'b0}}),
      .secure_partner_pd_limit({`IPN_DATA_CRED_W{1'b0}}),
      .secure_partner_nph_limit({`IPN_HDR_CRED_W{1'b0}}),
      .secure_partner_npd_limit({`IPN_DATA_CRED_W{1'b0}}),
      .secure_partner_cplh_limit({`IPN_HDR_CRED_W{1'b0}}),
      .secure_partner_cpld_limit({`IPN_DATA_CRED_W{1'b0}}),
      .secure_partner_infinite({`IPN_CRED_CLASSES{1'b1}}),
      .secure_rx_release_ph(secure_rx_release_ph),
      .secure_rx_release_pd(secure_rx_release_pd),
      .secure_rx_release_nph(secure_rx_release_nph),
      .secure_rx_release_npd(secure_rx_release_npd),
      .secure_rx_init_ph(secure_rx_init_ph),
      .secure_rx_init_pd(secure_rx_init_pd),
      .secure_rx_init_nph(secure_rx_init_nph),
      .secure_rx_init_npd(secure_rx_init_npd),
      .secure_rx_init_cplh(secure_rx_init_cplh),
      .secure_rx_init_cpld(secure_rx_init_cpld),
      .secure_cfg_bus({`IPN_BUS_W{1'b0}}),
      .secure_cfg_device({`IPN_DEVICE_W{1'b0}}),
      .secure_cfg_bar0_base({`IPN_ADDR_W{1'b0}}),
      .secure_cfg_bar2_base({`IPN_ADDR_W{1'b0}}),
      .secure_cfg_bar4_base({`IPN_ADDR_W{1'b0}}),
      .secure_cfg_mps({`IPN_MPS_W{1'b0}}),
      .secure_cfg_mrrs({`IPN_MPS_W{1'b0}}),
      .secure_cfg_bus_master_en(1'b1),
      .secure_cfg_msix_en(1'b0),
      .secure_cfg_msix_mask(1'b0),
      .secure_cfg_ext_tag_en(1'b1),
      .m_secure_err_valid(m_secure_err_valid),
      .m_secure_err_ready(1'b1),
      .m_secure_err_type(m_secure_err_type),
      .m_secure_err_header(m_secure_err_header),
      .s_axil_awaddr({`IPN_AXI_ADDR_W{1'b0}}),
      .s_axil_awprot(3'b000),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata({`IPN_AXI_DATA_W{1'b0}}),
      .s_axil_wstrb(4'h0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr({`IPN_AXI_ADDR_W{1'b0}}),
      .s_axil_arprot(3'b000),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .irq(irq)
  );

  // Parity of the control outputs, X while any of them is unknown
  wire control_parity = ^{
    s_host_rx_ready,
    m_host_tx_valid,
    m_host_tx_sop,
    m_host_tx_eop,
    host_rx_release_ph,
    host_rx_release_pd,
    host_rx_release_nph,
    host_rx_release_npd,
    m_host_err_valid,
    s_secure_rx_ready,
    m_secure_tx_valid,
    m_secure_tx_sop,
    m_secure_tx_eop,
    secure_rx_release_ph,
    secure_rx_release_pd,
    secure_rx_release_nph,
    secure_rx_release_npd,
    m_secure_err_valid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    irq
  };

  integer cycle;
  integer unknown_cycles;

  initial begin
    unknown_cycles = 0;

    // The start must really be unknown, or the check below would prove nothing
    #10;
    if (control_parity !== 1'bx) begin
      $error("xreset: the control outputs are known before the first clock edge, so the start is not X");
      $finish;
    end

    repeat (ResetCycles) @(posedge clk);
    #100 rst_n = 1'b1;

    // First cycle out of reset and the ones after it
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (control_parity === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 8)
          $display("cycle %0d after reset: host rx_ready %b tx %b%b%b release %h %h %h %h err %b, secure rx_ready %b tx %b%b%b release %h %h %h %h err %b, axi ready/valid %b%b%b%b%b resp %b %b, irq %b",
                   cycle, s_host_rx_ready, m_host_tx_valid, m_host_tx_sop, m_host_tx_eop,
                   host_rx_release_ph, host_rx_release_pd, host_rx_release_nph,
                   host_rx_release_npd, m_host_err_valid, s_secure_rx_ready, m_secure_tx_valid,
                   m_secure_tx_sop, m_secure_tx_eop, secure_rx_release_ph, secure_rx_release_pd,
                   secure_rx_release_nph, secure_rx_release_npd, m_secure_err_valid,
                   s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                   s_axil_bresp, s_axil_rresp, irq);
      end
    end

    if (unknown_cycles != 0) begin
      $error("xreset: control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             CheckCycles);
    end else begin
      $display("xreset: every control output known in the %0d cycles after reset", CheckCycles);
    end
    $finish;
  end
endmodule
