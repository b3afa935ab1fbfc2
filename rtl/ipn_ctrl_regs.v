// Management registers over AXI4-Lite.
// Software fills the shadow set (ipn_shadow_set) and writes COMMIT. The commit sequencer
// (ipn_commit_seq) decides when the shadow is copied into the inactive live bank and when
// live_epoch flips, so translation always decides a TLP from one complete bank. This
// module decodes writes, holds the plain registers, time and interrupts, and lays out the
// global words for the read channel (ipn_ctrl_read).

`include "ipn_defs.vh"

module ipn_ctrl_regs #(
    parameter integer LUT_WINDOW_EN = 1,
    parameter integer DOORBELL_EN   = 1,
    parameter integer READ_PATH_EN  = 1
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`IPN_AXI_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`IPN_AXI_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`IPN_AXI_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`IPN_AXI_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    // live configuration, bank b at [b*W +: W]
    output wire                                        live_epoch,
    output wire [                                 1:0] host_dwin_enable,
    output wire [                                 1:0] host_dwin_allow_posted,
    output wire [                                 1:0] host_dwin_allow_np,
    output wire [               2*`IPN_WIN_SIZE_W-1:0] host_dwin_size,
    output wire [                   2*`IPN_ADDR_W-1:0] host_dwin_target,
    output wire [                                 1:0] secure_dwin_enable,
    output wire [                                 1:0] secure_dwin_allow_posted,
    output wire [                                 1:0] secure_dwin_allow_np,
    output wire [               2*`IPN_WIN_SIZE_W-1:0] secure_dwin_size,
    output wire [                   2*`IPN_ADDR_W-1:0] secure_dwin_target,
    output wire [                                 1:0] oneway_enable,
    output wire [                                 1:0] oneway_dir,
    output wire [            2*`IPN_SECURE_RANGES-1:0] secure_range_enable,
    output wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base,
    output wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit,
    output wire                                        lock,
    output wire [                                 1:0] host_lwin_enable,
    output wire [                                 1:0] host_lwin_allow_posted,
    output wire [                                 1:0] host_lwin_allow_np,
    output wire [               2*`IPN_WIN_SIZE_W-1:0] host_lwin_size,
    output wire [                                 1:0] secure_lwin_enable,
    output wire [                                 1:0] secure_lwin_allow_posted,
    output wire [                                 1:0] secure_lwin_allow_np,
    output wire [               2*`IPN_WIN_SIZE_W-1:0] secure_lwin_size,

    // segment lookups of the translators
    input  wire                         host_seg_lookup_en,
    input  wire [  `IPN_SEG_ADDR_W-1:0] host_seg_lookup_addr,
    output wire                         host_seg_lookup_valid,
    output wire [`IPN_SEG_TARGET_W-1:0] host_seg_lookup_target,
    input  wire                         secure_seg_lookup_en,
    input  wire [  `IPN_SEG_ADDR_W-1:0] secure_seg_lookup_addr,
    output wire                         secure_seg_lookup_valid,
    output wire [`IPN_SEG_TARGET_W-1:0] secure_seg_lookup_target,

    // commit hold and drain
    input  wire [`IPN_WINDOWS-1:0] host_win_busy,
    input  wire [`IPN_WINDOWS-1:0] secure_win_busy,
    output wire [`IPN_WINDOWS-1:0] host_hold,
    output wire [`IPN_WINDOWS-1:0] secure_hold,

    // one-way entry and exit
    input  wire h2s_reads_empty,
    input  wire s2h_reads_empty,
    input  wire to_host_send_empty,
    input  wire to_secure_send_empty,
    input  wire to_host_others_quiet,
    input  wire to_secure_others_quiet,
    input  wire host_exit_ready,
    input  wire secure_exit_ready,
    output wire host_posted_filter,
    output wire secure_posted_filter,
    output wire pacer_stop,
    output wire host_rx_hold,
    output wire secure_rx_hold,

    // plain registers
    output wire [15:0] cpl_timeout_us,
    output wire [ 9:0] tick_div,
    output wire [31:0] pacer_credits,
    output wire [15:0] pacer_interval,

    // microsecond time
    output wire        us_tick,
    output wire [31:0] time_us,

    // containment and counters
    output wire [                         31:0] contain_mask,
    output wire                                 contain_exit,
    input  wire                                 containment,
    input  wire [          `IPN_ERR_TYPE_W-1:0] contain_cause,
    input  wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] host_counters,
    input  wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] secure_counters,
    output wire [           `IPN_CNT_COUNT-1:0] host_counter_clear,
    output wire [           `IPN_CNT_COUNT-1:0] secure_counter_clear,
    input  wire [                          7:0] irq_events,

    // audit log
    input  wire [  8:0] log_count,
    input  wire [ 15:0] log_dropped,
    input  wire [255:0] log_data,
    output wire         log_pop,

    output wire irq
);

  localparam integer CtrlWidth = `IPN_WIN_CTRL_W;
  localparam integer PageWidth = `IPN_PAGE_W;
  localparam integer Ranges = `IPN_SECURE_RANGES;

  localparam reg [15:0] TimeoutMin = `IPN_CPL_TIMEOUT_MIN;
  localparam reg [15:0] TimeoutMax = `IPN_CPL_TIMEOUT_MAX;
  localparam reg [31:0] AlwaysContain = 32'd1 << `IPN_ERR_RECEIVER_OVERFLOW;
  localparam reg [31:0] PacerCreditsReset = 32'h0004_0004;
  localparam reg [15:0] PacerIntervalReset = 16'd256;

  localparam reg [15:0] CounterBlockMask = 16'hFFC0;
  localparam reg [15:0] SetBlockMask = 16'hFF00;
  localparam reg [15:0] SegmentBlockMask = 16'hF800;
  localparam integer LogDataWord = {16'd0, `IPN_REG_LOG_DATA} >> 2;
  localparam integer LogDataWords = 8;

  // ------------------------------------------------------------------
  // AXI write channel
  wire        write_accept;
  wire        strobe_ok;
  wire        write_enable;
  wire [15:0] write_addr;
  wire [31:0] write_data;
  wire [ 5:0] write_set_index;
  wire        write_global;
  wire        write_host_counters;
  wire        write_secure_counters;
  wire        write_shadow;
  wire        write_set_word;
  wire        write_segments;
  wire        write_commit;
  wire        write_error;
  reg         bvalid_reg;
  reg  [ 1:0] bresp_reg;

  wire        commit_busy;
  wire        set_word_known;

  // The reset input gates the ready outputs itself, because the synchronous reset would let a
  // write be taken in reset and never answered. Layout times this path from the reset port.
  assign write_accept = rst_n && s_axil_awvalid && s_axil_wvalid && !bvalid_reg;
  assign strobe_ok = (s_axil_wstrb == 4'hF);
  assign write_enable = write_accept && strobe_ok;
  assign write_addr = {s_axil_awaddr[15:2], 2'b00};
  assign write_data = s_axil_wdata;
  assign write_set_index = write_addr[7:2];
  assign write_global = (write_addr[15:7] == 9'd0);
  assign write_host_counters = ((write_addr & CounterBlockMask) == `IPN_REG_COUNTERS_HOST);
  assign write_secure_counters = ((write_addr & CounterBlockMask) == `IPN_REG_COUNTERS_SECURE);
  assign write_shadow = ((write_addr & SetBlockMask) == `IPN_REG_SHADOW_HOST);
  assign write_set_word = write_shadow && set_word_known;
  assign write_segments = ((write_addr & SegmentBlockMask) == `IPN_REG_SEGMENTS_HOST);
  assign write_commit = (write_addr == `IPN_REG_COMMIT);

  // Shadow and COMMIT writes during a commit are refused, other writes go through.
  assign write_error = !strobe_ok ||
      (commit_busy && (write_set_word || write_segments || write_commit));

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
      bresp_reg  <= `IPN_AXI_RESP_OKAY;
    end else if (write_accept) begin
      bvalid_reg <= 1'b1;
      bresp_reg  <= write_error ? `IPN_AXI_RESP_SLVERR : `IPN_AXI_RESP_OKAY;
    end else if (s_axil_bready) begin
      bvalid_reg <= 1'b0;
    end
  end

  assign s_axil_awready = write_accept;
  assign s_axil_wready  = write_accept;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  // Register write strobes
  wire global_write_enable = write_enable && write_global;
  wire shadow_write = write_enable && write_set_word && !commit_busy;
  wire segment_write = write_enable && write_segments && !commit_busy;
  wire commit_start = write_enable && write_commit && !commit_busy && write_data[0];
  wire lock_write = global_write_enable && (write_addr == `IPN_REG_LOCK) && write_data[0];
  wire timeout_write = global_write_enable && (write_addr == `IPN_REG_CPL_TIMEOUT);
  wire tick_div_write = global_write_enable && (write_addr == `IPN_REG_TICK_DIV);
  wire pacer_credits_write = global_write_enable && (write_addr == `IPN_REG_PACER_CREDITS);
  wire pacer_interval_write = global_write_enable && (write_addr == `IPN_REG_PACER_INTERVAL);
  wire contain_mask_write = global_write_enable && (write_addr == `IPN_REG_CONTAIN_MASK);
  wire irq_status_write = global_write_enable && (write_addr == `IPN_REG_IRQ_STATUS);
  wire irq_enable_write = global_write_enable && (write_addr == `IPN_REG_IRQ_ENABLE);

  assign contain_exit = global_write_enable && (write_addr == `IPN_REG_CONTAIN_STATUS) &&
      write_data[0];
  assign log_pop = global_write_enable && (write_addr == `IPN_REG_LOG_POP);

  genvar counter;
  generate
    for (counter = 0; counter < `IPN_CNT_COUNT; counter = counter + 1) begin : g_clear
      assign host_counter_clear[counter] = write_enable && write_host_counters &&
          (write_addr[5:2] == counter);
      assign secure_counter_clear[counter] = write_enable && write_secure_counters &&
          (write_addr[5:2] == counter);
    end
  endgenerate

  // ------------------------------------------------------------------
  // Plain registers
  reg         lock_reg;
  reg  [15:0] cpl_timeout_reg;
  reg  [ 9:0] tick_div_reg;
  reg  [31:0] pacer_credits_reg;
  reg  [15:0] pacer_interval_reg;
  reg  [31:0] contain_mask_reg;
  reg  [ 7:0] irq_enable_reg;

  wire [15:0] timeout_clamped;

  assign timeout_clamped = (write_data[15:0] < TimeoutMin) ? TimeoutMin :
      (write_data[15:0] > TimeoutMax) ? TimeoutMax : write_data[15:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg           <= 1'b0;
      cpl_timeout_reg    <= `IPN_CPL_TIMEOUT_RESET;
      tick_div_reg       <= `IPN_TICK_DIV_RESET;
      pacer_credits_reg  <= PacerCreditsReset;
      pacer_interval_reg <= PacerIntervalReset;
      contain_mask_reg   <= `IPN_CONTAIN_MASK_RESET;
      irq_enable_reg     <= 8'd0;
    end else begin
      if (lock_write) begin
        lock_reg <= 1'b1;
      end
      if (timeout_write) begin
        cpl_timeout_reg <= timeout_clamped;
      end
      if (tick_div_write) begin
        tick_div_reg <= write_data[9:0];
      end
      if (pacer_credits_write) begin
        pacer_credits_reg <= write_data & 32'h00FF_F0FF;
      end
      if (pacer_interval_write) begin
        pacer_interval_reg <= write_data[15:0];
      end
      if (contain_mask_write) begin
        contain_mask_reg <= write_data | AlwaysContain;
      end
      if (irq_enable_write) begin
        irq_enable_reg <= write_data[7:0];
      end
    end
  end

  assign lock           = lock_reg;
  assign cpl_timeout_us = cpl_timeout_reg;
  assign tick_div       = tick_div_reg;
  assign pacer_credits  = pacer_credits_reg;
  assign pacer_interval = pacer_interval_reg;
  assign contain_mask   = contain_mask_reg;

  // Microsecond time
  // The count is kept in two halves, so no carry runs through all 32 bits in one cycle. The
  // upper half keeps its successor ready in a register of its own and loads it when the
  // lower half wraps.
  reg  [ 9:0] prescale_reg;
  reg  [15:0] time_low_reg;
  reg  [15:0] time_high_reg;
  reg  [15:0] time_high_next_reg;
  reg         us_tick_reg;
  wire        tick;
  wire        time_low_wrap;

  assign tick = (prescale_reg == 10'd0);
  assign time_low_wrap = &time_low_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg       <= `IPN_TICK_DIV_RESET - 10'd1;
      time_low_reg       <= 16'd0;
      time_high_reg      <= 16'd0;
      time_high_next_reg <= 16'd1;
      us_tick_reg        <= 1'b0;
    end else begin
      us_tick_reg <= tick;
      // A new divider restarts the current microsecond, so the rate changes at once.
      if (tick_div_write) begin
        prescale_reg <= (write_data[9:0] == 10'd0) ? 10'd0 : write_data[9:0] - 10'd1;
      end else if (tick) begin
        prescale_reg <= (tick_div_reg == 10'd0) ? 10'd0 : tick_div_reg - 10'd1;
      end else begin
        prescale_reg <= prescale_reg - 10'd1;
      end
      if (tick) begin
        time_low_reg <= time_low_reg + 16'd1;
      end
      if (tick && time_low_wrap) begin
        time_high_reg      <= time_high_next_reg;
        time_high_next_reg <= time_high_next_reg + 16'd1;
      end
    end
  end

  assign us_tick = us_tick_reg;
  assign time_us = {time_high_reg, time_low_reg};

  // ------------------------------------------------------------------
  // Shadow set and live banks
  wire                           copy_enable;
  wire [       `IPN_SCOPE_W-1:0] set_scope;
  wire [          CtrlWidth-1:0] shadow_host_dwin_ctrl;
  wire [          PageWidth-1:0] shadow_host_dwin_page;
  wire [          CtrlWidth-1:0] shadow_host_lwin_ctrl;
  wire [                    1:0] shadow_mode;
  wire [             Ranges-1:0] shadow_range_enable;
  wire [   Ranges*PageWidth-1:0] shadow_range_base;
  wire [   Ranges*PageWidth-1:0] shadow_range_limit;
  wire [                    1:0] live_mode;
  wire [             Ranges-1:0] live_range_enable;
  wire [   Ranges*PageWidth-1:0] live_range_base;
  wire [   Ranges*PageWidth-1:0] live_range_limit;
  wire [  `IPN_SET_WORDS*32-1:0] shadow_words;
  wire [2*`IPN_SET_WORDS*32-1:0] bank_words;

  ipn_shadow_set u_shadow_set (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .write_index             (write_set_index),
      .write_data              (write_data),
      .write_enable            (shadow_write),
      .write_known             (set_word_known),
      .write_scope             (set_scope),
      .copy_enable             (copy_enable),
      .live_epoch              (live_epoch),
      .shadow_host_dwin_ctrl   (shadow_host_dwin_ctrl),
      .shadow_host_dwin_page   (shadow_host_dwin_page),
      .shadow_host_lwin_ctrl   (shadow_host_lwin_ctrl),
      .shadow_mode             (shadow_mode),
      .shadow_range_enable     (shadow_range_enable),
      .shadow_range_base       (shadow_range_base),
      .shadow_range_limit      (shadow_range_limit),
      .live_mode               (live_mode),
      .live_range_enable       (live_range_enable),
      .live_range_base         (live_range_base),
      .live_range_limit        (live_range_limit),
      .shadow_words            (shadow_words),
      .bank_words              (bank_words),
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
      .host_lwin_enable        (host_lwin_enable),
      .host_lwin_allow_posted  (host_lwin_allow_posted),
      .host_lwin_allow_np      (host_lwin_allow_np),
      .host_lwin_size          (host_lwin_size),
      .secure_lwin_enable      (secure_lwin_enable),
      .secure_lwin_allow_posted(secure_lwin_allow_posted),
      .secure_lwin_allow_np    (secure_lwin_allow_np),
      .secure_lwin_size        (secure_lwin_size)
  );

  // ------------------------------------------------------------------
  // Commit sequencer
  wire [`IPN_SCOPE_W-1:0] shadow_scope;
  wire                    commit_refused;
  wire                    commit_flip;
  wire                    refused;
  wire [            15:0] commits_done;

  // A segment write changes only the lookup-table window of its side
  wire [`IPN_SCOPE_W-1:0] scope_one = {{(`IPN_SCOPE_W - 1) {1'b0}}, 1'b1};

  assign shadow_scope = !write_segments ? set_scope :
      write_addr[10] ? (scope_one << `IPN_SCOPE_SECURE_LUT) : (scope_one << `IPN_SCOPE_HOST_LUT);

  wire        seg_copy_start;
  wire        seg_copy_epoch;
  wire        seg_copy_done;
  wire        seg_scan_hit;
  wire        segment_read;
  wire [31:0] segment_read_data;

  ipn_seg_tables #(
      .LUT_WINDOW_EN(LUT_WINDOW_EN)
  ) u_seg_tables (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wr_en               (segment_write),
      .wr_side             (write_addr[10]),
      .wr_index            (write_addr[9:3]),
      .wr_high             (write_addr[2]),
      .wr_data             (write_data),
      .rd_en               (segment_read),
      .rd_side             (s_axil_araddr[10]),
      .rd_index            (s_axil_araddr[9:3]),
      .rd_high             (s_axil_araddr[2]),
      .rd_data             (segment_read_data),
      .copy_start          (seg_copy_start),
      .copy_epoch          (seg_copy_epoch),
      .copy_done           (seg_copy_done),
      .scan_hit            (seg_scan_hit),
      .scan_ctrl           (shadow_host_lwin_ctrl),
      .scan_range_enable   (shadow_range_enable),
      .scan_range_base     (shadow_range_base),
      .scan_range_limit    (shadow_range_limit),
      .host_lookup_en      (host_seg_lookup_en),
      .host_lookup_addr    (host_seg_lookup_addr),
      .host_lookup_valid   (host_seg_lookup_valid),
      .host_lookup_target  (host_seg_lookup_target),
      .secure_lookup_en    (secure_seg_lookup_en),
      .secure_lookup_addr  (secure_seg_lookup_addr),
      .secure_lookup_valid (secure_seg_lookup_valid),
      .secure_lookup_target(secure_seg_lookup_target)
  );

  ipn_commit_seq u_commit_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .commit_start          (commit_start),
      .shadow_write          (shadow_write || segment_write),
      .shadow_scope          (shadow_scope),
      .lock                  (lock_reg),
      .check_ctrl            (shadow_host_dwin_ctrl),
      .check_target          (shadow_host_dwin_page),
      .shadow_range_enable   (shadow_range_enable),
      .shadow_range_base     (shadow_range_base),
      .shadow_range_limit    (shadow_range_limit),
      .live_range_enable     (live_range_enable),
      .live_range_base       (live_range_base),
      .live_range_limit      (live_range_limit),
      .seg_copy_start        (seg_copy_start),
      .seg_copy_epoch        (seg_copy_epoch),
      .seg_copy_done         (seg_copy_done),
      .seg_scan_hit          (seg_scan_hit),
      .host_win_busy         (host_win_busy),
      .secure_win_busy       (secure_win_busy),
      .live_mode             (live_mode),
      .shadow_mode           (shadow_mode),
      .h2s_reads_empty       (h2s_reads_empty),
      .s2h_reads_empty       (s2h_reads_empty),
      .to_host_send_empty    (to_host_send_empty),
      .to_secure_send_empty  (to_secure_send_empty),
      .to_host_others_quiet  (to_host_others_quiet),
      .to_secure_others_quiet(to_secure_others_quiet),
      .host_exit_ready       (host_exit_ready),
      .secure_exit_ready     (secure_exit_ready),
      .host_posted_filter    (host_posted_filter),
      .secure_posted_filter  (secure_posted_filter),
      .pacer_stop            (pacer_stop),
      .host_rx_hold          (host_rx_hold),
      .secure_rx_hold        (secure_rx_hold),
      .host_hold             (host_hold),
      .secure_hold           (secure_hold),
      .copy_enable           (copy_enable),
      .live_epoch            (live_epoch),
      .busy                  (commit_busy),
      .refused               (refused),
      .commits_done          (commits_done),
      .done_event            (commit_flip),
      .refused_event         (commit_refused)
  );

  // ------------------------------------------------------------------
  // Interrupts
  reg  [7:0] irq_status_reg;
  wire [7:0] irq_set;
  wire [7:0] irq_clear;

  assign irq_set   = {irq_events[7:2], commit_refused, commit_flip};
  assign irq_clear = irq_status_write ? write_data[7:0] : 8'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= 8'd0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // ------------------------------------------------------------------
  // Register reads
  reg     [`IPN_GLOBAL_WORDS*32-1:0] global_words;
  wire    [                    31:0] build_word;
  wire    [                    31:0] commit_status_word;
  wire    [                    31:0] contain_status_word;

  integer                            log_word;

  assign build_word = {
    16'd0, `IPN_VERSION, 5'd0, READ_PATH_EN != 0, DOORBELL_EN != 0, LUT_WINDOW_EN != 0
  };
  assign commit_status_word = {commits_done, 13'd0, live_epoch, refused, commit_busy};
  assign contain_status_word = {19'd0, contain_cause, 7'd0, containment};

  // Global words by word offset, unmapped ones zero
  always @* begin
    global_words = {(`IPN_GLOBAL_WORDS * 32) {1'b0}};
    global_words[(`IPN_REG_ID>>2)*32+:32] = `IPN_ID_VALUE;
    global_words[(`IPN_REG_BUILD>>2)*32+:32] = build_word;
    global_words[(`IPN_REG_COMMIT_STATUS>>2)*32+:32] = commit_status_word;
    global_words[(`IPN_REG_LOCK>>2)*32+:32] = {31'd0, lock_reg};
    global_words[(`IPN_REG_CPL_TIMEOUT>>2)*32+:32] = {16'd0, cpl_timeout_reg};
    global_words[(`IPN_REG_TICK_DIV>>2)*32+:32] = {22'd0, tick_div_reg};
    global_words[(`IPN_REG_PACER_CREDITS>>2)*32+:32] = pacer_credits_reg;
    global_words[(`IPN_REG_PACER_INTERVAL>>2)*32+:32] = {16'd0, pacer_interval_reg};
    global_words[(`IPN_REG_CONTAIN_STATUS>>2)*32+:32] = contain_status_word;
    global_words[(`IPN_REG_CONTAIN_MASK>>2)*32+:32] = contain_mask_reg;
    global_words[(`IPN_REG_IRQ_STATUS>>2)*32+:32] = {24'd0, irq_status_reg};
    global_words[(`IPN_REG_IRQ_ENABLE>>2)*32+:32] = {24'd0, irq_enable_reg};
    global_words[(`IPN_REG_LOG_STATUS>>2)*32+:32] = {log_dropped, 7'd0, log_count};
    global_words[(`IPN_REG_TIME_US>>2)*32+:32] = {time_high_reg, time_low_reg};
    for (log_word = 0; log_word < LogDataWords; log_word = log_word + 1) begin
      global_words[(LogDataWord+log_word)*32+:32] = log_data[log_word*32+:32];
    end
  end

  ipn_ctrl_read u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .global_words     (global_words),
      .host_counters    (host_counters),
      .secure_counters  (secure_counters),
      .shadow_words     (shadow_words),
      .live_epoch       (live_epoch),
      .bank_words       (bank_words),
      .segment_read     (segment_read),
      .segment_read_data(segment_read_data)
  );

  // Protection bits carry nothing here, and event bits 0 and 1 belong to the commit.
  wire unused_inputs = ^{s_axil_awaddr[1:0], s_axil_awprot, s_axil_arprot, irq_events[1:0]};

endmodule
