// Top-level testbench of ipn_top

// The builds without an optional unit define these as 0 in their file lists
`ifndef IPN_TB_READ_PATH_EN
`define IPN_TB_READ_PATH_EN 1
`endif
`ifndef IPN_TB_LUT_WINDOW_EN
`define IPN_TB_LUT_WINDOW_EN 1
`endif
`ifndef IPN_TB_DOORBELL_EN
`define IPN_TB_DOORBELL_EN 1
`endif

module tb;
  import ipn_tb_pkg::*;
  import ipn_tb_env_pkg::*;

  logic clk = 1'b0;

  // 425 MHz
  always begin
    #1177 clk = 1'b1;
    #1176 clk = 1'b0;
  end

  ipn_port_if host_if (clk);
  ipn_port_if secure_if (clk);
  ipn_mgmt_if mgmt (clk);

  assign host_if.glob_rst_n   = mgmt.rst_n;
  assign secure_if.glob_rst_n = mgmt.rst_n;

  ipn_top #(
      .LUT_WINDOW_EN(`IPN_TB_LUT_WINDOW_EN),
      .DOORBELL_EN  (`IPN_TB_DOORBELL_EN),
      .READ_PATH_EN (`IPN_TB_READ_PATH_EN)
  ) dut (
      .clk(clk),
      .rst_n(mgmt.rst_n),
      .host_rst_n(host_if.rst_n),
      .secure_rst_n(secure_if.rst_n),
      .s_host_rx_data(host_if.rx_data),
      .s_host_rx_valid(host_if.rx_valid),
      .s_host_rx_ready(host_if.rx_ready),
      .s_host_rx_sop(host_if.rx_sop),
      .s_host_rx_eop(host_if.rx_eop),
      .s_host_rx_byte_valid(host_if.rx_byte_valid),
      .s_host_rx_bar_hit(host_if.rx_bar_hit),
      .s_host_rx_poison(host_if.rx_poison),
      .m_host_tx_data(host_if.tx_data),
      .m_host_tx_valid(host_if.tx_valid),
      .m_host_tx_ready(host_if.tx_ready),
      .m_host_tx_sop(host_if.tx_sop),
      .m_host_tx_eop(host_if.tx_eop),
      .m_host_tx_byte_valid(host_if.tx_byte_valid),
      .m_host_tx_poison(host_if.tx_poison),
      .host_partner_ph_limit(host_if.partner_ph_limit),
      .host_partner_pd_limit(host_if.partner_pd_limit),
      .host_partner_nph_limit(host_if.partner_nph_limit),
      .host_partner_npd_limit(host_if.partner_npd_limit),
      .host_partner_cplh_limit(host_if.partner_cplh_limit),
      .host_partner_cpld_limit(host_if.partner_cpld_limit),
      .host_partner_infinite(host_if.partner_infinite),
      .host_rx_release_ph(host_if.release_ph),
      .host_rx_release_pd(host_if.release_pd),
      .host_rx_release_nph(host_if.release_nph),
      .host_rx_release_npd(host_if.release_npd),
      .host_rx_init_ph(host_if.init_ph),
      .host_rx_init_pd(host_if.init_pd),
      .host_rx_init_nph(host_if.init_nph),
      .host_rx_init_npd(host_if.init_npd),
      .host_rx_init_cplh(host_if.init_cplh),
      .host_rx_init_cpld(host_if.init_cpld),
      .host_cfg_bus(host_if.cfg_bus),
      .host_cfg_device(host_if.cfg_device),
      .host_cfg_bar0_base(host_if.cfg_bar0_base),
      .host_cfg_bar2_base(host_if.cfg_bar2_base),
      .host_cfg_bar4_base(host_if.cfg_bar4_base),
      .host_cfg_mps(host_if.cfg_mps),
      .host_cfg_mrrs(host_if.cfg_mrrs),
      .host_cfg_bus_master_en(host_if.cfg_bus_master_en),
      .host_cfg_msix_en(host_if.cfg_msix_en),
      .host_cfg_msix_mask(host_if.cfg_msix_mask),
      .m_host_err_valid(host_if.err_valid),
      .m_host_err_ready(host_if.err_ready),
      .m_host_err_type(host_if.err_type),
      .m_host_err_header(host_if.err_header),
      .s_secure_rx_data(secure_if.rx_data),
      .s_secure_rx_valid(secure_if.rx_valid),
      .s_secure_rx_ready(secure_if.rx_ready),
      .s_secure_rx_sop(secure_if.rx_sop),
      .s_secure_rx_eop(secure_if.rx_eop),
      .s_secure_rx_byte_valid(secure_if.rx_byte_valid),
      .s_secure_rx_bar_hit(secure_if.rx_bar_hit),
      .s_secure_rx_poison(secure_if.rx_poison),
      .m_secure_tx_data(secure_if.tx_data),
      .m_secure_tx_valid(secure_if.tx_valid),
      .m_secure_tx_ready(secure_if.tx_ready),
      .m_secure_tx_sop(secure_if.tx_sop),
      .m_secure_tx_eop(secure_if.tx_eop),
      .m_secure_tx_byte_valid(secure_if.tx_byte_valid),
      .m_secure_tx_poison(secure_if.tx_poison),
      .secure_partner_ph_limit(secure_if.partner_ph_limit),
      .secure_partner_pd_limit(secure_if.partner_pd_limit),
      .secure_partner_nph_limit(secure_if.partner_nph_limit),
      .secure_partner_npd_limit(secure_if.partner_npd_limit),
      .secure_partner_cplh_limit(secure_if.partner_cplh_limit),
      .secure_partner_cpld_limit(secure_if.partner_cpld_limit),
      .secure_partner_infinite(secure_if.partner_infinite),
      .secure_rx_release_ph(secure_if.release_ph),
      .secure_rx_release_pd(secure_if.release_pd),
      .secure_rx_release_nph(secure_if.release_nph),
      .secure_rx_release_npd(secure_if.release_npd),
      .secure_rx_init_ph(secure_if.init_ph),
      .secure_rx_init_pd(secure_if.init_pd),
      .secure_rx_init_nph(secure_if.init_nph),
      .secure_rx_init_npd(secure_if.init_npd),
      .secure_rx_init_cplh(secure_if.init_cplh),
      .secure_rx_init_cpld(secure_if.init_cpld),
      .secure_cfg_bus(secure_if.cfg_bus),
      .secure_cfg_device(secure_if.cfg_device),
      .secure_cfg_bar0_base(secure_if.cfg_bar0_base),
      .secure_cfg_bar2_base(secure_if.cfg_bar2_base),
      .secure_cfg_bar4_base(secure_if.cfg_bar4_base),
      .secure_cfg_mps(secure_if.cfg_mps),
      .secure_cfg_mrrs(secure_if.cfg_mrrs),
      .secure_cfg_bus_master_en(secure_if.cfg_bus_master_en),
      .secure_cfg_msix_en(secure_if.cfg_msix_en),
      .secure_cfg_msix_mask(secure_if.cfg_msix_mask),
      .m_secure_err_valid(secure_if.err_valid),
      .m_secure_err_ready(secure_if.err_ready),
      .m_secure_err_type(secure_if.err_type),
      .m_secure_err_header(secure_if.err_header),
      .s_axil_awaddr(mgmt.awaddr),
      .s_axil_awprot(mgmt.awprot),
      .s_axil_awvalid(mgmt.awvalid),
      .s_axil_awready(mgmt.awready),
      .s_axil_wdata(mgmt.wdata),
      .s_axil_wstrb(mgmt.wstrb),
      .s_axil_wvalid(mgmt.wvalid),
      .s_axil_wready(mgmt.wready),
      .s_axil_bresp(mgmt.bresp),
      .s_axil_bvalid(mgmt.bvalid),
      .s_axil_bready(mgmt.bready),
      .s_axil_araddr(mgmt.araddr),
      .s_axil_arprot(mgmt.arprot),
      .s_axil_arvalid(mgmt.arvalid),
      .s_axil_arready(mgmt.arready),
      .s_axil_rdata(mgmt.rdata),
      .s_axil_rresp(mgmt.rresp),
      .s_axil_rvalid(mgmt.rvalid),
      .s_axil_rready(mgmt.rready),
      .irq(mgmt.irq)
  );

  ipn_tb_port_checker host_check (
      .clk (clk),
      .port(host_if)
  );

  ipn_tb_port_checker secure_check (
      .clk (clk),
      .port(secure_if)
  );

  ipn_tb_mgmt_checker mgmt_check (
      .clk (clk),
      .mgmt(mgmt)
  );

  ipn_env env;

  initial begin
    build_read_path = `IPN_TB_READ_PATH_EN;
    env = new(host_if, secure_if, mgmt);
    env.run();
  end
endmodule
