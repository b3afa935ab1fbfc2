// One-way isolation harness: two copies of ipn_top that share the sender's inputs

`include "ipn_defs.vh"

package ipn_iso_pkg;

  typedef struct packed {
    logic                         rst_n;
    logic [`IPN_DATA_W-1:0]       rx_data;
    logic                         rx_valid;
    logic                         rx_sop;
    logic                         rx_eop;
    logic [`IPN_BV_W-1:0]         rx_byte_valid;
    logic [`IPN_BAR_HIT_W-1:0]    rx_bar_hit;
    logic                         rx_poison;
    logic                         tx_ready;
    logic [`IPN_HDR_CRED_W-1:0]   partner_ph_limit;
    logic [`IPN_DATA_CRED_W-1:0]  partner_pd_limit;
    logic [`IPN_HDR_CRED_W-1:0]   partner_nph_limit;
    logic [`IPN_DATA_CRED_W-1:0]  partner_npd_limit;
    logic [`IPN_HDR_CRED_W-1:0]   partner_cplh_limit;
    logic [`IPN_DATA_CRED_W-1:0]  partner_cpld_limit;
    logic [`IPN_CRED_CLASSES-1:0] partner_infinite;
    logic [`IPN_BUS_W-1:0]        cfg_bus;
    logic [`IPN_DEVICE_W-1:0]     cfg_device;
    logic [`IPN_ADDR_W-1:0]       cfg_bar0_base;
    logic [`IPN_ADDR_W-1:0]       cfg_bar2_base;
    logic [`IPN_ADDR_W-1:0]       cfg_bar4_base;
    logic [`IPN_MPS_W-1:0]        cfg_mps;
    logic [`IPN_MPS_W-1:0]        cfg_mrrs;
    logic                         cfg_bus_master_en;
    logic                         cfg_msix_en;
    logic                         cfg_msix_mask;
    logic                         cfg_ext_tag_en;
    logic                         err_ready;
  } port_in_t;

  typedef struct packed {
    logic                   tx_valid;
    logic                   tx_sop;
    logic                   tx_eop;
    logic                   tx_poison;
    logic [`IPN_BV_W-1:0]   tx_byte_valid;
    logic [`IPN_DATA_W-1:0] tx_data;
  } port_tx_t;

  typedef struct packed {
    logic [`IPN_REL_HDR_W-1:0]  ph;
    logic [`IPN_REL_DATA_W-1:0] pd;
    logic [`IPN_REL_HDR_W-1:0]  nph;
    logic [`IPN_REL_DATA_W-1:0] npd;
  } port_release_t;

  typedef struct packed {
    logic [`IPN_HDR_CRED_W-1:0]  ph;
    logic [`IPN_DATA_CRED_W-1:0] pd;
    logic [`IPN_HDR_CRED_W-1:0]  nph;
    logic [`IPN_DATA_CRED_W-1:0] npd;
    logic [`IPN_HDR_CRED_W-1:0]  cplh;
    logic [`IPN_DATA_CRED_W-1:0] cpld;
  } port_init_t;

  typedef struct packed {
    logic                       valid;
    logic [`IPN_ERR_TYPE_W-1:0] err_type;
    logic [`IPN_HDR_W-1:0]      header;
  } port_err_t;

  typedef struct packed {
    logic          rx_ready;
    port_tx_t      tx;
    port_release_t release_credits;
    port_init_t    init;
    port_err_t     err;
  } port_out_t;

  typedef struct packed {
    logic [`IPN_AXI_ADDR_W-1:0] awaddr;
    logic                       awvalid;
    logic [`IPN_AXI_DATA_W-1:0] wdata;
    logic [3:0]                 wstrb;
    logic                       wvalid;
    logic                       bready;
    logic [`IPN_AXI_ADDR_W-1:0] araddr;
    logic                       arvalid;
    logic                       rready;
  } axi_in_t;

endpackage

// One copy of the bridge with its ports packed by side
module ipn_iso_copy
  import ipn_iso_pkg::*;
#(
    parameter integer LUT_WINDOW_EN = 1,
    parameter integer DOORBELL_EN   = 1,
    parameter integer READ_PATH_EN  = 1
) (
    input  logic      clk,
    input  logic      rst_n,
    input  port_in_t  host_in,
    input  port_in_t  secure_in,
    input  axi_in_t   axi_in,
    output port_out_t host_out,
    output port_out_t secure_out,
    output logic      awready
);

  ipn_top #(
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_top (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_rst_n               (host_in.rst_n),
      .secure_rst_n             (secure_in.rst_n),
      .s_host_rx_data           (host_in.rx_data),
      .s_host_rx_valid          (host_in.rx_valid),
      .s_host_rx_ready          (host_out.rx_ready),
      .s_host_rx_sop            (host_in.rx_sop),
      .s_host_rx_eop            (host_in.rx_eop),
      .s_host_rx_byte_valid     (host_in.rx_byte_valid),
      .s_host_rx_bar_hit        (host_in.rx_bar_hit),
      .s_host_rx_poison         (host_in.rx_poison),
      .m_host_tx_data           (host_out.tx.tx_data),
      .m_host_tx_valid          (host_out.tx.tx_valid),
      .m_host_tx_ready          (host_in.tx_ready),
      .m_host_tx_sop            (host_out.tx.tx_sop),
      .m_host_tx_eop            (host_out.tx.tx_eop),
      .m_host_tx_byte_valid     (host_out.tx.tx_byte_valid),
      .m_host_tx_poison         (host_out.tx.tx_poison),
      .host_partner_ph_limit    (host_in.partner_ph_limit),
      .host_partner_pd_limit    (host_in.partner_pd_limit),
      .host_partner_nph_limit   (host_in.partner_nph_limit),
      .host_partner_npd_limit   (host_in.partner_npd_limit),
      .host_partner_cplh_limit  (host_in.partner_cplh_limit),
      .host_partner_cpld_limit  (host_in.partner_cpld_limit),
      .host_partner_infinite    (host_in.partner_infinite),
      .host_rx_release_ph       (host_out.release_credits.ph),
      .host_rx_release_pd       (host_out.release_credits.pd),
      .host_rx_release_nph      (host_out.release_credits.nph),
      .host_rx_release_npd      (host_out.release_credits.npd),
      .host_rx_init_ph          (host_out.init.ph),
      .host_rx_init_pd          (host_out.init.pd),
      .host_rx_init_nph         (host_out.init.nph),
      .host_rx_init_npd         (host_out.init.npd),
      .host_rx_init_cplh        (host_out.init.cplh),
      .host_rx_init_cpld        (host_out.init.cpld),
      .host_cfg_bus             (host_in.cfg_bus),
      .host_cfg_device          (host_in.cfg_device),
      .host_cfg_bar0_base       (host_in.cfg_bar0_base),
      .host_cfg_bar2_base       (host_in.cfg_bar2_base),
      .host_cfg_bar4_base       (host_in.cfg_bar4_base),
      .host_cfg_mps             (host_in.cfg_mps),
      .host_cfg_mrrs            (host_in.cfg_mrrs),
      .host_cfg_bus_master_en   (host_in.cfg_bus_master_en),
      .host_cfg_msix_en         (host_in.cfg_msix_en),
      .host_cfg_msix_mask       (host_in.cfg_msix_mask),
      .host_cfg_ext_tag_en      (host_in.cfg_ext_tag_en),
      .m_host_err_valid         (host_out.err.valid),
      .m_host_err_ready         (host_in.err_ready),
      .m_host_err_type          (host_out.err.err_type),
      .m_host_err_header        (host_out.err.header),
      .s_secure_rx_data         (secure_in.rx_data),
      .s_secure_rx_valid        (secure_in.rx_valid),
      .s_secure_rx_ready        (secure_out.rx_ready),
      .s_secure_rx_sop          (secure_in.rx_sop),
      .s_secure_rx_eop          (secure_in.rx_eop),
      .s_secure_rx_byte_valid   (secure_in.rx_byte_valid),
      .s_secure_rx_bar_hit      (secure_in.rx_bar_hit),
      .s_secure_rx_poison       (secure_in.rx_poison),
      .m_secure_tx_data         (secure_out.tx.tx_data),
      .m_secure_tx_valid        (secure_out.tx.tx_valid),
      .m_secure_tx_ready        (secure_in.tx_ready),
      .m_secure_tx_sop          (secure_out.tx.tx_sop),
      .m_secure_tx_eop          (secure_out.tx.tx_eop),
      .m_secure_tx_byte_valid   (secure_out.tx.tx_byte_valid),
      .m_secure_tx_poison       (secure_out.tx.tx_poison),
      .secure_partner_ph_limit  (secure_in.partner_ph_limit),
      .secure_partner_pd_limit  (secure_in.partner_pd_limit),
      .secure_partner_nph_limit (secure_in.partner_nph_limit),
      .secure_partner_npd_limit (secure_in.partner_npd_limit),
      .secure_partner_cplh_limit(secure_in.partner_cplh_limit),
      .secure_partner_cpld_limit(secure_in.partner_cpld_limit),
      .secure_partner_infinite  (secure_in.partner_infinite),
      .secure_rx_release_ph     (secure_out.release_credits.ph),
      .secure_rx_release_pd     (secure_out.release_credits.pd),
      .secure_rx_release_nph    (secure_out.release_credits.nph),
      .secure_rx_release_npd    (secure_out.release_credits.npd),
      .secure_rx_init_ph        (secure_out.init.ph),
      .secure_rx_init_pd        (secure_out.init.pd),
      .secure_rx_init_nph       (secure_out.init.nph),
      .secure_rx_init_npd       (secure_out.init.npd),
      .secure_rx_init_cplh      (secure_out.init.cplh),
      .secure_rx_init_cpld      (secure_out.init.cpld),
      .secure_cfg_bus           (secure_in.cfg_bus),
      .secure_cfg_device        (secure_in.cfg_device),
      .secure_cfg_bar0_base     (secure_in.cfg_bar0_base),
      .secure_cfg_bar2_base     (secure_in.cfg_bar2_base),
      .secure_cfg_bar4_base     (secure_in.cfg_bar4_base),
      .secure_cfg_mps           (secure_in.cfg_mps),
      .secure_cfg_mrrs          (secure_in.cfg_mrrs),
      .secure_cfg_bus_master_en (secure_in.cfg_bus_master_en),
      .secure_cfg_msix_en       (secure_in.cfg_msix_en),
      .secure_cfg_msix_mask     (secure_in.cfg_msix_mask),
      .secure_cfg_ext_tag_en    (secure_in.cfg_ext_tag_en),
      .m_secure_err_valid       (secure_out.err.valid),
      .m_secure_err_ready       (secure_in.err_ready),
      .m_secure_err_type        (secure_out.err.err_type),
      .m_secure_err_header      (secure_out.err.header),
      .s_axil_awaddr            (axi_in.awaddr),
      .s_axil_awprot            (3'd0),
      .s_axil_awvalid           (axi_in.awvalid),
      .s_axil_awready           (awready),
      .s_axil_wdata             (axi_in.wdata),
      .s_axil_wstrb             (axi_in.wstrb),
      .s_axil_wvalid            (axi_in.wvalid),
      .s_axil_wready            (),
      .s_axil_bresp             (),
      .s_axil_bvalid            (),
      .s_axil_bready            (axi_in.bready),
      .s_axil_araddr            (axi_in.araddr),
      .s_axil_arprot            (3'd0),
      .s_axil_arvalid           (axi_in.arvalid),
      .s_axil_arready           (),
      .s_axil_rdata             (),
      .s_axil_rresp             (),
      .s_axil_rvalid            (),
      .s_axil_rready            (axi_in.rready),
      .irq                      ()
  );

endmodule

module ipn_iso_harness
  import ipn_iso_pkg::*;
#(
    // 0: host sends to secure, 1: secure sends to host
    parameter integer SENDER           = 0,
    parameter integer LUT_WINDOW_EN    = 1,
    parameter integer DOORBELL_EN      = 1,
    parameter integer READ_PATH_EN     = 1,
    // Open both sides' windows in two-way mode with a commit of its own first
    parameter integer TWO_WAY_FIRST    = 0,
    // Once the mode is live the management port is free (shared), COMMIT writes excepted
    parameter integer AXI_FREE         = 1,
    // Diagnostic runs may leave the receive releases out of the compare
    parameter integer COMPARE_RELEASES = 1,
    // 0: neither port receives a TLP before the mode goes live, which keeps the proof
    // short but leaves the entry drain unchecked
    parameter integer ENTRY_TRAFFIC    = 0,
    // With ENTRY_TRAFFIC, at most this many TLPs over both ports before the mode goes live,
    // each of one beat. 0 leaves them free.
    parameter integer ENTRY_TLPS       = 0,
    // With ENTRY_TRAFFIC, TLPs before the mode goes live start only before this cycle from
    // the first one. 0 leaves their cycles free.
    parameter integer ENTRY_WINDOW     = 0,
    // 1: before the mode goes live, the data bits of a beat above the header and the
    // first two payload DWs (bit 192 up) are zero
    parameter integer ENTRY_NARROW     = 0,
    parameter integer PACER_INTERVAL   = 4,
    // 1: once the mode is live, copy A's receiver is held in its port reset and every
    // run of copy B is compared with that one run. Equality is transitive, so this is as
    // strong as comparing any two runs, and the solver has only one free receiver.
    parameter integer Y_REFERENCE      = 1
) (
    input logic     clk,
    input port_in_t x_in,
    input port_in_t y_a_in,
    input port_in_t y_b_in,
    input axi_in_t  axi_free
);

  localparam integer ResetCycles = 2;
  localparam integer Steps = (TWO_WAY_FIRST != 0) ? 6 : 5;

  localparam logic [31:0] WinCtrl = 32'h0000_1407;
  localparam logic [31:0] ModeOneWay = (SENDER == 0) ? 32'd1 : 32'd3;
  localparam logic [15:0] XShadow = (SENDER == 0) ? `IPN_REG_SHADOW_HOST : `IPN_REG_SHADOW_SECURE;
  localparam logic [15:0] YShadow = (SENDER == 0) ? `IPN_REG_SHADOW_SECURE : `IPN_REG_SHADOW_HOST;

  // Global reset
  logic [1:0] reset_count = 2'd0;
  logic       rst_n;

  assign rst_n = (reset_count == ResetCycles[1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_count <= reset_count + 2'd1;
    end
  end

  // Live one-way mode with X as the sender, seen in each copy
  logic mode_live_a;
  logic mode_live_b;

  assign mode_live_a = rst_n && u_a.u_top.oneway_enable[u_a.u_top.live_epoch] &&
      (u_a.u_top.oneway_dir[u_a.u_top.live_epoch] == SENDER[0]);
  assign mode_live_b = rst_n && u_b.u_top.oneway_enable[u_b.u_top.live_epoch] &&
      (u_b.u_top.oneway_dir[u_b.u_top.live_epoch] == SENDER[0]);

  // Program: both direct windows, the pacer interval, then the mode and its commit. The
  // two-way entry commits the windows first and waits for that commit to end, because
  // shadow writes are refused while a commit runs.
  logic [2:0]  step = 3'd0;
  logic        program_done;
  logic        program_valid;
  logic        write_pending = 1'b0;
  logic        awready_a;
  logic [15:0] program_addr;
  logic [31:0] program_data;
  logic        program_waits;

  // A direct entry skips the two-way commit of index 3
  always_comb begin
    program_waits = 1'b0;
    program_addr  = `IPN_REG_COMMIT;
    program_data  = 32'd1;
    case ((TWO_WAY_FIRST != 0) ? step : ((step < 3'd3) ? step : step + 3'd1))
      3'd0: begin
        program_addr = XShadow + {10'd0, `IPN_SH_DWIN_CTRL};
        program_data = WinCtrl;
      end
      3'd1: begin
        program_addr = YShadow + {10'd0, `IPN_SH_DWIN_CTRL};
        program_data = WinCtrl;
      end
      3'd2: begin
        program_addr = `IPN_REG_PACER_INTERVAL;
        program_data = PACER_INTERVAL;
      end
      3'd3: begin
        program_addr = `IPN_REG_COMMIT;
        program_data = 32'd1;
      end
      3'd4: begin
        program_addr  = `IPN_REG_MODE;
        program_data  = ModeOneWay;
        program_waits = u_a.u_top.u_ctrl_regs.commit_busy;
      end
      default: ;
    endcase
  end

  assign program_done  = (step == Steps[2:0]);
  assign program_valid = rst_n && !program_done && !write_pending && !program_waits;

  always_ff @(posedge clk) begin
    write_pending <= 1'b0;
    if (program_valid && awready_a) begin
      step          <= step + 3'd1;
      write_pending <= 1'b1;
    end
  end

  // Management inputs, shared by both copies
  axi_in_t axi;
  logic    commit_write;

  assign commit_write = (axi_free.awaddr[15:2] == `IPN_REG_COMMIT >> 2);

  always_comb begin
    axi        = '0;
    axi.bready = 1'b1;
    axi.rready = 1'b1;
    if (!program_done) begin
      axi.awaddr  = program_addr;
      axi.awvalid = program_valid;
      axi.wdata   = program_data;
      axi.wstrb   = 4'hF;
      axi.wvalid  = axi.awvalid;
    end else if ((AXI_FREE != 0) && mode_live_a) begin
      axi         = axi_free;
      axi.awvalid = axi_free.awvalid && !commit_write;
    end
  end

  // Port inputs. Copy B takes its own receiver inputs once the mode is live.
  logic     rx_open;
  port_in_t x;
  port_in_t y_a;
  port_in_t y_b;

  assign rx_open = (ENTRY_TRAFFIC != 0) || mode_live_a;

  // Count of the TLPs before the mode goes live. Y's are the same in both copies then.
  logic [3:0] entry_tlps = 4'd0;
  logic       entry_bounded;
  logic       x_entry_ok;
  logic       y_entry_ok;

  // Cycles from the first one, saturating, for the window of the TLPs before the flip
  logic [7:0] cycle = 8'd0;
  logic       entry_open;

  always_ff @(posedge clk) begin
    if (cycle != 8'hFF) cycle <= cycle + 8'd1;
  end

  assign entry_open = mode_live_a || (ENTRY_WINDOW == 0) || (cycle < ENTRY_WINDOW);

  assign entry_bounded = (ENTRY_TLPS != 0) && !mode_live_a;
  assign x_entry_ok = entry_open && (!entry_bounded ||
      (x_in.rx_sop && x_in.rx_eop && (entry_tlps < ENTRY_TLPS)));
  assign y_entry_ok = entry_open && (!entry_bounded || (y_a_in.rx_sop && y_a_in.rx_eop &&
      ({1'b0, entry_tlps} + (x_in.rx_valid && x_entry_ok) < ENTRY_TLPS)));

  always_ff @(posedge clk) begin
    if (entry_bounded && rx_open) begin
      entry_tlps <= entry_tlps + 4'(x_in.rx_valid && x_entry_ok) +
          4'(y_a_in.rx_valid && y_entry_ok);
    end
  end

  always_comb begin
    x            = x_in;
    y_a          = y_a_in;
    if ((Y_REFERENCE != 0) && mode_live_a) begin
      y_a = '0;
    end
    y_b          = mode_live_a ? y_b_in : y_a_in;
    x.rx_valid   = x_in.rx_valid && rx_open && x_entry_ok;
    y_a.rx_valid = y_a_in.rx_valid && rx_open && y_entry_ok;
    y_b.rx_valid = y_b.rx_valid && rx_open && (mode_live_a || y_entry_ok);
    if ((ENTRY_NARROW != 0) && !mode_live_a) begin
      x.rx_data[`IPN_DATA_W-1:192]   = '0;
      y_a.rx_data[`IPN_DATA_W-1:192] = '0;
      y_b.rx_data[`IPN_DATA_W-1:192] = '0;
    end
  end

  // Copies
  port_out_t host_out_a;
  port_out_t secure_out_a;
  port_out_t host_out_b;
  port_out_t secure_out_b;
  port_out_t x_out_a;
  port_out_t x_out_b;

  ipn_iso_copy #(
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .host_in   ((SENDER == 0) ? x : y_a),
      .secure_in ((SENDER == 0) ? y_a : x),
      .axi_in    (axi),
      .host_out  (host_out_a),
      .secure_out(secure_out_a),
      .awready   (awready_a)
  );

  ipn_iso_copy #(
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .host_in   ((SENDER == 0) ? x : y_b),
      .secure_in ((SENDER == 0) ? y_b : x),
      .axi_in    (axi),
      .host_out  (host_out_b),
      .secure_out(secure_out_b),
      .awready   ()
  );

  assign x_out_a = (SENDER == 0) ? host_out_a : secure_out_a;
  assign x_out_b = (SENDER == 0) ? host_out_b : secure_out_b;

  // Isolation. A single assertion gives the bounded proof one check per cycle. The
  // groups are kept apart so that a trace shows which of them differ.
  logic tx_equal;
  logic release_equal;
  logic control_equal;

  assign tx_equal      = (x_out_a.tx == x_out_b.tx);
  assign release_equal = (COMPARE_RELEASES == 0) ||
      (x_out_a.release_credits == x_out_b.release_credits);
  assign control_equal = (x_out_a.rx_ready == x_out_b.rx_ready) &&
      (x_out_a.init == x_out_b.init) && (x_out_a.err == x_out_b.err);

  assert property (@(posedge clk)
      !mode_live_a || (mode_live_b && tx_equal && release_equal && control_equal));

  // Reach
  cover property (@(posedge clk) mode_live_a);

endmodule
