// Unit testbench of the control registers, commit sequencer and error unit

`include "ipn_defs.vh"

module tb;

  localparam integer Ranges = `IPN_SECURE_RANGES;
  localparam integer PageWidth = `IPN_PAGE_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic host_port_rst_n = 1'b1;
  logic secure_port_rst_n = 1'b1;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_equal(input string what, input logic [127:0] got,
                              input logic [127:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // ------------------------------------------------------------------
  // DUT signals
  logic [15:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = 4'hF;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b1;
  logic [15:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b1;

  logic live_epoch;
  logic [1:0] host_dwin_enable, host_dwin_allow_posted, host_dwin_allow_np;
  logic [11:0] host_dwin_size;
  logic [127:0] host_dwin_target;
  logic [1:0] secure_dwin_enable, secure_dwin_allow_posted, secure_dwin_allow_np;
  logic [11:0] secure_dwin_size;
  logic [127:0] secure_dwin_target;
  logic [1:0] oneway_enable, oneway_dir;
  logic [2*Ranges-1:0] secure_range_enable;
  logic [2*Ranges*PageWidth-1:0] secure_range_base, secure_range_limit;
  logic lock;
  logic [15:0] cpl_timeout_us;
  logic [9:0] tick_div;
  logic [31:0] pacer_credits;
  logic [15:0] pacer_interval;
  logic [31:0] contain_mask;
  logic contain_exit;
  logic containment;
  logic [4:0] contain_cause;
  logic [`IPN_CNT_COUNT*32-1:0] host_counters, secure_counters;
  logic [`IPN_CNT_COUNT-1:0] host_counter_clear, secure_counter_clear;
  logic [7:0] err_irq_events;
  logic [7:0] extra_irq_events = '0;
  logic [8:0] log_count = '0;
  logic [15:0] log_dropped = '0;
  logic [255:0] log_data = '0;
  logic log_pop;
  logic irq;

  logic host_ev_valid = 0, secure_ev_valid = 0;
  logic [4:0] host_ev_err_type = 0, secure_ev_err_type = 0;
  logic [3:0] host_ev_reason = 0, secure_ev_reason = 0;
  logic host_ev_posted = 0, secure_ev_posted = 0;
  logic host_ev_forwarded = 0, secure_ev_forwarded = 0;
  logic [127:0] host_ev_header = 0, secure_ev_header = 0;
  logic host_cpl_valid = 0, secure_cpl_valid = 0;
  logic [127:0] host_cpl_header = 0, secure_cpl_header = 0;
  logic host_cpl_malformed = 0, secure_cpl_malformed = 0;
  logic h2s_discard_valid = 0, s2h_discard_valid = 0;
  logic [6:0] h2s_discard_count = 0, s2h_discard_count = 0;
  logic h2s_discard_cause_egress = 0, s2h_discard_cause_egress = 0;
  logic host_bme_discard = 0, secure_bme_discard = 0;
  logic m_host_err_valid, m_secure_err_valid;
  logic m_host_err_ready = 1, m_secure_err_ready = 1;
  logic [4:0] m_host_err_type, m_secure_err_type;
  logic [127:0] m_host_err_header, m_secure_err_header;
  logic [31:0] host_drop_count, secure_drop_count;

  logic [`IPN_WINDOWS-1:0] host_win_busy = '0;
  logic [`IPN_WINDOWS-1:0] secure_win_busy = '0;
  logic [`IPN_WINDOWS-1:0] host_hold;
  logic [`IPN_WINDOWS-1:0] secure_hold;

  // One-way entry and exit flags. They rest at ready, so other tests see plain commits.
  localparam int FlagH2sReads = 0;
  localparam int FlagS2hReads = 1;
  localparam int FlagSendEmpty = 2;  // + side of the queue's destination
  localparam int FlagExitReady = 4;  // + side of the port
  localparam int FlagOthersQuiet = 6;  // + side of the queue's destination
  localparam int Flags = 8;

  // The others-quiet flags follow the send-empty flags unless a commit drives them apart, so
  // that only those commits can raise the RX hold
  logic [Flags-1:0] flag_level = '1;
  logic [Flags-1:0] flag_pulse = '0;
  bit quiet_follow = 1'b1;
  wire h2s_reads_empty = flag_level[FlagH2sReads];
  wire s2h_reads_empty = flag_level[FlagS2hReads];
  wire to_host_send_empty = flag_level[FlagSendEmpty];
  wire to_secure_send_empty = flag_level[FlagSendEmpty+1];
  wire to_host_others_quiet = quiet_follow ? to_host_send_empty : flag_level[FlagOthersQuiet];
  wire to_secure_others_quiet = quiet_follow ? to_secure_send_empty :
      flag_level[FlagOthersQuiet+1];
  wire host_exit_ready = flag_level[FlagExitReady];
  wire secure_exit_ready = flag_level[FlagExitReady+1];
  logic host_posted_filter;
  logic secure_posted_filter;
  logic pacer_stop;
  logic host_rx_hold;
  logic secure_rx_hold;

  wire host_logic_rst_n = rst_n & host_port_rst_n;
  wire secure_logic_rst_n = rst_n & secure_port_rst_n;

  ipn_ctrl_regs u_ctrl_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axil_awaddr           (awaddr),
      .s_axil_awprot           (3'd0),
      .s_axil_awvalid          (awvalid),
      .s_axil_awready          (awready),
      .s_axil_wdata            (wdata),
      .s_axil_wstrb            (wstrb),
      .s_axil_wvalid           (wvalid),
      .s_axil_wready           (wready),
      .s_axil_bresp            (bresp),
      .s_axil_bvalid           (bvalid),
      .s_axil_bready           (bready),
      .s_axil_araddr           (araddr),
      .s_axil_arprot           (3'd0),
      .s_axil_arvalid          (arvalid),
      .s_axil_arready          (arready),
      .s_axil_rdata            (rdata),
      .s_axil_rresp            (rresp),
      .s_axil_rvalid           (rvalid),
      .s_axil_rready           (rready),
      .live_epoch              (live_epoch),
      .host_dwin_enable        (host_dwin_enable),
      .host_dwin_allow_posted  (host_dwin_allow_posted),
      .host_dwin_allow_np      (host_dwin_allow_np),
      .host_dwin_size          (host_dwin_size),
      .host_dwin_target        (host_dwin_target),
      .secure_dwin_enable      (secure_dwin_enable),
      .secure_dwin_allow_posted(secure_dwin_allow_posted),
      .secure_dwin_allow_np    (secure_dwin_allow_np),
      .secure_dwin_size        (secure_dwin_size),
      .secure_dwin_target      (secure_dwin_target),
      .oneway_enable           (oneway_enable),
      .oneway_dir              (oneway_dir),
      .secure_range_enable     (secure_range_enable),
      .secure_range_base       (secure_range_base),
      .secure_range_limit      (secure_range_limit),
      .lock                    (lock),
      .host_win_busy           (host_win_busy),
      .host_seg_lookup_en      (1'b0),
      .host_seg_lookup_addr    ('0),
      .secure_seg_lookup_en    (1'b0),
      .secure_seg_lookup_addr  ('0),
      .secure_win_busy         (secure_win_busy),
      .host_hold               (host_hold),
      .secure_hold             (secure_hold),
      .h2s_reads_empty         (h2s_reads_empty),
      .s2h_reads_empty         (s2h_reads_empty),
      .to_host_send_empty      (to_host_send_empty),
      .to_secure_send_empty    (to_secure_send_empty),
      .to_host_others_quiet    (to_host_others_quiet),
      .to_secure_others_quiet  (to_secure_others_quiet),
      .host_rx_hold            (host_rx_hold),
      .secure_rx_hold          (secure_rx_hold),
      .host_exit_ready         (host_exit_ready),
      .secure_exit_ready       (secure_exit_ready),
      .host_posted_filter      (host_posted_filter),
      .secure_posted_filter    (secure_posted_filter),
      .pacer_stop              (pacer_stop),
      .cpl_timeout_us          (cpl_timeout_us),
      .tick_div                (tick_div),
      .pacer_credits           (pacer_credits),
      .pacer_interval          (pacer_interval),
      .contain_mask            (contain_mask),
      .contain_exit            (contain_exit),
      .containment             (containment),
      .contain_cause           (contain_cause),
      .host_counters           (host_counters),
      .secure_counters         (secure_counters),
      .host_counter_clear      (host_counter_clear),
      .secure_counter_clear    (secure_counter_clear),
      .irq_events              (err_irq_events | extra_irq_events),
      .log_count               (log_count),
      .log_dropped             (log_dropped),
      .log_data                (log_data),
      .log_pop                 (log_pop),
      .irq                     (irq)
  );

  // Without the read path, as before it was built: every good completion is unexpected
  ipn_err_contain #(
      .READ_PATH_EN(0)
  ) u_err_contain (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_rst_n              (host_logic_rst_n),
      .secure_rst_n            (secure_logic_rst_n),
      .host_ev_valid           (host_ev_valid),
      .host_ev_err_type        (host_ev_err_type),
      .host_ev_reason          (host_ev_reason),
      .host_ev_posted          (host_ev_posted),
      .host_ev_forwarded       (host_ev_forwarded),
      .host_ev_header          (host_ev_header),
      .host_ev_epoch           (1'b0),
      .secure_ev_valid         (secure_ev_valid),
      .secure_ev_err_type      (secure_ev_err_type),
      .secure_ev_reason        (secure_ev_reason),
      .secure_ev_posted        (secure_ev_posted),
      .secure_ev_forwarded     (secure_ev_forwarded),
      .secure_ev_header        (secure_ev_header),
      .secure_ev_epoch         (1'b0),
      .host_cpl_valid          (host_cpl_valid),
      .host_cpl_header         (host_cpl_header),
      .host_cpl_malformed      (host_cpl_malformed),
      .secure_cpl_valid        (secure_cpl_valid),
      .secure_cpl_header       (secure_cpl_header),
      .secure_cpl_malformed    (secure_cpl_malformed),
      .host_ev_cpl_valid       (1'b0),
      .host_ev_cpl_err_type    (5'd0),
      .host_ev_cpl_reason      (4'd0),
      .host_ev_cpl_header      (128'd0),
      .host_ev_cpl_epoch       (1'b0),
      .host_ev_timeout_valid   (1'b0),
      .host_ev_timeout_header  (128'd0),
      .host_ev_timeout_epoch   (1'b0),
      .host_ev_abort_valid     (1'b0),
      .host_ev_abort_header    (128'd0),
      .host_ev_abort_epoch     (1'b0),
      .secure_ev_cpl_valid     (1'b0),
      .secure_ev_cpl_err_type  (5'd0),
      .secure_ev_cpl_reason    (4'd0),
      .secure_ev_cpl_header    (128'd0),
      .secure_ev_cpl_epoch     (1'b0),
      .secure_ev_timeout_valid (1'b0),
      .secure_ev_timeout_header(128'd0),
      .secure_ev_timeout_epoch (1'b0),
      .secure_ev_abort_valid   (1'b0),
      .secure_ev_abort_header  (128'd0),
      .secure_ev_abort_epoch   (1'b0),
      .h2s_discard_valid       (h2s_discard_valid),
      .h2s_discard_count       (h2s_discard_count),
      .h2s_discard_cause_egress(h2s_discard_cause_egress),
      .s2h_discard_valid       (s2h_discard_valid),
      .s2h_discard_count       (s2h_discard_count),
      .s2h_discard_cause_egress(s2h_discard_cause_egress),
      .host_bme_discard        (host_bme_discard),
      .secure_bme_discard      (secure_bme_discard),
      .live_epoch              (live_epoch),
      .contain_mask            (contain_mask),
      .contain_exit            (contain_exit),
      .host_counter_clear      (host_counter_clear),
      .secure_counter_clear    (secure_counter_clear),
      .m_host_err_valid        (m_host_err_valid),
      .m_host_err_ready        (m_host_err_ready),
      .m_host_err_type         (m_host_err_type),
      .m_host_err_header       (m_host_err_header),
      .m_secure_err_valid      (m_secure_err_valid),
      .m_secure_err_ready      (m_secure_err_ready),
      .m_secure_err_type       (m_secure_err_type),
      .m_secure_err_header     (m_secure_err_header),
      .host_rec_valid          (),
      .host_rec_header         (),
      .host_rec_reason         (),
      .host_rec_err_type       (),
      .host_rec_epoch          (),
      .host_rec_posted         (),
      .secure_rec_valid        (),
      .secure_rec_header       (),
      .secure_rec_reason       (),
      .secure_rec_err_type     (),
      .secure_rec_epoch        (),
      .secure_rec_posted       (),
      .slow_rec_valid          (),
      .slow_rec_header         (),
      .slow_rec_reason         (),
      .slow_rec_err_type       (),
      .slow_rec_port           (),
      .slow_rec_epoch          (),
      .slow_rec_posted         (),
      .slow_rec_ready          (1'b1),
      .rec_lost_count          (),
      .log_written             (1'b0),
      .log_drop_event          (1'b0),
      .containment             (containment),
      .contain_cause           (contain_cause),
      .host_counters           (host_counters),
      .secure_counters         (secure_counters),
      .host_drop_count         (host_drop_count),
      .secure_drop_count       (secure_drop_count),
      .irq_events              (err_irq_events)
  );

  // ------------------------------------------------------------------
  // Reference model of the register map
  // Fields and rules are taken from the interface specification, section "AXI register
  // map" and the shadow set table.
  typedef struct {
    logic [31:0] dwin_ctrl[2];
    logic [63:0] dwin_target[2];
    logic [31:0] lwin_ctrl[2];
    logic [1:0] mode;
    logic range_enable[Ranges];
    logic [51:0] range_base[Ranges];
    logic [51:0] range_limit[Ranges];
  } set_t;

  set_t shadow_model;
  set_t live_model;
  logic model_epoch;
  logic model_lock;
  logic model_refused;
  logic [15:0] model_commits;
  logic [15:0] model_timeout;
  logic [9:0] model_tick_div;
  logic [31:0] model_pacer_credits;
  logic [15:0] model_pacer_interval;
  logic [31:0] model_contain_mask;
  logic [7:0] model_irq_status;
  logic [7:0] model_irq_enable;

  function automatic set_t empty_set();
    set_t set;
    for (int side = 0; side < 2; side++) begin
      set.dwin_ctrl[side] = 0;
      set.dwin_target[side] = 0;
      set.lwin_ctrl[side] = 0;
    end
    set.mode = 0;
    for (int r = 0; r < Ranges; r++) begin
      set.range_enable[r] = 0;
      set.range_base[r] = 0;
      set.range_limit[r] = 0;
    end
    return set;
  endfunction

  task automatic model_reset();
    shadow_model = empty_set();
    live_model = empty_set();
    model_epoch = 0;
    model_lock = 0;
    model_refused = 0;
    model_commits = 0;
    model_timeout = 16'd10000;
    model_tick_div = 10'd425;
    model_pacer_credits = 32'h0004_0004;
    model_pacer_interval = 16'd256;
    model_contain_mask = 32'h0046_0000;
    model_irq_status = 0;
    model_irq_enable = 0;
  endtask

  // Control word as read: enable, allow posted, allow non-posted, size 13:8
  function automatic logic [31:0] ctrl_view(input logic [31:0] data);
    return data & 32'h0000_3F07;
  endfunction

  function automatic logic [31:0] set_read(input set_t set, input int offset);
    int r;
    if (offset >= 'h90 && offset < 'hD0) begin
      r = (offset - 'h90) / 16;
      case ((offset - 'h90) % 16)
        0: return {set.range_base[r][19:0], 11'd0, set.range_enable[r]};
        4: return set.range_base[r][51:20];
        8: return {set.range_limit[r][19:0], 12'd0};
        default: return set.range_limit[r][51:20];
      endcase
    end
    for (int side = 0; side < 2; side++) begin
      if (offset == side * 'h40 + 'h00) return ctrl_view(set.dwin_ctrl[side]);
      if (offset == side * 'h40 + 'h08) return set.dwin_target[side][31:0];
      if (offset == side * 'h40 + 'h0C) return set.dwin_target[side][63:32];
      if (offset == side * 'h40 + 'h10) return ctrl_view(set.lwin_ctrl[side]);
    end
    if (offset == 'h80) return {30'd0, set.mode};
    return 0;
  endfunction

  function automatic bit is_shadow_register(input int offset);
    if (offset >= 'h90 && offset < 'hD0) return 1;
    if (offset == 'h80) return 1;
    for (int side = 0; side < 2; side++) begin
      if (offset == side * 'h40 || offset == side * 'h40 + 8 || offset == side * 'h40 + 'hC ||
          offset == side * 'h40 + 'h10)
        return 1;
    end
    return 0;
  endfunction

  task automatic set_write(inout set_t set, input int offset, input logic [31:0] data);
    int r;
    if (offset >= 'h90 && offset < 'hD0) begin
      r = (offset - 'h90) / 16;
      case ((offset - 'h90) % 16)
        0: begin
          set.range_base[r][19:0] = data[31:12];
          set.range_enable[r] = data[0];
        end
        4: set.range_base[r][51:20] = data;
        8: set.range_limit[r][19:0] = data[31:12];
        default: set.range_limit[r][51:20] = data;
      endcase
    end
    for (int side = 0; side < 2; side++) begin
      if (offset == side * 'h40 + 'h00) set.dwin_ctrl[side] = ctrl_view(data);
      if (offset == side * 'h40 + 'h08) set.dwin_target[side][31:0] = data;
      if (offset == side * 'h40 + 'h0C) set.dwin_target[side][63:32] = data;
      if (offset == side * 'h40 + 'h10) set.lwin_ctrl[side] = ctrl_view(data);
    end
    if (offset == 'h80) set.mode = data[1:0];
  endtask

  // Lock check of a commit: host direct window target range against enabled shadow
  // secure ranges, and shadow secure ranges against the live ones.
  function automatic bit commit_would_refuse();
    logic [31:0] ctrl = shadow_model.dwin_ctrl[0];
    int size = ctrl[13:8];
    logic [51:0] first_page, last_page, mask;
    bit refuse = 0;
    if (!model_lock) return 0;
    for (int r = 0; r < Ranges; r++) begin
      if (shadow_model.range_enable[r] != live_model.range_enable[r] ||
          shadow_model.range_base[r] != live_model.range_base[r] ||
          shadow_model.range_limit[r] != live_model.range_limit[r])
        refuse = 1;
    end
    if (ctrl[0] && (ctrl[1] || ctrl[2]) && size >= 20 && size <= 36) begin
      mask = (52'd1 << (size - 12)) - 1;
      first_page = shadow_model.dwin_target[0][63:12] & ~mask;
      last_page = first_page | mask;
      for (int r = 0; r < Ranges; r++) begin
        // Pages common to both: max(first, base) <= min(last, limit)
        if (shadow_model.range_enable[r] && first_page <= shadow_model.range_limit[r] &&
            shadow_model.range_base[r] <= last_page &&
            shadow_model.range_base[r] <= shadow_model.range_limit[r])
          refuse = 1;
      end
    end
    return refuse;
  endfunction

  // ------------------------------------------------------------------
  // AXI drivers
  // Each access checks the fixed latencies: bvalid in the cycle after acceptance and
  // rvalid two cycles after acceptance.
  bit random_backpressure = 0;

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, output logic [1:0] resp);
    int accept_cycle;
    @(posedge clk);
    #1;
    awaddr = addr;
    wdata = data;
    wstrb = strb;
    awvalid = 1;
    wvalid = 1;
    bready = random_backpressure ? $urandom_range(0, 1) : 1'b1;
    forever begin
      @(negedge clk);
      if (awready) break;
    end
    if (!wready) fail("wready differs from awready");
    accept_cycle = cycle;
    @(posedge clk);
    #1;
    awvalid = 0;
    wvalid = 0;
    if (!bvalid) fail("bvalid did not rise in the cycle after acceptance");
    // Ready changes only at the falling edge, so the handshake is the next rising edge.
    forever begin
      @(negedge clk);
      if (bvalid && !bready) bready = random_backpressure ? $urandom_range(0, 1) : 1'b1;
      if (bvalid && bready) break;
    end
    resp = bresp;
    @(posedge clk);
    #1;
    bready = 1;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data);
    int accept_cycle;
    @(posedge clk);
    #1;
    araddr = addr;
    arvalid = 1;
    rready = random_backpressure ? $urandom_range(0, 1) : 1'b1;
    forever begin
      @(negedge clk);
      if (arready) break;
    end
    accept_cycle = cycle;
    @(posedge clk);
    #1;
    arvalid = 0;
    if (rvalid) fail("rvalid one cycle after acceptance");
    @(posedge clk);
    #1;
    if (!rvalid) fail("rvalid not two cycles after acceptance");
    forever begin
      @(negedge clk);
      if (rvalid && !rready) rready = random_backpressure ? $urandom_range(0, 1) : 1'b1;
      if (rvalid && rready) break;
    end
    data = rdata;
    if (rresp !== `IPN_AXI_RESP_OKAY) fail("read response not OKAY");
    @(posedge clk);
    #1;
    rready = 1;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [1:0] want = `IPN_AXI_RESP_OKAY,
                              input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    expect_equal($sformatf("bresp of write to 0x%04h", addr), resp, want);
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    axi_read(addr, data);
    expect_equal($sformatf("read of 0x%04h", addr), data, want);
  endtask

  // Model of a register write with full strobes, done when the write was accepted
  task automatic model_write(input logic [15:0] addr, input logic [31:0] data, input bit busy);
    int offset = addr;
    if (addr >= 16'h0400 && addr < 16'h0500) begin
      if (!busy) set_write(shadow_model, offset - 'h400, data);
      return;
    end
    case (addr)
      `IPN_REG_LOCK: if (data[0]) model_lock = 1;
      `IPN_REG_CPL_TIMEOUT:
      model_timeout = data[15:0] < 50 ? 16'd50 : data[15:0] > 50000 ? 16'd50000 : data[15:0];
      `IPN_REG_TICK_DIV: model_tick_div = data[9:0];
      `IPN_REG_PACER_CREDITS: model_pacer_credits = data & 32'h00FF_F0FF;
      `IPN_REG_PACER_INTERVAL: model_pacer_interval = data[15:0];
      `IPN_REG_CONTAIN_MASK: model_contain_mask = data | 32'h0002_0000;
      `IPN_REG_IRQ_STATUS: model_irq_status &= ~data[7:0];
      `IPN_REG_IRQ_ENABLE: model_irq_enable = data[7:0];
      default: ;
    endcase
  endtask

  function automatic logic [31:0] model_global(input logic [15:0] addr);
    case (addr)
      `IPN_REG_ID: return 32'h49504E31;
      `IPN_REG_BUILD: return 32'h0000_0107;
      `IPN_REG_COMMIT_STATUS: return {model_commits, 13'd0, model_epoch, model_refused, 1'b0};
      `IPN_REG_LOCK: return {31'd0, model_lock};
      `IPN_REG_CPL_TIMEOUT: return {16'd0, model_timeout};
      `IPN_REG_TICK_DIV: return {22'd0, model_tick_div};
      `IPN_REG_PACER_CREDITS: return model_pacer_credits;
      `IPN_REG_PACER_INTERVAL: return {16'd0, model_pacer_interval};
      `IPN_REG_CONTAIN_MASK: return model_contain_mask;
      `IPN_REG_IRQ_STATUS: return {24'd0, model_irq_status};
      `IPN_REG_IRQ_ENABLE: return {24'd0, model_irq_enable};
      default: return 0;
    endcase
  endfunction

  task automatic check_plain_registers();
    logic [15:0] list[] = '{
        `IPN_REG_ID, `IPN_REG_BUILD, `IPN_REG_COMMIT, `IPN_REG_COMMIT_STATUS, `IPN_REG_LOCK,
        `IPN_REG_CPL_TIMEOUT, `IPN_REG_TICK_DIV, `IPN_REG_PACER_CREDITS,
        `IPN_REG_PACER_INTERVAL, `IPN_REG_CONTAIN_MASK, `IPN_REG_IRQ_STATUS,
        `IPN_REG_IRQ_ENABLE, `IPN_REG_LOG_POP
    };
    foreach (list[i]) read_expect(list[i], model_global(list[i]));
    expect_equal("lock output", lock, model_lock);
    expect_equal("cpl_timeout_us output", cpl_timeout_us, model_timeout);
    expect_equal("tick_div output", tick_div, model_tick_div);
    expect_equal("pacer_credits output", pacer_credits, model_pacer_credits);
    expect_equal("pacer_interval output", pacer_interval, model_pacer_interval);
    expect_equal("contain_mask output", contain_mask, model_contain_mask);
    expect_equal("irq output", irq, |(model_irq_status & model_irq_enable));
  endtask

  task automatic check_sets();
    for (int offset = 0; offset < 'h100; offset += 4) begin
      read_expect(16'h0400 + offset, set_read(shadow_model, offset));
      read_expect(16'h0800 + offset, set_read(live_model, offset));
    end
  endtask

  // Live outputs of the bank in force against the model
  task automatic check_live_outputs();
    int b = live_epoch;
    expect_equal("live_epoch", live_epoch, model_epoch);
    for (int side = 0; side < 2; side++) begin
      logic [31:0] ctrl = live_model.dwin_ctrl[side];
      logic [63:0] target = live_model.dwin_target[side];
      if (side == 0) begin
        expect_equal("host_dwin_enable", host_dwin_enable[b], ctrl[0]);
        expect_equal("host_dwin_allow_posted", host_dwin_allow_posted[b], ctrl[1]);
        expect_equal("host_dwin_allow_np", host_dwin_allow_np[b], ctrl[2]);
        expect_equal("host_dwin_size", host_dwin_size[b*6+:6], ctrl[13:8]);
        expect_equal("host_dwin_target", host_dwin_target[b*64+:64], target);
      end else begin
        expect_equal("secure_dwin_enable", secure_dwin_enable[b], ctrl[0]);
        expect_equal("secure_dwin_allow_posted", secure_dwin_allow_posted[b], ctrl[1]);
        expect_equal("secure_dwin_allow_np", secure_dwin_allow_np[b], ctrl[2]);
        expect_equal("secure_dwin_size", secure_dwin_size[b*6+:6], ctrl[13:8]);
        expect_equal("secure_dwin_target", secure_dwin_target[b*64+:64], target);
      end
    end
    expect_equal("oneway_enable", oneway_enable[b], live_model.mode[0]);
    expect_equal("oneway_dir", oneway_dir[b], live_model.mode[1]);
    for (int r = 0; r < Ranges; r++) begin
      expect_equal("secure_range_enable", secure_range_enable[b*4+r], live_model.range_enable[r]);
      expect_equal("secure_range_base", secure_range_base[(b*4+r)*52+:52],
                   live_model.range_base[r]);
      expect_equal("secure_range_limit", secure_range_limit[(b*4+r)*52+:52],
                   live_model.range_limit[r]);
    end
  endtask

  // Writes COMMIT, checks that shadow and COMMIT writes are refused while it runs, and
  // waits for the end.
  task automatic run_commit(input bit probe_busy = 1);
    logic [31:0] status;
    bit refuse = commit_would_refuse();
    bit backpressure = random_backpressure;
    int polls = 0;
    random_backpressure = 0;
    write_expect(`IPN_REG_COMMIT, 32'h1);
    if (probe_busy) begin
      write_expect(16'h0400, 32'hFFFF_FFFF, `IPN_AXI_RESP_SLVERR);
      write_expect(`IPN_REG_COMMIT, 32'h1, `IPN_AXI_RESP_SLVERR);
    end
    random_backpressure = backpressure;
    do begin
      axi_read(`IPN_REG_COMMIT_STATUS, status);
      polls++;
    end while (status[0] && polls < 200);
    if (status[0]) fail("commit never finished");
    if (refuse) begin
      model_refused = 1;
      model_irq_status[`IPN_IRQ_COMMIT_REFUSED] = 1;
    end else begin
      live_model = shadow_model;
      model_epoch = !model_epoch;
      model_refused = 0;
      model_commits++;
      model_irq_status[`IPN_IRQ_COMMIT_DONE] = 1;
    end
    expect_equal("COMMIT_STATUS after commit", status,
                 {model_commits, 13'd0, model_epoch, model_refused, 1'b0});
    check_live_outputs();
  endtask

  task automatic write_shadow(input int offset, input logic [31:0] data);
    write_expect(16'h0400 + offset, data);
    model_write(16'h0400 + offset, data, 0);
  endtask

  task automatic write_range(input int r, input bit enable, input logic [51:0] base,
                             input logic [51:0] limit);
    write_shadow('h90 + 16 * r, {base[19:0], 11'd0, enable});
    write_shadow('h94 + 16 * r, base[51:20]);
    write_shadow('h98 + 16 * r, {limit[19:0], 12'd0});
    write_shadow('h9C + 16 * r, limit[51:20]);
  endtask

  task automatic write_host_window(input bit enable, input bit posted, input bit np,
                                   input int size, input logic [63:0] target);
    write_shadow('h00, {18'd0, size[5:0], 5'd0, np, posted, enable});
    write_shadow('h08, target[31:0]);
    write_shadow('h0C, target[63:32]);
  endtask

  // ------------------------------------------------------------------
  // Error unit model
  // Counter rules follow the counter table; error requests follow "Error requests".
  logic [31:0] host_model_counters[`IPN_CNT_COUNT];
  logic [31:0] secure_model_counters[`IPN_CNT_COUNT];
  typedef struct {
    logic [4:0]   err_type;
    logic [127:0] header;
  } request_t;
  request_t host_expected[$];
  request_t secure_expected[$];

  function automatic bit is_dropped_posted(input logic [3:0] reason);
    return reason inside {`IPN_REASON_ONEWAY_RECEIVER_BAR0, `IPN_REASON_DEST_UNAVAILABLE,
                          `IPN_REASON_ONEWAY_OR_CONTAINED, `IPN_REASON_POLICY,
                          `IPN_REASON_SECURE_RANGE};
  endfunction

  function automatic int counter_of_type(input logic [4:0] err_type);
    case (err_type)
      `IPN_ERR_UNSUPPORTED: return `IPN_CNT_UR;
      `IPN_ERR_COMPLETER_ABORT: return `IPN_CNT_CA;
      `IPN_ERR_MALFORMED: return `IPN_CNT_MALFORMED;
      `IPN_ERR_POISONED: return `IPN_CNT_POISONED;
      `IPN_ERR_UNEXPECTED_CPL: return `IPN_CNT_UNEXPECTED_CPL;
      `IPN_ERR_CPL_TIMEOUT: return `IPN_CNT_CPL_TIMEOUT;
      `IPN_ERR_RECEIVER_OVERFLOW: return `IPN_CNT_OVERFLOW;
      default: return -1;
    endcase
  endfunction

  // Translator event on a port, counted in the model
  task automatic model_event(input int port, input logic [4:0] err_type, input logic [3:0] reason,
                             input bit posted, input bit forwarded, input logic [127:0] header);
    int index = counter_of_type(err_type);
    if (port == 0) begin
      host_model_counters[`IPN_CNT_RX_TLP]++;
      if (posted && forwarded) host_model_counters[`IPN_CNT_FWD_POSTED]++;
      if (!posted && forwarded) host_model_counters[`IPN_CNT_FWD_NP]++;
      if (posted && is_dropped_posted(reason)) host_model_counters[`IPN_CNT_DROP_POSTED]++;
      if (index >= 0) host_model_counters[index]++;
      if (!posted && err_type == `IPN_ERR_POISONED) host_model_counters[`IPN_CNT_UR]++;
    end else begin
      secure_model_counters[`IPN_CNT_RX_TLP]++;
      if (posted && forwarded) secure_model_counters[`IPN_CNT_FWD_POSTED]++;
      if (!posted && forwarded) secure_model_counters[`IPN_CNT_FWD_NP]++;
      if (posted && is_dropped_posted(reason)) secure_model_counters[`IPN_CNT_DROP_POSTED]++;
      if (index >= 0) secure_model_counters[index]++;
      if (!posted && err_type == `IPN_ERR_POISONED) secure_model_counters[`IPN_CNT_UR]++;
    end
  endtask

  task automatic model_record(input int port, input bit malformed);
    int index = malformed ? `IPN_CNT_MALFORMED : `IPN_CNT_UNEXPECTED_CPL;
    if (port == 0) begin
      host_model_counters[`IPN_CNT_RX_TLP]++;
      host_model_counters[index]++;
    end else begin
      secure_model_counters[`IPN_CNT_RX_TLP]++;
      secure_model_counters[index]++;
    end
  endtask

  // Drives one cycle of port inputs, starting just after a rising edge
  task automatic drive_cycle(input bit host_ev, input logic [4:0] host_type,
                             input logic [3:0] host_reason, input bit host_posted,
                             input bit host_forwarded, input bit host_cpl,
                             input bit host_malformed, input bit secure_ev,
                             input logic [4:0] secure_type, input logic [3:0] secure_reason,
                             input bit secure_posted, input bit secure_forwarded,
                             input bit secure_cpl, input bit secure_malformed);
    host_ev_valid = host_ev;
    host_ev_err_type = host_type;
    host_ev_reason = host_reason;
    host_ev_posted = host_posted;
    host_ev_forwarded = host_forwarded;
    host_ev_header = {$urandom, $urandom, $urandom, $urandom};
    host_cpl_valid = host_cpl;
    host_cpl_malformed = host_malformed;
    host_cpl_header = {$urandom, $urandom, $urandom, $urandom};
    secure_ev_valid = secure_ev;
    secure_ev_err_type = secure_type;
    secure_ev_reason = secure_reason;
    secure_ev_posted = secure_posted;
    secure_ev_forwarded = secure_forwarded;
    secure_ev_header = {$urandom, $urandom, $urandom, $urandom};
    secure_cpl_valid = secure_cpl;
    secure_cpl_malformed = secure_malformed;
    secure_cpl_header = {$urandom, $urandom, $urandom, $urandom};
  endtask

  task automatic idle_inputs();
    drive_cycle(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    h2s_discard_valid = 0;
    s2h_discard_valid = 0;
    host_bme_discard = 0;
    secure_bme_discard = 0;
  endtask

  // Queue model: a request is queued when the port's FIFO has room at the start of the
  // cycle. The translator's request goes first.
  int host_model_fill = 0;
  int secure_model_fill = 0;
  bit fifo_exact = 1;

  // Monitor: takes the driven inputs at each edge into the expected request queues and
  // compares every accepted request with the head of its queue.
  always @(posedge clk) begin
    if (rst_n) begin
      if (host_logic_rst_n) begin
        if (host_ev_valid && host_ev_err_type != 0) begin
          if (host_model_fill < 16) begin
            host_expected.push_back('{host_ev_err_type, host_ev_header});
            host_model_fill++;
          end
        end
        if (host_cpl_valid) begin
          if (host_model_fill < 16) begin
            host_expected.push_back('{host_cpl_malformed ? 5'd18 : 5'd16, host_cpl_header});
            host_model_fill++;
          end
        end
      end
      if (secure_logic_rst_n) begin
        if (secure_ev_valid && secure_ev_err_type != 0) begin
          if (secure_model_fill < 16) begin
            secure_expected.push_back('{secure_ev_err_type, secure_ev_header});
            secure_model_fill++;
          end
        end
        if (secure_cpl_valid) begin
          if (secure_model_fill < 16) begin
            secure_expected.push_back(
                '{secure_cpl_malformed ? 5'd18 : 5'd16, secure_cpl_header});
            secure_model_fill++;
          end
        end
      end
      if (m_host_err_valid && m_host_err_ready) begin
        if (host_expected.size() == 0) fail("host error request not expected");
        else begin
          automatic request_t want;
          want = host_expected.pop_front();
          expect_equal("host error type", m_host_err_type, want.err_type);
          expect_equal("host error header", m_host_err_header, want.header);
          host_model_counters[`IPN_CNT_ERR_SENT]++;
        end
        host_model_fill--;
      end
      if (m_secure_err_valid && m_secure_err_ready) begin
        if (secure_expected.size() == 0) fail("secure error request not expected");
        else begin
          automatic request_t want;
          want = secure_expected.pop_front();
          expect_equal("secure error type", m_secure_err_type, want.err_type);
          expect_equal("secure error header", m_secure_err_header, want.header);
          secure_model_counters[`IPN_CNT_ERR_SENT]++;
        end
        secure_model_fill--;
      end
      if (!host_logic_rst_n) begin
        host_expected.delete();
        host_model_fill = 0;
      end
      if (!secure_logic_rst_n) begin
        secure_expected.delete();
        secure_model_fill = 0;
      end
      if (!host_logic_rst_n && m_host_err_valid) fail("host error valid during port reset");
      if (!secure_logic_rst_n && m_secure_err_valid) fail("secure error valid during port reset");
    end
  end

  task automatic check_counters();
    for (int i = 0; i < `IPN_CNT_COUNT; i++) begin
      read_expect(`IPN_REG_COUNTERS_HOST + 4 * i, host_model_counters[i]);
      read_expect(`IPN_REG_COUNTERS_SECURE + 4 * i, secure_model_counters[i]);
    end
    read_expect(`IPN_REG_COUNTERS_HOST + 60, 0);
    read_expect(`IPN_REG_COUNTERS_SECURE + 60, 0);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic drain_requests();
    m_host_err_ready = 1;
    m_secure_err_ready = 1;
    wait_cycles(40);
    expect_equal("host requests left", host_expected.size(), 0);
    expect_equal("secure requests left", secure_expected.size(), 0);
  endtask

  // ------------------------------------------------------------------
  // Test sequences
  task automatic test_reset_values();
    logic [31:0] data;
    check_plain_registers();
    read_expect(`IPN_REG_CONTAIN_STATUS, 0);
    read_expect(`IPN_REG_TIME_US, 0);
    check_sets();
    check_live_outputs();
    read_expect(16'h0100, 0);
    read_expect(16'h1000, 0);
    read_expect(16'h1404, 0);
    read_expect(16'hFFFC, 0);
    write_expect(16'h0100, 32'h1234_5678);
    write_expect(16'h0840, 32'h1234_5678);
    read_expect(16'h0840, 0);
  endtask

  task automatic test_plain_registers();
    logic [15:0] writable[] = '{
        `IPN_REG_CPL_TIMEOUT, `IPN_REG_TICK_DIV, `IPN_REG_PACER_CREDITS,
        `IPN_REG_PACER_INTERVAL, `IPN_REG_CONTAIN_MASK, `IPN_REG_IRQ_ENABLE,
        `IPN_REG_ID, `IPN_REG_BUILD, `IPN_REG_COMMIT_STATUS
    };
    logic [31:0] values[] = '{0, 1, 49, 50, 50000, 50001, 32'hFFFF_FFFF};
    for (int round = 0; round < 40; round++) begin
      logic [15:0] addr = writable[$urandom_range(0, writable.size() - 1)];
      logic [31:0] data = (round < 14) ? values[round % values.size()] : $urandom;
      if ($urandom_range(0, 4) == 0) begin
        // Any strobe but 1111 is refused
        write_expect(addr, data, `IPN_AXI_RESP_SLVERR, 4'($urandom_range(0, 14)));
      end else begin
        write_expect(addr, data);
        model_write(addr, data, 0);
      end
    end
    check_plain_registers();

    // The lock is set by a 1, a 0 does nothing
    write_expect(`IPN_REG_LOCK, 0);
    check_plain_registers();
  endtask

  task automatic test_shadow_and_commit();
    // Fill every shadow word, commit without lock, commit again
    for (int pass = 0; pass < 3; pass++) begin
      for (int offset = 0; offset < 'h100; offset += 4) begin
        logic [31:0] data = $urandom;
        if ($urandom_range(0, 6) == 0) begin
          write_expect(16'h0400 + offset, data, `IPN_AXI_RESP_SLVERR, 4'b0111);
        end else begin
          write_expect(16'h0400 + offset, data);
          model_write(16'h0400 + offset, data, 0);
        end
      end
      check_sets();
      run_commit();
      check_sets();
    end

    // Two commits back to back, and a COMMIT write of 0 that starts nothing
    write_shadow('h40, 32'h0000_1407);
    run_commit(0);
    run_commit(0);
    check_sets();
    write_expect(`IPN_REG_COMMIT, 32'h0);
    check_plain_registers();
  endtask

  task automatic test_lock();
    logic [51:0] base, limit;
    int off_sizes[4] = '{19, 37, 0, 63};
    int edge_sizes[2] = '{20, 36};
    logic [15:0] commits_before;
    model_irq_status = 0;
    write_expect(`IPN_REG_IRQ_STATUS, 32'hFF);
    model_write(`IPN_REG_IRQ_STATUS, 32'hFF, 0);

    // Secure ranges at a known place, window elsewhere, then lock
    for (int r = 0; r < Ranges; r++) write_range(r, 0, 0, 0);
    write_range(0, 1, 52'h0_0000_0010_0000 >> 0, 52'h0_0000_0010_00FF);
    write_host_window(1, 1, 1, 20, 64'h0000_0002_0000_0000);
    run_commit();
    write_expect(`IPN_REG_LOCK, 32'h1);
    model_write(`IPN_REG_LOCK, 32'h1, 0);
    check_plain_registers();

    // Window on top of range 0: refused, nothing changes
    write_host_window(1, 1, 0, 20, {12'd0, 52'h0_0000_0010_0000} << 12);
    run_commit();
    check_sets();

    // Size exponents outside 20 to 36 disable the window, so the same target goes live
    commits_before = model_commits;
    foreach (off_sizes[i]) begin
      write_host_window(1, 1, 1, off_sizes[i], {12'd0, 52'h0_0000_0010_0040} << 12);
      run_commit();
      expect_equal($sformatf("commits after size %0d on range 0", off_sizes[i]), model_commits,
                   commits_before + 16'(i + 1));
    end
    foreach (edge_sizes[i]) begin
      write_host_window(1, 1, 1, edge_sizes[i], {12'd0, 52'h0_0000_0010_0040} << 12);
      run_commit();
      expect_equal($sformatf("refused at size %0d on range 0", edge_sizes[i]), model_refused, 1);
    end
    check_sets();

    // Window that only allows nothing is not a path
    write_host_window(1, 0, 0, 20, {12'd0, 52'h0_0000_0010_0000} << 12);
    run_commit();

    // Disabled window is fine, a range change is not
    write_host_window(0, 1, 1, 20, 0);
    run_commit();
    write_range(1, 1, 52'h5, 52'h6);
    run_commit();
    write_range(1, 0, 0, 0);
    run_commit();

    // Edges of the overlap: window pages 0x100..0x1FF (1 MB at 1 MB) against ranges
    // that end just before, start at the end, and are inverted
    write_range(0, 1, 52'h200, 52'h300);
    run_commit();
    for (int round = 0; round < 60; round++) begin
      int size = $urandom_range(18, 38);
      logic [63:0] target = {$urandom, $urandom};
      logic [51:0] anchor = target[63:12];
      logic [51:0] span = 52'd1 << $urandom_range(0, 26);
      case ($urandom_range(0, 3))
        0: begin
          base  = anchor + $urandom_range(0, 3) - 2;
          limit = base + span;
        end
        1: begin
          limit = anchor - $urandom_range(0, 3);
          base  = limit - span;
        end
        2: begin
          base  = anchor + span;
          limit = anchor - $urandom_range(0, 2);
        end
        default: begin
          base  = {$urandom, $urandom};
          limit = {$urandom, $urandom};
        end
      endcase
      // Make the ranges match the live ones first, so that only the window decides
      for (int r = 0; r < Ranges; r++) begin
        if (shadow_model.range_enable[r] != live_model.range_enable[r] ||
            shadow_model.range_base[r] != live_model.range_base[r] ||
            shadow_model.range_limit[r] != live_model.range_limit[r])
          write_range(r, live_model.range_enable[r], live_model.range_base[r],
                      live_model.range_limit[r]);
      end
      if ($urandom_range(0, 3) == 0) begin
        write_range($urandom_range(0, 3), $urandom_range(0, 1), base, limit);
      end
      write_host_window($urandom_range(0, 7) != 0, $urandom_range(0, 1), $urandom_range(0, 1),
                        size, target);
      run_commit(0);
      // Unlocked commits are not possible any more, so a refused round leaves the
      // ranges of the shadow different from the live ones, which the next round mends.
    end
    check_sets();
    check_plain_registers();
  endtask

  task automatic test_time();
    logic [31:0] first, second;
    int start, stop;
    write_expect(`IPN_REG_TICK_DIV, 32'd4);
    model_write(`IPN_REG_TICK_DIV, 32'd4, 0);
    wait_cycles(10);
    axi_read(`IPN_REG_TIME_US, first);
    start = cycle;
    wait_cycles(400);
    axi_read(`IPN_REG_TIME_US, second);
    stop = cycle;
    checks++;
    if (second - first < (stop - start) / 4 - 1 || second - first > (stop - start) / 4 + 1)
      fail($sformatf("TIME_US advanced %0d in %0d cycles at 4 cycles per tick", second - first,
                     stop - start));
    write_expect(`IPN_REG_TICK_DIV, 32'd0);
    model_write(`IPN_REG_TICK_DIV, 32'd0, 0);
    wait_cycles(10);
    axi_read(`IPN_REG_TIME_US, first);
    start = cycle;
    wait_cycles(100);
    axi_read(`IPN_REG_TIME_US, second);
    stop = cycle;
    checks++;
    if (second - first < stop - start - 1 || second - first > stop - start + 1)
      fail($sformatf("TIME_US advanced %0d in %0d cycles with TICK_DIV 0", second - first,
                     stop - start));

    // Across a wrap of the lower half, where the upper half takes its step
    axi_read(`IPN_REG_TIME_US, first);
    start = cycle;
    wait_cycles(32'h1_0000 - first[15:0] + 50);
    axi_read(`IPN_REG_TIME_US, second);
    stop = cycle;
    checks++;
    if (second[31:16] != first[31:16] + 16'd1 || second - first < stop - start - 1 ||
        second - first > stop - start + 1)
      fail($sformatf("TIME_US went from %h to %h in %0d cycles across a wrap of bits 15:0",
                     first, second, stop - start));
  endtask

  task automatic test_irq_and_log();
    logic [31:0] data;
    // Status clear and an event in the same cycle: the bit stays set
    write_expect(`IPN_REG_IRQ_ENABLE, 32'h08);
    model_write(`IPN_REG_IRQ_ENABLE, 32'h08, 0);
    @(posedge clk);
    #1;
    extra_irq_events = 8'h08;
    @(posedge clk);
    #1;
    extra_irq_events = 0;
    expect_equal("irq in the cycle after the event", irq, 1);
    model_irq_status[`IPN_IRQ_LOG_NOT_EMPTY] = 1;
    @(posedge clk);
    #1;
    awaddr = `IPN_REG_IRQ_STATUS;
    wdata = 32'h08;
    wstrb = 4'hF;
    awvalid = 1;
    wvalid = 1;
    extra_irq_events = 8'h08;
    @(negedge clk);
    if (!awready) fail("write not accepted at once");
    @(posedge clk);
    #1;
    awvalid = 0;
    wvalid = 0;
    extra_irq_events = 0;
    wait_cycles(2);
    read_expect(`IPN_REG_IRQ_STATUS, {24'd0, model_irq_status});
    write_expect(`IPN_REG_IRQ_STATUS, 32'h08);
    model_write(`IPN_REG_IRQ_STATUS, 32'h08, 0);
    read_expect(`IPN_REG_IRQ_STATUS, {24'd0, model_irq_status});
    expect_equal("irq after clear", irq, 0);

    // Log status, data and pop
    log_count = 9'd256;
    log_dropped = 16'hBEEF;
    for (int i = 0; i < 8; i++) log_data[i*32+:32] = $urandom;
    read_expect(`IPN_REG_LOG_STATUS, {16'hBEEF, 7'd0, 9'd256});
    for (int i = 0; i < 8; i++) read_expect(`IPN_REG_LOG_DATA + 4 * i, log_data[i*32+:32]);
    fork
      write_expect(`IPN_REG_LOG_POP, 32'h0);
      begin
        int pops = 0;
        repeat (8) begin
          @(posedge clk);
          if (log_pop) pops++;
        end
        expect_equal("log_pop pulses", pops, 1);
      end
    join
  endtask

  task automatic test_read_write_same_cycle();
    logic [31:0] old_value = model_pacer_interval;
    @(posedge clk);
    #1;
    awaddr = `IPN_REG_PACER_INTERVAL;
    wdata = 32'h1357;
    wstrb = 4'hF;
    awvalid = 1;
    wvalid = 1;
    araddr = `IPN_REG_PACER_INTERVAL;
    arvalid = 1;
    @(negedge clk);
    if (!awready || !arready) fail("same-cycle read and write not both accepted");
    @(posedge clk);
    #1;
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    @(posedge clk);
    #1;
    expect_equal("same-cycle read", rdata, old_value);
    model_write(`IPN_REG_PACER_INTERVAL, 32'h1357, 0);
    wait_cycles(2);
    read_expect(`IPN_REG_PACER_INTERVAL, 32'h1357);
  endtask

  task automatic test_counters_random();
    // Random events from both ports, ready mostly high so that no queue fills up
    for (int i = 0; i < `IPN_CNT_COUNT; i++) begin
      host_model_counters[i] = 0;
      secure_model_counters[i] = 0;
    end
    write_expect(`IPN_REG_CONTAIN_MASK, 32'h0);
    model_write(`IPN_REG_CONTAIN_MASK, 32'h0, 0);
    for (int step = 0; step < 3000; step++) begin
      logic [4:0] types[] = '{0, 0, 0, 12, 14, 15, 16, 17, 18, 20};
      bit host_ev = $urandom_range(0, 4) == 0;
      bit secure_ev = $urandom_range(0, 4) == 0;
      bit host_cpl = $urandom_range(0, 9) == 0;
      bit secure_cpl = $urandom_range(0, 9) == 0;
      logic [4:0] host_type = types[$urandom_range(0, types.size() - 1)];
      logic [4:0] secure_type = types[$urandom_range(0, types.size() - 1)];
      logic [3:0] host_reason = $urandom_range(0, 15);
      logic [3:0] secure_reason = $urandom_range(0, 15);
      bit host_posted = $urandom_range(0, 1);
      bit secure_posted = $urandom_range(0, 1);
      bit host_forwarded = (host_reason == 0) && (host_type == 0);
      bit secure_forwarded = (secure_reason == 0) && (secure_type == 0);
      bit host_malformed = $urandom_range(0, 1);
      bit secure_malformed = $urandom_range(0, 1);
      // A one-way overflow drop has no error type and reason OVERFLOW
      if (host_type == 0 && host_reason == `IPN_REASON_OVERFLOW) host_reason = 0;
      if (secure_type == 0 && secure_reason == `IPN_REASON_OVERFLOW) secure_reason = 0;
      drive_cycle(host_ev, host_type, host_reason, host_posted, host_forwarded, host_cpl,
                  host_malformed, secure_ev, secure_type, secure_reason, secure_posted,
                  secure_forwarded, secure_cpl, secure_malformed);
      if (host_ev)
        model_event(0, host_type, host_reason, host_posted, host_forwarded, host_ev_header);
      if (secure_ev)
        model_event(1, secure_type, secure_reason, secure_posted, secure_forwarded,
                    secure_ev_header);
      if (host_cpl) model_record(0, host_malformed);
      if (secure_cpl) model_record(1, secure_malformed);

      // Discards and Bus Master Enable drops
      h2s_discard_valid = $urandom_range(0, 19) == 0;
      h2s_discard_count = $urandom_range(0, 127);
      h2s_discard_cause_egress = $urandom_range(0, 1);
      s2h_discard_valid = $urandom_range(0, 19) == 0;
      s2h_discard_count = $urandom_range(0, 127);
      s2h_discard_cause_egress = $urandom_range(0, 1);
      host_bme_discard = $urandom_range(0, 9) == 0;
      secure_bme_discard = $urandom_range(0, 9) == 0;
      if (h2s_discard_valid) begin
        if (h2s_discard_cause_egress)
          secure_model_counters[`IPN_CNT_RESET_DISCARD] += h2s_discard_count;
        else host_model_counters[`IPN_CNT_RESET_DISCARD] += h2s_discard_count;
      end
      if (s2h_discard_valid) begin
        if (s2h_discard_cause_egress)
          host_model_counters[`IPN_CNT_RESET_DISCARD] += s2h_discard_count;
        else secure_model_counters[`IPN_CNT_RESET_DISCARD] += s2h_discard_count;
      end
      if (host_bme_discard) host_model_counters[`IPN_CNT_BME_DISCARD]++;
      if (secure_bme_discard) secure_model_counters[`IPN_CNT_BME_DISCARD]++;
      m_host_err_ready = $urandom_range(0, 9) != 0;
      m_secure_err_ready = $urandom_range(0, 9) != 0;
      @(posedge clk);
      #1;
      if (host_model_fill >= 15 || secure_model_fill >= 15) fifo_exact = 0;
    end
    idle_inputs();
    drain_requests();
    if (!fifo_exact) fail("a request queue came close to full in the random phase");
    check_counters();
  endtask

  task automatic test_counter_clear();
    // A clear in the same cycle as an increment leaves the increment
    @(posedge clk);
    #1;
    awaddr = `IPN_REG_COUNTERS_HOST + 4 * `IPN_CNT_RX_TLP;
    wdata = 0;
    wstrb = 4'hF;
    awvalid = 1;
    wvalid = 1;
    drive_cycle(1, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    model_event(0, 0, 0, 1, 1, host_ev_header);
    host_model_counters[`IPN_CNT_RX_TLP] = 1;
    @(negedge clk);
    if (!awready) fail("clear write not accepted at once");
    @(posedge clk);
    #1;
    awvalid = 0;
    wvalid = 0;
    idle_inputs();
    wait_cycles(2);
    // A plain clear of every counter
    for (int i = 1; i < `IPN_CNT_COUNT; i += 3) begin
      write_expect(`IPN_REG_COUNTERS_SECURE + 4 * i, $urandom);
      secure_model_counters[i] = 0;
    end
    write_expect(`IPN_REG_COUNTERS_HOST + 4 * `IPN_CNT_UR, 0, `IPN_AXI_RESP_SLVERR, 4'b1110);
    check_counters();
  endtask

  task automatic test_fifo_full_and_reset();
    // Ready low: one request, then pairs, so that a pair meets a single free slot. The
    // translator's request takes it. 16 come out in order.
    m_host_err_ready = 0;
    drive_cycle(1, 5'd12, `IPN_REASON_POISONED, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    model_event(0, 5'd12, `IPN_REASON_POISONED, 1, 0, host_ev_header);
    @(posedge clk);
    #1;
    for (int i = 0; i < 10; i++) begin
      drive_cycle(1, 5'd20, `IPN_REASON_OUTSIDE_WINDOW, 1, 0, 1, i[0], 0, 0, 0, 0, 0, 0, 0);
      model_event(0, 5'd20, `IPN_REASON_OUTSIDE_WINDOW, 1, 0, host_ev_header);
      model_record(0, i[0]);
      @(posedge clk);
      #1;
    end
    idle_inputs();
    wait_cycles(2);
    expect_equal("host queue model", host_expected.size(), 16);
    drain_requests();

    // Port reset empties the queue and keeps the counters
    m_secure_err_ready = 0;
    for (int i = 0; i < 5; i++) begin
      drive_cycle(0, 0, 0, 0, 0, 0, 0, 1, 5'd15, `IPN_REASON_POLICY, 0, 0, 0, 0);
      model_event(1, 5'd15, `IPN_REASON_POLICY, 0, 0, secure_ev_header);
      @(posedge clk);
      #1;
    end
    idle_inputs();
    secure_port_rst_n = 0;
    wait_cycles(3);
    expect_equal("secure valid in reset", m_secure_err_valid, 0);
    secure_port_rst_n = 1;
    m_secure_err_ready = 1;
    // A request in the first cycle after the reset
    drive_cycle(0, 0, 0, 0, 0, 0, 0, 1, 5'd20, `IPN_REASON_OUTSIDE_WINDOW, 0, 0, 0, 0);
    model_event(1, 5'd20, `IPN_REASON_OUTSIDE_WINDOW, 0, 0, secure_ev_header);
    @(posedge clk);
    #1;
    idle_inputs();
    drain_requests();
    check_counters();
  endtask

  task automatic test_containment();
    logic [31:0] status;
    write_expect(`IPN_REG_CONTAIN_MASK, 32'h0004_8000);
    model_write(`IPN_REG_CONTAIN_MASK, 32'h0004_8000, 0);
    // The random phase sent receiver overflows, which always contain
    axi_read(`IPN_REG_CONTAIN_STATUS, status);
    expect_equal("contained after the random phase", status[0], 1);
    write_expect(`IPN_REG_CONTAIN_STATUS, 32'h1);
    axi_read(`IPN_REG_CONTAIN_STATUS, status);
    expect_equal("containment left", status[0], 0);
    write_expect(`IPN_REG_IRQ_STATUS, 32'hFF);
    model_irq_status = 0;

    // CA enters (mask bit 15), a later overflow does not change the cause
    drive_cycle(0, 0, 0, 0, 0, 0, 0, 1, 5'd15, `IPN_REASON_POLICY, 0, 0, 0, 0);
    model_event(1, 5'd15, `IPN_REASON_POLICY, 0, 0, secure_ev_header);
    @(posedge clk);
    #1;
    drive_cycle(1, 5'd17, `IPN_REASON_OVERFLOW, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    model_event(0, 5'd17, `IPN_REASON_OVERFLOW, 1, 0, host_ev_header);
    @(posedge clk);
    #1;
    idle_inputs();
    wait_cycles(3);
    read_expect(`IPN_REG_CONTAIN_STATUS, {19'd0, 5'd15, 7'd0, 1'b1});
    axi_read(`IPN_REG_IRQ_STATUS, status);
    expect_equal("containment irq", status[`IPN_IRQ_CONTAINMENT], 1);
    expect_equal("error irq host", status[`IPN_IRQ_ERR_HOST], 1);
    expect_equal("error irq secure", status[`IPN_IRQ_ERR_SECURE], 1);

    // Exit together with a containing completion: containment stays
    @(posedge clk);
    #1;
    awaddr = `IPN_REG_CONTAIN_STATUS;
    wdata = 1;
    wstrb = 4'hF;
    awvalid = 1;
    wvalid = 1;
    drive_cycle(0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0, 0);
    model_record(0, 1);
    @(negedge clk);
    if (!awready) fail("exit write not accepted at once");
    @(posedge clk);
    #1;
    awvalid = 0;
    wvalid = 0;
    idle_inputs();
    wait_cycles(2);
    read_expect(`IPN_REG_CONTAIN_STATUS, {19'd0, 5'd15, 7'd0, 1'b1});

    // A plain exit leaves
    write_expect(`IPN_REG_CONTAIN_STATUS, 32'h1);
    axi_read(`IPN_REG_CONTAIN_STATUS, status);
    expect_equal("containment left again", status[0], 0);

    // Receiver overflow always contains, whatever the mask
    write_expect(`IPN_REG_CONTAIN_MASK, 32'h0);
    model_write(`IPN_REG_CONTAIN_MASK, 32'h0, 0);
    read_expect(`IPN_REG_CONTAIN_MASK, 32'h0002_0000);
    drive_cycle(0, 0, 0, 0, 0, 0, 0, 1, 5'd17, `IPN_REASON_OVERFLOW, 1, 0, 0, 0);
    model_event(1, 5'd17, `IPN_REASON_OVERFLOW, 1, 0, secure_ev_header);
    @(posedge clk);
    #1;
    idle_inputs();
    wait_cycles(2);
    read_expect(`IPN_REG_CONTAIN_STATUS, {19'd0, 5'd17, 7'd0, 1'b1});
    write_expect(`IPN_REG_CONTAIN_STATUS, 32'h1);
    drain_requests();
    check_counters();
  endtask

  // Containing errors among random data on inputs whose valid is low. Bit 16 is always in
  // the mask, so an idle completion record with malformed low would enter if its valid
  // were ignored.
  task automatic test_containment_idle_data();
    logic [4:0] types[] = '{0, 0, 12, 14, 15, 16, 17, 18, 20, 22};
    logic [31:0] status;
    int last_cause = -1;
    int entered = 0;
    for (int round = 0; round < 24; round++) begin
      logic [31:0] mask = $urandom | (32'd1 << `IPN_ERR_UNEXPECTED_CPL);
      bit quiet = (round % 3) == 0;
      int rate = $urandom_range(8, 40);
      bit contained = 0;
      int causes[$];

      write_expect(`IPN_REG_CONTAIN_MASK, mask);
      model_write(`IPN_REG_CONTAIN_MASK, mask, 0);
      m_host_err_ready = 1;
      m_secure_err_ready = 1;

      for (int step = 0; step < 48; step++) begin
        int found[$];

        // Random data everywhere
        host_ev_err_type = $urandom;
        host_ev_reason = $urandom;
        host_ev_posted = $urandom;
        host_ev_forwarded = $urandom;
        host_ev_header = {$urandom, $urandom, $urandom, $urandom};
        host_cpl_header = {$urandom, $urandom, $urandom, $urandom};
        host_cpl_malformed = $urandom;
        secure_ev_err_type = $urandom;
        secure_ev_reason = $urandom;
        secure_ev_posted = $urandom;
        secure_ev_forwarded = $urandom;
        secure_ev_header = {$urandom, $urandom, $urandom, $urandom};
        secure_cpl_header = {$urandom, $urandom, $urandom, $urandom};
        secure_cpl_malformed = $urandom;
        h2s_discard_count = $urandom;
        h2s_discard_cause_egress = $urandom;
        s2h_discard_count = $urandom;
        s2h_discard_cause_egress = $urandom;

        // Valids, with legal codes where they are set
        host_ev_valid = !quiet && $urandom_range(0, rate - 1) == 0;
        secure_ev_valid = !quiet && $urandom_range(0, rate - 1) == 0;
        host_cpl_valid = !quiet && $urandom_range(0, rate - 1) == 0;
        secure_cpl_valid = !quiet && $urandom_range(0, rate - 1) == 0;
        if (host_ev_valid) begin
          host_ev_err_type = types[$urandom_range(0, types.size() - 1)];
          host_ev_forwarded = (host_ev_err_type == 0) && (host_ev_reason == 0);
          if (host_ev_err_type == 0 && host_ev_reason == `IPN_REASON_OVERFLOW) host_ev_reason = 0;
          model_event(0, host_ev_err_type, host_ev_reason, host_ev_posted, host_ev_forwarded,
                      host_ev_header);
        end
        if (secure_ev_valid) begin
          secure_ev_err_type = types[$urandom_range(0, types.size() - 1)];
          secure_ev_forwarded = (secure_ev_err_type == 0) && (secure_ev_reason == 0);
          if (secure_ev_err_type == 0 && secure_ev_reason == `IPN_REASON_OVERFLOW)
            secure_ev_reason = 0;
          model_event(1, secure_ev_err_type, secure_ev_reason, secure_ev_posted,
                      secure_ev_forwarded, secure_ev_header);
        end
        if (host_cpl_valid) model_record(0, host_cpl_malformed);
        if (secure_cpl_valid) model_record(1, secure_cpl_malformed);

        // Errors of this cycle that enter containment
        if (host_ev_valid && host_ev_err_type != 0 && model_contain_mask[host_ev_err_type])
          found.push_back(host_ev_err_type);
        if (secure_ev_valid && secure_ev_err_type != 0 && model_contain_mask[secure_ev_err_type])
          found.push_back(secure_ev_err_type);
        if (host_cpl_valid) begin
          logic [4:0] record_type = host_cpl_malformed ? 5'd18 : 5'd16;
          if (model_contain_mask[record_type]) found.push_back(record_type);
        end
        if (secure_cpl_valid) begin
          logic [4:0] record_type = secure_cpl_malformed ? 5'd18 : 5'd16;
          if (model_contain_mask[record_type]) found.push_back(record_type);
        end
        if (!contained && found.size() != 0) begin
          contained = 1;
          causes = found;
        end
        @(posedge clk);
        #1;
      end
      idle_inputs();
      wait_cycles(2);

      // Status against the model, then leave
      axi_read(`IPN_REG_CONTAIN_STATUS, status);
      expect_equal($sformatf("containment after round %0d (quiet %0d, mask 0x%08h)", round,
                             quiet, model_contain_mask), status[0], contained);
      if (contained) begin
        checks++;
        if (!(int'(status[12:8]) inside {causes}))
          fail($sformatf("containment cause %0d is none of this cycle's errors", status[12:8]));
        last_cause = status[12:8];
        entered++;
      end else if (last_cause >= 0) begin
        expect_equal("cause kept after leaving", status[12:8], last_cause);
      end
      if (status[0]) write_expect(`IPN_REG_CONTAIN_STATUS, 32'h1);
      axi_read(`IPN_REG_CONTAIN_STATUS, status);
      expect_equal("containment left", status[0], 0);
      if (last_cause >= 0) expect_equal("cause after leaving", status[12:8], last_cause);
    end
    $display("containment entered in %0d of 24 rounds", entered);
    drain_requests();
    check_counters();
  endtask

  task automatic test_overflow_drop();
    logic [31:0] status;
    // An overflow without an error type from the host is a drop counted on port S
    drive_cycle(1, 0, `IPN_REASON_OVERFLOW, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    model_event(0, 0, `IPN_REASON_OVERFLOW, 1, 0, host_ev_header);
    secure_model_counters[`IPN_CNT_OVERFLOW_DROP]++;
    @(posedge clk);
    #1;
    idle_inputs();
    wait_cycles(2);
    expect_equal("secure DROP_COUNT", secure_drop_count, 1);
    expect_equal("host DROP_COUNT", host_drop_count, 0);
    axi_read(`IPN_REG_IRQ_STATUS, status);
    expect_equal("overflow drop irq", status[`IPN_IRQ_OVERFLOW_DROP], 1);
    check_counters();
  endtask

  task automatic global_reset();
    rst_n = 0;
    wait_cycles(2);
    rst_n = 1;
    reset_models();
  endtask

  task automatic reset_models();
    model_reset();
    for (int i = 0; i < `IPN_CNT_COUNT; i++) begin
      host_model_counters[i] = 0;
      secure_model_counters[i] = 0;
    end
    host_expected.delete();
    secure_expected.delete();
    host_model_fill = 0;
    secure_model_fill = 0;
    segments_reset();
  endtask

  // A write and a read held up through a reset of one and of three cycles. Neither is taken
  // while rst_n is low, both are taken in the first cycle after it, and both are answered.
  task automatic test_transfers_in_reset();
    logic [31:0] data;
    int lengths[2] = '{1, 3};

    foreach (lengths[i]) begin
      data = 32'h0000_0A00 + lengths[i];
      @(posedge clk);
      #1;
      rst_n = 0;
      awaddr = `IPN_REG_PACER_INTERVAL;
      wdata = data;
      wstrb = 4'hF;
      awvalid = 1;
      wvalid = 1;
      bready = 1;
      araddr = `IPN_REG_PACER_INTERVAL;
      arvalid = 1;
      rready = 1;

      // Nothing taken in reset
      repeat (lengths[i]) begin
        @(negedge clk);
        expect_equal("awready in reset", awready, 0);
        expect_equal("wready in reset", wready, 0);
        expect_equal("arready in reset", arready, 0);
        @(posedge clk);
        #1;
      end
      rst_n = 1;
      reset_models();

      // Both taken in the first cycle after it
      @(negedge clk);
      expect_equal("awready after reset", awready, 1);
      expect_equal("wready after reset", wready, 1);
      expect_equal("arready after reset", arready, 1);
      @(posedge clk);
      #1;
      awvalid = 0;
      wvalid = 0;
      arvalid = 0;
      expect_equal("bvalid after the write taken at reset exit", bvalid, 1);
      expect_equal("bresp after the write taken at reset exit", bresp, `IPN_AXI_RESP_OKAY);
      expect_equal("rvalid one cycle after the read", rvalid, 0);
      @(posedge clk);
      #1;
      expect_equal("bvalid after its handshake", bvalid, 0);
      expect_equal("rvalid after the read taken at reset exit", rvalid, 1);
      expect_equal("read taken with the write", rdata, model_global(`IPN_REG_PACER_INTERVAL));
      @(posedge clk);
      #1;
      expect_equal("rvalid after its handshake", rvalid, 0);

      // The write took effect
      model_write(`IPN_REG_PACER_INTERVAL, data, 0);
      read_expect(`IPN_REG_PACER_INTERVAL, data);
      check_plain_registers();
    end
  endtask

  task automatic expect_oneway_quiet(input string what);
    expect_equal({what, ": host posted filter"}, host_posted_filter, 0);
    expect_equal({what, ": secure posted filter"}, secure_posted_filter, 0);
    expect_equal({what, ": pacer stop"}, pacer_stop, 0);
    expect_equal({what, ": RX holds"}, {host_rx_hold, secure_rx_hold}, 2'b00);
  endtask

  task automatic test_reset_mid_commit();
    int waited = 0;

    // Global reset in the middle of a commit: everything back to reset values
    write_shadow('h00, 32'h1507);
    write_expect(`IPN_REG_COMMIT, 32'h1);
    wait_cycles(3);
    global_reset();
    // An access in the first cycle after reset
    read_expect(`IPN_REG_COMMIT_STATUS, 0);
    check_plain_registers();
    check_sets();
    check_live_outputs();
    check_counters();

    // An entry with its filter up, cut by the reset
    write_shadow('h80, 32'h1);
    flag_level[FlagSendEmpty] = 0;
    write_expect(`IPN_REG_COMMIT, 32'h1);
    while (!secure_posted_filter && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    expect_equal("filter up before the reset", secure_posted_filter, 1);
    global_reset();
    flags_ready();
    expect_oneway_quiet("after a reset during an entry");
    check_live_outputs();

    // An entry with the host's RX hold up, cut by the reset
    write_shadow('h80, 32'h1);
    flag_level[FlagSendEmpty] = 0;
    quiet_follow = 0;
    write_expect(`IPN_REG_COMMIT, 32'h1);
    waited = 0;
    while (!host_rx_hold && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    expect_equal("RX hold of the host alone before the reset", {host_rx_hold, secure_rx_hold},
                 2'b10);
    global_reset();
    flags_ready();
    expect_oneway_quiet("after a reset during an RX hold");
    check_live_outputs();

    // An exit with the pacer stopped, cut by the reset
    write_shadow('h80, 32'h1);
    run_commit(0);
    write_shadow('h80, 32'h0);
    flag_level[FlagExitReady] = 0;
    write_expect(`IPN_REG_COMMIT, 32'h1);
    wait_cycles(20);
    expect_equal("pacer stopped before the reset", pacer_stop, 1);
    global_reset();
    flags_ready();
    expect_oneway_quiet("after a reset during an exit");
    read_expect(`IPN_REG_COMMIT_STATUS, 0);
    check_live_outputs();
  endtask

  // ------------------------------------------------------------------
  // Segment tables and the commit's hold and drain

  // Word 0 keeps bit 0 (valid) and bits 31:13 of the target, word 1 bits 63:32
  localparam logic [31:0] SegmentLowMask = 32'hFFFF_E001;

  logic [31:0] segment_model[2][`IPN_SEGMENTS][2];

  function automatic logic [15:0] segment_address(input int side, input int index, input int word);
    return (side ? `IPN_REG_SEGMENTS_SECURE : `IPN_REG_SEGMENTS_HOST) + 16'(8 * index + 4 * word);
  endfunction

  task automatic segments_reset();
    for (int side = 0; side < 2; side++)
      for (int index = 0; index < `IPN_SEGMENTS; index++) segment_model[side][index] = '{0, 0};
  endtask

  task automatic write_segment(input int side, input int index, input int word,
                               input logic [31:0] data);
    write_expect(segment_address(side, index, word), data);
    segment_model[side][index][word] = word ? data : data & SegmentLowMask;
  endtask

  task automatic check_segment(input int side, input int index);
    for (int word = 0; word < 2; word++)
      read_expect(segment_address(side, index, word), segment_model[side][index][word]);
  endtask

  // Hold and busy seen during a commit
  bit hold_watch = 0;
  logic [`IPN_WINDOWS-1:0] host_hold_seen, secure_hold_seen;
  int hold_first_cycle;

  always @(posedge clk) begin
    if (hold_watch) begin
      if ((host_hold | secure_hold) != 0 && hold_first_cycle < 0) hold_first_cycle = cycle;
      host_hold_seen <= host_hold_seen | host_hold;
      secure_hold_seen <= secure_hold_seen | secure_hold;
    end
  end

  // Starts a commit while the given windows report reads, holds them for a while, then
  // lets them drain and waits for the flip. expect_host and expect_secure are the windows
  // the specification calls affected.
  task automatic commit_with_reads(input logic [`IPN_WINDOWS-1:0] busy_host,
                                   input logic [`IPN_WINDOWS-1:0] busy_secure,
                                   input logic [`IPN_WINDOWS-1:0] expect_host,
                                   input logic [`IPN_WINDOWS-1:0] expect_secure,
                                   input string what);
    logic [31:0] status;
    bit waits = ((busy_host & expect_host) | (busy_secure & expect_secure)) != 0;
    bit old_epoch = model_epoch;
    int released;
    int polls = 0;

    host_hold_seen = '0;
    secure_hold_seen = '0;
    hold_first_cycle = -1;
    host_win_busy = busy_host;
    secure_win_busy = busy_secure;
    hold_watch = 1;
    write_expect(`IPN_REG_COMMIT, 32'h1);

    // Affected reads outstanding: nothing goes live, writes are refused
    if (waits) begin
      wait_cycles(600);
      read_expect(`IPN_REG_COMMIT_STATUS, {model_commits, 13'd0, model_epoch, model_refused, 1'b1});
      expect_equal({what, ": epoch during the drain"}, live_epoch, old_epoch);
      write_expect(segment_address(0, 5, 0), 32'hFFFF_FFFF, `IPN_AXI_RESP_SLVERR);
      write_expect(segment_address(1, 9, 1), 32'hFFFF_FFFF, `IPN_AXI_RESP_SLVERR);
      write_expect(16'h0408, 32'hFFFF_FFFF, `IPN_AXI_RESP_SLVERR);
      write_expect(`IPN_REG_COMMIT, 32'h1, `IPN_AXI_RESP_SLVERR);
      expect_equal({what, ": host hold while draining"}, host_hold, expect_host);
      expect_equal({what, ": secure hold while draining"}, secure_hold, expect_secure);
    end

    // Reads through affected windows drain; those of other windows stay
    host_win_busy = busy_host & ~expect_host;
    secure_win_busy = busy_secure & ~expect_secure;
    released = cycle;
    do begin
      axi_read(`IPN_REG_COMMIT_STATUS, status);
      polls++;
    end while (status[0] && polls < 1000);
    hold_watch = 0;
    checks++;
    if (status[0]) fail({what, ": commit never went live"});
    else if (cycle - released > 2000)
      fail($sformatf("%s: live %0d cycles after the drain", what, cycle - released));
    live_model = shadow_model;
    model_epoch = !model_epoch;
    model_refused = 0;
    model_commits++;
    model_irq_status[`IPN_IRQ_COMMIT_DONE] = 1;
    expect_equal({what, ": COMMIT_STATUS"}, status,
                 {model_commits, 13'd0, model_epoch, model_refused, 1'b0});
    expect_equal({what, ": host windows held"}, host_hold_seen, expect_host);
    expect_equal({what, ": secure windows held"}, secure_hold_seen, expect_secure);
    expect_equal({what, ": host hold after the flip"}, host_hold, 0);
    expect_equal({what, ": secure hold after the flip"}, secure_hold, 0);
    check_live_outputs();
    host_win_busy = '0;
    secure_win_busy = '0;
  endtask

  task automatic test_segments();
    int index;

    // Every segment of both sides, low word only on some, and read back
    for (int side = 0; side < 2; side++)
      for (int i = 0; i < `IPN_SEGMENTS; i++) begin
        if (i % 3 != 2) write_segment(side, i, 0, $urandom);
        if (i % 3 != 1) write_segment(side, i, 1, $urandom);
      end
    for (int side = 0; side < 2; side++)
      for (int i = 0; i < `IPN_SEGMENTS; i++) check_segment(side, i);

    // Bad strobes are refused and change nothing
    index = $urandom_range(0, `IPN_SEGMENTS - 1);
    write_expect(segment_address(1, index, 0), 32'h1234_5679, `IPN_AXI_RESP_SLVERR, 4'b1110);
    check_segment(1, index);

    // A commit copies them with the rest of the shadow; the shadow reads back unchanged
    run_commit();
    for (int side = 0; side < 2; side++)
      for (int i = 0; i < `IPN_SEGMENTS; i += 17) check_segment(side, i);
  endtask

  task automatic test_hold_and_drain();
    write_expect(`IPN_REG_IRQ_STATUS, 32'hFF);
    model_write(`IPN_REG_IRQ_STATUS, 32'hFF, 0);

    // Nothing written since the last live commit: no hold, and reads anywhere do not matter
    commit_with_reads(2'b11, 2'b11, 2'b00, 2'b00, "nothing written");

    // Each window alone
    write_shadow('h08, 32'h4010_0000);
    commit_with_reads(2'b11, 2'b11, 2'b01, 2'b00, "host direct target");
    write_shadow('h10, 32'h0000_1407);
    commit_with_reads(2'b11, 2'b11, 2'b10, 2'b00, "host lookup-table control");
    write_shadow('h4C, 32'h0000_0002);
    commit_with_reads(2'b11, 2'b11, 2'b00, 2'b01, "secure direct target");
    write_segment(1, 77, 1, 32'h0000_0042);
    commit_with_reads(2'b11, 2'b11, 2'b00, 2'b10, "secure segment");
    write_segment(0, 3, 0, 32'h0AB0_2001);
    commit_with_reads(2'b11, 2'b00, 2'b10, 2'b00, "host segment");

    // Only the busy windows that are affected delay the flip
    write_shadow('h40, 32'h0000_1507);
    commit_with_reads(2'b00, 2'b10, 2'b00, 2'b01, "secure direct, reads elsewhere");

    // A write of the same value still makes the window affected
    write_shadow('h0C, shadow_model.dwin_target[0][63:32]);
    commit_with_reads(2'b01, 2'b00, 2'b01, 2'b00, "host direct, same value");

    // MODE and a secure range affect every window
    write_shadow('h80, 32'h0000_0000);
    commit_with_reads(2'b10, 2'b01, 2'b11, 2'b11, "MODE");
    write_range(2, 1, 52'h0_0000_0777_0000, 52'h0_0000_0777_00FF);
    commit_with_reads(2'b01, 2'b10, 2'b11, 2'b11, "secure range");

    // Writes clear with the commit that went live
    commit_with_reads(2'b11, 2'b11, 2'b00, 2'b00, "after a live commit");
    check_sets();
  endtask

  task automatic test_segments_after_reset();
    // A half never written since rst_n reads zero, whatever the table held before
    rst_n = 0;
    wait_cycles(2);
    rst_n = 1;
    model_reset();
    segments_reset();
    for (int i = 0; i < `IPN_SEGMENTS; i += 9) begin
      write_segment(0, i, 0, 32'hFFFF_FFFF);
      write_segment(1, i + 1, 1, 32'hFFFF_FFFF);
    end
    for (int i = 0; i < `IPN_SEGMENTS; i++) begin
      check_segment(0, i);
      check_segment(1, i);
    end
  endtask

  // ------------------------------------------------------------------
  // One-way entry and exit
  // A commit enters the mode when the shadow MODE enables it and the live one does not or
  // names the other direction, and leaves it in the mirror case. Direction 0 makes the host
  // the sender. Sides are numbered 0 for the host and 1 for the secure port.

  function automatic bit mode_enters(input logic [1:0] live, input logic [1:0] shadow);
    return shadow[0] && (!live[0] || (live[1] != shadow[1]));
  endfunction

  function automatic bit mode_leaves(input logic [1:0] live, input logic [1:0] shadow);
    return live[0] && (!shadow[0] || (live[1] != shadow[1]));
  endfunction

  // Records decided before the receiver filter rose reach the queue flag within 16 cycles,
  // so the flag may be trusted once the filter has been up that long.
  localparam int FilterGuard = 16;

  // Monitor of the rules, on while oneway_watch is set. IRQ_ENABLE then holds the two
  // commit bits and IRQ_STATUS is cleared before every commit, so irq marks its end.
  bit oneway_watch = 0;
  bit watch_running = 0;
  bit watch_entering = 0;
  bit watch_leaving = 0;
  bit watch_refuse = 0;
  bit watch_start_epoch = 0;
  int watch_new_sender = 0;
  int watch_old_sender = 0;
  int watch_accept = -1;
  int watch_end = -1;
  int watch_filter_rise = -1;
  int watch_pacer_rise = -1;
  int last_reads_empty = -1;
  int last_send_empty[2] = '{-1, -1};
  int last_exit_ready[2] = '{-1, -1};
  logic [1:0] watch_filter_before = '0;
  bit watch_hold_before = 0;
  int watch_refusals = 0;
  int watch_entries = 0;
  int watch_exits = 0;
  int watch_rx_hold_rise = -1;
  int watch_rx_holds = 0;
  logic [1:0] watch_rx_hold_before = '0;
  logic [1:0] watch_rx_cause_before = '0;

  always @(posedge clk) begin
    logic [1:0] filter;
    logic [1:0] rx_hold;
    logic [1:0] rx_cause;
    bit hold_now;
    bit ours;
    filter   = {secure_posted_filter, host_posted_filter};
    hold_now = (host_hold | secure_hold) != 0;
    rx_hold  = {secure_rx_hold, host_rx_hold};
    // What raises the RX hold of a side in the copy step: both read paths empty, the others
    // quiet toward the side, and its queue not empty
    for (int side = 0; side < 2; side++) begin
      rx_cause[side] = h2s_reads_empty && s2h_reads_empty &&
          (side == 0 ? to_host_others_quiet && !to_host_send_empty :
                       to_secure_others_quiet && !to_secure_send_empty);
    end
    if (rx_hold == 2'b11) fail("RX holds of both sides at once");
    if (!rst_n || !oneway_watch) begin
      watch_running = 0;
      watch_end = -1;
    end else begin
      // RX hold: only for the new sender of an entry, in its copy step, which starts
      // FilterGuard cycles after the filter rose. It rises in the cycle after its cause, stays
      // up until the flip step, and is down in the cycle that shows the flip.
      for (int side = 0; side < 2; side++) begin
        ours = watch_running && watch_entering && !watch_refuse && side == watch_new_sender &&
            watch_filter_rise >= 0;
        if (rx_hold[side] && !(ours && cycle > watch_filter_rise + FilterGuard))
          fail($sformatf("RX hold of side %0d outside the copy step of an entry onto it", side));
        if (rx_hold[side] && !watch_rx_hold_before[side]) begin
          checks++;
          watch_rx_holds++;
          if (watch_rx_hold_rise < 0) watch_rx_hold_rise = cycle;
          if (!watch_rx_cause_before[side])
            fail($sformatf("RX hold of side %0d rose without its cause in the cycle before", side));
        end
        if (watch_running && irq) begin
          if (rx_hold[side]) fail($sformatf("RX hold of side %0d still up at the flip", side));
        end else begin
          if (watch_rx_hold_before[side] && !rx_hold[side])
            fail($sformatf("RX hold of side %0d dropped before the flip", side));
          if (ours && cycle > watch_filter_rise + FilterGuard && watch_rx_cause_before[side] &&
              !rx_hold[side])
            fail($sformatf("RX hold of side %0d not raised in the copy step", side));
        end
      end

      // Filters: only the receiver-to-be of a running entry, dropping with the hold
      for (int side = 0; side < 2; side++) begin
        if (filter[side] && !(watch_running && watch_entering && side != watch_new_sender))
          fail($sformatf("posted filter of side %0d outside an entry onto side %0d", side,
                         1 - side));
        if (filter[side] && !watch_filter_before[side] && watch_running) begin
          watch_filter_rise = cycle;
          checks++;
          if (last_reads_empty < watch_accept)
            fail("posted filter rose before both read paths were seen empty");
        end
        if (!filter[side] && watch_filter_before[side]) begin
          expect_equal("filter drop in the cycle after the flip", cycle, watch_end + 1);
          expect_equal("hold drops with the filter", {watch_hold_before, hold_now}, 2'b10);
        end
      end

      if (watch_running && irq) begin
        // End of the commit: a flip or a refusal
        watch_running = 0;
        watch_end = cycle;
        expect_equal("pacer stop once the commit has ended", pacer_stop, 0);
        expect_equal("flip, not refusal", live_epoch != watch_start_epoch, !watch_refuse);
        if (watch_refuse) begin
          watch_refusals++;
          expect_equal("no filter in a refused commit", watch_filter_rise, -1);
        end else begin
          if (watch_entering) begin
            watch_entries++;
            expect_equal("receiver filter up at the flip", filter[1-watch_new_sender], 1);
            checks++;
            if (watch_filter_rise < 0) fail("entry flipped without a filter");
            else if (last_send_empty[watch_new_sender] < watch_filter_rise + FilterGuard - 1)
              fail($sformatf("entry flipped with the queue last seen empty at %0d, filter at %0d",
                             last_send_empty[watch_new_sender], watch_filter_rise));
          end
          if (watch_leaving) begin
            watch_exits++;
            checks++;
            if (last_exit_ready[watch_old_sender] < watch_accept)
              fail("exit flipped before the old sender was ready");
          end
        end
      end else if (watch_running) begin
        if (live_epoch != watch_start_epoch) fail("epoch changed before the end of the commit");
        if (pacer_stop && watch_pacer_rise < 0) watch_pacer_rise = cycle;
        if (cycle >= watch_accept + 2)
          expect_equal("pacer stop while a commit runs", pacer_stop, watch_leaving);
        else if (!watch_leaving)
          expect_equal("pacer stop after a COMMIT write that does not leave", pacer_stop, 0);
      end else begin
        expect_equal("pacer stop between commits", pacer_stop, 0);
      end

      // Start: an accepted COMMIT write with bit 0 while no commit runs
      if (!watch_running && awvalid && awready && wvalid && (wstrb == 4'hF) &&
          (awaddr == `IPN_REG_COMMIT) && wdata[0]) begin
        watch_running = 1;
        watch_accept = cycle;
        watch_entering = mode_enters(live_model.mode, shadow_model.mode);
        watch_leaving = mode_leaves(live_model.mode, shadow_model.mode);
        watch_new_sender = shadow_model.mode[1];
        watch_old_sender = live_model.mode[1];
        watch_refuse = commit_would_refuse();
        watch_start_epoch = live_epoch;
        watch_end = -1;
        watch_filter_rise = -1;
        watch_pacer_rise = -1;
        watch_rx_hold_rise = -1;
      end

      if (h2s_reads_empty && s2h_reads_empty) last_reads_empty = cycle;
      if (to_host_send_empty) last_send_empty[0] = cycle;
      if (to_secure_send_empty) last_send_empty[1] = cycle;
      if (host_exit_ready) last_exit_ready[0] = cycle;
      if (secure_exit_ready) last_exit_ready[1] = cycle;
    end
    watch_filter_before = filter;
    watch_hold_before   = hold_now;
    watch_rx_hold_before = rx_hold;
    watch_rx_cause_before = rx_cause;
  end

  task automatic flags_ready();
    flag_pulse = '0;
    flag_level = '1;
    quiet_follow = 1;
  endtask

  // Flags marked in flag_pulse show ready in about one cycle of four
  always @(posedge clk) begin
    #2;
    for (int i = 0; i < Flags; i++) if (flag_pulse[i]) flag_level[i] = $urandom_range(0, 3) == 0;
  end

  // Releases a group of flags after the delay, if it was held, and notes the cycle
  task automatic release_group(input int group, input int delay, inout int release_cycle);
    if (release_cycle == 0) begin
      wait_cycles(delay);
      flag_pulse[2*group+:2] = 2'b00;
      #2;
      flag_level[2*group+:2] = 2'b11;
      release_cycle = cycle;
    end
  endtask

  // One commit that writes MODE. Every group of flags (read paths, send empty, exit ready,
  // others quiet) with a delay goes low and is released that many cycles after the COMMIT
  // write. The flags the commit depends on are held, or pulse with pulse_held. The others are
  // held with them (other 0), ready throughout (other 1) or pulse (other 2), so a commit that
  // looked at the wrong port would flip early. The others-quiet flags, which only raise the
  // RX hold, have their delay in quiet_delay, and follow the send-empty flags while it is
  // negative.
  int quiet_delay = -1;

  typedef struct {
    int duration;
    int release_cycle[4];
    int filter_rise;
    int rx_hold_rise;
    int pacer_rise;
    int end_cycle;
    bit entering;
    bit leaving;
    bit refused;
    bit pulsed;
  } oneway_result_t;

  task automatic oneway_commit(input logic [1:0] mode, input int reads_delay, input int send_delay,
                               input int exit_delay, input int other, input bit pulse_held,
                               output oneway_result_t result);
    logic [31:0] status;
    logic [Flags-1:0] matter;
    int delay[4];
    int new_sender = mode[1];
    int old_sender = live_model.mode[1];
    int polls = 0;

    write_shadow('h80, {30'd0, mode});
    write_expect(`IPN_REG_IRQ_STATUS, 32'h3);
    model_write(`IPN_REG_IRQ_STATUS, 32'h3, 0);
    result.entering = mode_enters(live_model.mode, mode);
    result.leaving = mode_leaves(live_model.mode, mode);
    result.refused = commit_would_refuse();
    result.pulsed = pulse_held;

    matter[FlagH2sReads] = result.entering;
    matter[FlagS2hReads] = result.entering;
    matter[FlagSendEmpty+0] = result.entering && new_sender == 0;
    matter[FlagSendEmpty+1] = result.entering && new_sender == 1;
    matter[FlagExitReady+0] = result.leaving && old_sender == 0;
    matter[FlagExitReady+1] = result.leaving && old_sender == 1;
    matter[FlagOthersQuiet+0] = result.entering && new_sender == 0;
    matter[FlagOthersQuiet+1] = result.entering && new_sender == 1;
    delay = '{reads_delay, send_delay, exit_delay, (quiet_delay < 0) ? 0 : quiet_delay};
    quiet_follow = quiet_delay < 0;
    for (int i = 0; i < Flags; i++) begin
      flag_pulse[i] = 0;
      if (delay[i/2] == 0) begin
        flag_level[i] = 1;
      end else if (matter[i]) begin
        flag_level[i] = 0;
        flag_pulse[i] = pulse_held;
      end else begin
        flag_level[i] = other == 1;
        flag_pulse[i] = other == 2;
      end
    end
    for (int group = 0; group < 4; group++)
      result.release_cycle[group] = (flag_level[2*group+:2] == 2'b11) ? -1 : 0;

    write_expect(`IPN_REG_COMMIT, 32'h1);
    fork
      release_group(0, delay[0], result.release_cycle[0]);
      release_group(1, delay[1], result.release_cycle[1]);
      release_group(2, delay[2], result.release_cycle[2]);
      release_group(3, delay[3], result.release_cycle[3]);
      begin
        // Shadow writes are still refused while the commit waits
        write_expect(`IPN_REG_MODE, 32'h0, `IPN_AXI_RESP_SLVERR);
        do begin
          axi_read(`IPN_REG_COMMIT_STATUS, status);
          polls++;
        end while (status[0] && polls < 2000);
      end
    join
    flags_ready();
    wait_cycles(3);

    checks++;
    if (status[0]) fail("one-way commit never finished");
    if (result.refused) begin
      model_refused = 1;
      model_irq_status[`IPN_IRQ_COMMIT_REFUSED] = 1;
    end else begin
      live_model = shadow_model;
      model_epoch = !model_epoch;
      model_refused = 0;
      model_commits++;
      model_irq_status[`IPN_IRQ_COMMIT_DONE] = 1;
    end
    expect_equal("COMMIT_STATUS after a one-way commit", status,
                 {model_commits, 13'd0, model_epoch, model_refused, 1'b0});
    check_live_outputs();
    result.duration = watch_end - watch_accept;
    result.end_cycle = watch_end;
    result.filter_rise = watch_filter_rise;
    result.pacer_rise = watch_pacer_rise;
    result.rx_hold_rise = watch_rx_hold_rise;
  endtask

  // Cycles from the COMMIT write to the flip of a commit that stays, measured first
  int plain_duration = -1;

  // Order of a commit's end against the releases of the flags. Pulsing flags may let the
  // commit go on before their release, so only the monitor judges those. With late, the
  // groups the commit does not depend on are released after it would have ended, so it
  // must end before them. A commit that stays takes as long as any other that stays.
  task automatic expect_order(input string what, input oneway_result_t result,
                              input bit late = 1);
    int reads_release = result.pulsed ? -1 : result.release_cycle[0];
    int send_release = result.pulsed ? -1 : result.release_cycle[1];
    int exit_release = result.pulsed ? -1 : result.release_cycle[2];
    checks++;
    if (result.entering && !result.refused) begin
      if (reads_release >= 0 && result.filter_rise <= reads_release)
        fail($sformatf("%s: filter at %0d before the read paths emptied at %0d", what,
                       result.filter_rise, reads_release));
      if (send_release >= 0 && result.end_cycle <= send_release)
        fail($sformatf("%s: flip at %0d before the queue emptied at %0d", what,
                       result.end_cycle, send_release));
      if (result.end_cycle < result.filter_rise + FilterGuard)
        fail($sformatf("%s: flip at %0d within the guard of the filter at %0d", what,
                       result.end_cycle, result.filter_rise));
    end else begin
      expect_equal({what, ": no filter"}, result.filter_rise, -1);
      if (late && result.release_cycle[0] >= 0 && result.end_cycle > result.release_cycle[0])
        fail($sformatf("%s: waited for the read paths", what));
      if (late && result.release_cycle[1] >= 0 && result.end_cycle > result.release_cycle[1])
        fail($sformatf("%s: waited for the queue", what));
    end
    if (result.leaving) begin
      checks++;
      if (result.pacer_rise < 0) fail({what, ": the pacer never stopped"});
      if (!result.refused && exit_release >= 0 && result.end_cycle <= exit_release)
        fail($sformatf("%s: flip at %0d before the old sender was ready at %0d", what,
                       result.end_cycle, exit_release));
    end else begin
      expect_equal({what, ": pacer never stopped"}, result.pacer_rise, -1);
      if (late && result.release_cycle[2] >= 0 && result.end_cycle > result.release_cycle[2])
        fail($sformatf("%s: waited for exit ready", what));
    end
    if (!result.entering && !result.leaving && !result.refused && plain_duration >= 0)
      expect_equal({what, ": length of a commit that stays"}, result.duration, plain_duration);
  endtask

  task automatic oneway_watch_on();
    write_expect(`IPN_REG_IRQ_ENABLE, 32'h3);
    model_write(`IPN_REG_IRQ_ENABLE, 32'h3, 0);
    oneway_watch = 1;
  endtask

  task automatic oneway_watch_off();
    oneway_watch = 0;
    write_expect(`IPN_REG_IRQ_ENABLE, 32'h0);
    model_write(`IPN_REG_IRQ_ENABLE, 32'h0, 0);
  endtask

  task automatic test_oneway_scenarios();
    oneway_result_t result;
    oneway_watch_on();

    // From off, whatever the earlier tests left live
    if (live_model.mode[0]) oneway_commit(2'b00, 0, 0, 0, 0, 0, result);

    // Staying off looks at no flag
    oneway_commit(2'b00, 600, 600, 600, 0, 0, result);
    expect_order("stay off", result);
    plain_duration = result.duration;

    // Entry and exit with every flag ready
    oneway_commit(2'b01, 0, 0, 0, 0, 0, result);
    expect_order("entry, flags ready", result);
    $display("entry, flags ready: %0d cycles from COMMIT to flip, %0d more than a stay",
             result.duration, result.duration - plain_duration);
    oneway_commit(2'b00, 0, 0, 0, 0, 0, result);
    expect_order("exit, flags ready", result);
    $display("exit, flags ready: %0d cycles from COMMIT to flip, %0d more than a stay",
             result.duration, result.duration - plain_duration);

    // Entry, host sending: reads, then the queue toward the host; exit ready is no concern
    oneway_commit(2'b01, 300, 600, 900, 0, 0, result);
    expect_order("entry of the host", result);
    $display("entry: filter %0d cycles after the read paths, flip %0d cycles after the queue",
             result.filter_rise - result.release_cycle[0],
             result.end_cycle - result.release_cycle[1]);

    // Staying on: no pacer stop, no filter, no wait
    oneway_commit(2'b01, 500, 500, 500, 0, 0, result);
    expect_order("stay on", result);

    // Exit of the host waits for the host alone
    oneway_commit(2'b00, 700, 700, 400, 1, 0, result);
    expect_order("exit of the host", result);
    $display("exit: flip %0d cycles after exit ready", result.end_cycle - result.release_cycle[2]);

    // Entry of the secure port, its queue empty before the read paths
    oneway_commit(2'b11, 400, 50, 0, 1, 0, result);
    expect_order("entry of the secure port", result);

    // Change of direction, secure to host: exit ready last
    oneway_commit(2'b01, 150, 300, 600, 1, 0, result);
    expect_order("secure to host", result);

    // Change of direction, host to secure: the queue last
    oneway_commit(2'b11, 100, 700, 200, 1, 0, result);
    expect_order("host to secure", result);

    // The flags of the uninvolved port pulse while the right ones are held
    oneway_commit(2'b01, 250, 450, 650, 2, 0, result);
    expect_order("secure to host, other port pulsing", result);
    oneway_commit(2'b00, 300, 300, 200, 2, 0, result);
    expect_order("exit of the host, other port pulsing", result);

    // The others quiet toward the new sender while its queue is not empty: its RX hold rises
    // in the copy step and stays up until the flip, which still waits for the queue
    quiet_delay = 0;
    oneway_commit(2'b01, 100, 400, 0, 1, 0, result);
    expect_order("entry of the host, others quiet", result);
    checks++;
    if (result.rx_hold_rise < 0) fail("entry of the host, others quiet: no RX hold");
    $display("RX hold: up %0d cycles after the filter, flip %0d cycles after the queue",
             result.rx_hold_rise - result.filter_rise, result.end_cycle - result.release_cycle[1]);

    // Quiet only late, the other side's flag up throughout: the hold waits for the new
    // sender's own flag
    quiet_delay = 250;
    oneway_commit(2'b11, 50, 500, 0, 1, 0, result);
    expect_order("host to secure, others quiet late", result);
    checks++;
    if (result.rx_hold_rise <= result.release_cycle[3])
      fail($sformatf("host to secure: RX hold at %0d, the others quiet at %0d",
                     result.rx_hold_rise, result.release_cycle[3]));

    // A commit that only leaves raises no hold
    quiet_delay = 0;
    oneway_commit(2'b00, 0, 300, 0, 0, 0, result);
    expect_order("exit of the secure port, others quiet", result);
    expect_equal("no RX hold when leaving", result.rx_hold_rise, -1);
    quiet_delay = -1;

    oneway_watch_off();
  endtask

  // Random MODE values and flag timing, some with pulsing flags. The monitor checks every
  // cycle against what the flags showed.
  task automatic test_oneway_random();
    oneway_result_t result;
    int entries = watch_entries;
    int exits = watch_exits;
    int rx_holds = watch_rx_holds;
    oneway_watch_on();
    for (int round = 0; round < 80; round++) begin
      logic [1:0] mode = 2'($urandom_range(0, 3));
      int delay[3];
      foreach (delay[group]) delay[group] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 300);
      quiet_delay = ($urandom_range(0, 3) == 0) ? -1 :
          ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 300);
      // An entry with the others quiet mostly keeps its queue busy past the copy step
      if (quiet_delay >= 0 && mode_enters(live_model.mode, mode) && $urandom_range(0, 3) != 0)
        delay[1] = delay[0] + $urandom_range(40, 300);
      if ($urandom_range(0, 4) == 0) mode = live_model.mode;
      if ($urandom_range(0, 3) == 0) write_shadow('h08, $urandom);
      oneway_commit(mode, delay[0], delay[1], delay[2], $urandom_range(0, 2),
                    $urandom_range(0, 2) == 0, result);
      expect_order($sformatf("random round %0d", round), result, 0);
    end
    quiet_delay = -1;
    $display("one-way random: %0d entries and %0d exits, %0d RX holds", watch_entries - entries,
             watch_exits - exits, watch_rx_holds - rx_holds);
    checks++;
    if (watch_entries - entries < 10 || watch_exits - exits < 10 || watch_rx_holds - rx_holds < 5)
      fail("too few entries, exits or RX holds in the random phase");
    oneway_watch_off();
  endtask

  // Under the lock: refused commits that leave and enter
  task automatic test_oneway_refused();
    oneway_result_t result;
    int refusals = watch_refusals;
    oneway_watch_on();

    // Ranges as live and the host window off, so that commits go through
    for (int r = 0; r < Ranges; r++)
      write_range(r, live_model.range_enable[r], live_model.range_base[r],
                  live_model.range_limit[r]);
    write_host_window(0, 0, 0, 20, 0);
    oneway_commit(2'b01, 0, 0, 0, 0, 0, result);
    expect_equal("entry under the lock", result.refused, 0);

    // A leaving commit with a changed range is refused, which ends the pacer stop
    write_range(3, !live_model.range_enable[3], 52'h123, 52'h456);
    oneway_commit(2'b00, 0, 0, 800, 0, 0, result);
    expect_equal("exit refused", result.refused, 1);
    expect_order("refused exit", result);
    checks++;
    if (result.end_cycle >= result.release_cycle[2]) fail("a refused exit waited for exit ready");

    // A refused change of direction raises no filter
    oneway_commit(2'b11, 0, 0, 0, 0, 0, result);
    expect_equal("direction change refused", result.refused, 1);
    expect_order("refused direction change", result);

    // Mend the range and leave
    write_range(3, live_model.range_enable[3], live_model.range_base[3], live_model.range_limit[3]);
    oneway_commit(2'b00, 0, 0, 0, 0, 0, result);
    expect_equal("exit after mending", result.refused, 0);
    expect_equal("refusals seen", watch_refusals - refusals, 2);
    oneway_watch_off();
  endtask

  initial begin
    model_reset();
    segments_reset();
    for (int i = 0; i < `IPN_CNT_COUNT; i++) begin
      host_model_counters[i] = 0;
      secure_model_counters[i] = 0;
    end
    idle_inputs();
    rst_n = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;

    $display("-- reset_values at cycle %0d", cycle);
    test_reset_values();
    $display("-- plain_registers at cycle %0d", cycle);
    test_plain_registers();
    random_backpressure = 1;
    $display("-- shadow_and_commit at cycle %0d", cycle);
    test_shadow_and_commit();
    random_backpressure = 0;
    $display("-- segments at cycle %0d", cycle);
    test_segments();
    $display("-- hold_and_drain at cycle %0d", cycle);
    test_hold_and_drain();
    $display("-- oneway_scenarios at cycle %0d", cycle);
    test_oneway_scenarios();
    $display("-- oneway_random at cycle %0d", cycle);
    test_oneway_random();
    $display("-- lock at cycle %0d", cycle);
    test_lock();
    $display("-- oneway_refused at cycle %0d", cycle);
    test_oneway_refused();
    $display("-- time at cycle %0d", cycle);
    test_time();
    $display("-- irq_and_log at cycle %0d", cycle);
    test_irq_and_log();
    $display("-- read_write_same_cycle at cycle %0d", cycle);
    test_read_write_same_cycle();
    $display("-- counters_random at cycle %0d", cycle);
    test_counters_random();
    $display("-- counter_clear at cycle %0d", cycle);
    test_counter_clear();
    $display("-- fifo_full_and_reset at cycle %0d", cycle);
    test_fifo_full_and_reset();
    $display("-- containment at cycle %0d", cycle);
    test_containment();
    $display("-- containment_idle_data at cycle %0d", cycle);
    test_containment_idle_data();
    $display("-- overflow_drop at cycle %0d", cycle);
    test_overflow_drop();
    $display("-- reset_mid_commit at cycle %0d", cycle);
    test_reset_mid_commit();
    $display("-- segments_after_reset at cycle %0d", cycle);
    test_segments_after_reset();
    $display("-- transfers_in_reset at cycle %0d", cycle);
    test_transfers_in_reset();

    if (errors == 0 && checks > 1000) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    #2_000_000;
    $display("TEST FAILED (time-out at cycle %0d: aw %b/%b b %b/%b ar %b/%b r %b/%b)", cycle,
             awvalid, awready, bvalid, bready, arvalid, arready, rvalid, rready);
    $finish;
  end

endmodule
