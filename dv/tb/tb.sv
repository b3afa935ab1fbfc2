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
  import ipn_tests_pkg::*;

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

  ipn_tb_dut #(
      .LUT_WINDOW_EN(`IPN_TB_LUT_WINDOW_EN),
      .DOORBELL_EN  (`IPN_TB_DOORBELL_EN),
      .READ_PATH_EN (`IPN_TB_READ_PATH_EN)
  ) dut (
      .clk      (clk),
      .host_if  (host_if),
      .secure_if(secure_if),
      .mgmt     (mgmt)
  );

  logic [1:0] entry_pending;

  ipn_tb_entry_watch entry_watch (
      .clk          (clk),
      .mgmt         (mgmt),
      .entry_pending(entry_pending)
  );

  ipn_tb_port_checker host_check (
      .clk          (clk),
      .port         (host_if),
      .entry_pending(entry_pending[0])
  );

  ipn_tb_port_checker secure_check (
      .clk          (clk),
      .port         (secure_if),
      .entry_pending(entry_pending[1])
  );

  ipn_tb_tag_checker #(
      .PORT(PORT_HOST)
  ) host_tags (
      .clk  (clk),
      .port (host_if),
      .other(secure_if),
      .mgmt (mgmt)
  );

  ipn_tb_tag_checker #(
      .PORT(PORT_SECURE)
  ) secure_tags (
      .clk  (clk),
      .port (secure_if),
      .other(host_if),
      .mgmt (mgmt)
  );

  ipn_tb_mgmt_checker mgmt_check (
      .clk (clk),
      .mgmt(mgmt)
  );

  ipn_env env;

  initial begin
    build_read_path = `IPN_TB_READ_PATH_EN;
    env = make_env(host_if, secure_if, mgmt);
    env.run();
  end
endmodule
