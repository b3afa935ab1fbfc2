// Management registers and the shadow configuration set.
// Software fills the shadow set through AXI4-Lite and writes COMMIT. The commit
// sequencer (ipn_commit_seq) decides when the shadow is copied into the inactive live
// bank and when live_epoch flips, so translation always decides a TLP from one complete
// bank. The bank that was live stays untouched for a while after the flip, because TLPs
// that sampled the old epoch may still be reading it.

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
    input  wire host_exit_ready,
    input  wire secure_exit_ready,
    output wire host_posted_filter,
    output wire secure_posted_filter,
    output wire pacer_stop,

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

  // Shadow set layout
  // Each side holds DWIN_CTRL, the direct window target and LWIN_CTRL. A control field is
  // {size, allow non-posted, allow posted, enable}.
  localparam integer CtrlWidth = `IPN_WIN_CTRL_W;
  localparam integer AddrWidth = `IPN_ADDR_W;
  localparam integer PageWidth = `IPN_PAGE_W;
  localparam integer Ranges = `IPN_SECURE_RANGES;
  localparam integer SizeWidth = `IPN_WIN_SIZE_W;
  localparam integer DwinCtrlLsb = 0;
  localparam integer DwinTargetLsb = DwinCtrlLsb + CtrlWidth;
  localparam integer LwinCtrlLsb = DwinTargetLsb + AddrWidth;
  localparam integer SideWidth = LwinCtrlLsb + CtrlWidth;
  localparam integer HostLsb = 0;
  localparam integer SecureLsb = SideWidth;
  localparam integer ModeLsb = 2 * SideWidth;
  localparam integer RangeEnableLsb = ModeLsb + 2;
  localparam integer RangeBaseLsb = RangeEnableLsb + Ranges;
  localparam integer RangeLimitLsb = RangeBaseLsb + Ranges * PageWidth;
  localparam integer SetWidth = RangeLimitLsb + Ranges * PageWidth;

  // Word indexes inside the 0x0400 block
  localparam reg [5:0] WordHost = 6'd0;
  localparam reg [5:0] WordSecure = 6'd16;
  localparam reg [5:0] WordMode = 6'd32;
  localparam reg [5:0] WordRangeFirst = 6'd36;
  localparam reg [5:0] WordRangeLast = 6'd51;

  localparam reg [15:0] TimeoutMin = `IPN_CPL_TIMEOUT_MIN;
  localparam reg [15:0] TimeoutMax = `IPN_CPL_TIMEOUT_MAX;
  localparam reg [31:0] AlwaysContain = 32'd1 << `IPN_ERR_RECEIVER_OVERFLOW;
  localparam reg [31:0] PacerCreditsReset = 32'h0004_0004;
  localparam reg [15:0] PacerIntervalReset = 16'd256;

  localparam reg [15:0] CounterBlockMask = 16'hFFC0;
  localparam reg [15:0] SetBlockMask = 16'hFF00;
  localparam reg [15:0] LiveBlock = `IPN_REG_SHADOW_HOST + `IPN_REG_LIVE_OFFSET;

  // Read regions
  localparam reg [2:0] RegionNone = 3'd0;
  localparam reg [2:0] RegionGlobal = 3'd1;
  localparam reg [2:0] RegionHostCounters = 3'd2;
  localparam reg [2:0] RegionSecureCounters = 3'd3;
  localparam reg [2:0] RegionShadow = 3'd4;
  localparam reg [2:0] RegionLive = 3'd5;
  localparam reg [2:0] RegionSegments = 3'd6;

  localparam reg [15:0] SegmentBlockMask = 16'hF800;

  function automatic [31:0] ctrl_word;
    input [CtrlWidth-1:0] ctrl;
    begin
      ctrl_word = 32'd0;
      ctrl_word[`IPN_WIN_CTRL_ENABLE] = ctrl[0];
      ctrl_word[`IPN_WIN_CTRL_ALLOW_POSTED] = ctrl[1];
      ctrl_word[`IPN_WIN_CTRL_ALLOW_NP] = ctrl[2];
      ctrl_word[`IPN_WIN_CTRL_SIZE_LSB+:SizeWidth] = ctrl[3+:SizeWidth];
    end
  endfunction

  function automatic is_set_word;
    input [5:0] index;
    begin
      case (index)
        WordHost + 6'd0, WordHost + 6'd2, WordHost + 6'd3, WordHost + 6'd4: is_set_word = 1'b1;
        WordSecure + 6'd0, WordSecure + 6'd2, WordSecure + 6'd3, WordSecure + 6'd4:
        is_set_word = 1'b1;
        WordMode: is_set_word = 1'b1;
        default: is_set_word = (index >= WordRangeFirst) && (index <= WordRangeLast);
      endcase
    end
  endfunction

  // Register word of a set, as the 0x0400 block shows it
  function automatic [31:0] set_word;
    input [SetWidth-1:0] set;
    input [5:0] index;
    reg [3:0] range_word;
    reg [1:0] range;
    reg [Ranges-1:0] enables;
    begin
      range_word = index[3:0] - WordRangeFirst[3:0];
      range = range_word[3:2];
      enables = set[RangeEnableLsb+:Ranges];
      set_word = 32'd0;
      case (index)
        WordHost + 6'd0: set_word = ctrl_word(set[HostLsb+DwinCtrlLsb+:CtrlWidth]);
        WordHost + 6'd2: set_word = set[HostLsb+DwinTargetLsb+:32];
        WordHost + 6'd3: set_word = set[HostLsb+DwinTargetLsb+32+:32];
        WordHost + 6'd4: set_word = ctrl_word(set[HostLsb+LwinCtrlLsb+:CtrlWidth]);
        WordSecure + 6'd0: set_word = ctrl_word(set[SecureLsb+DwinCtrlLsb+:CtrlWidth]);
        WordSecure + 6'd2: set_word = set[SecureLsb+DwinTargetLsb+:32];
        WordSecure + 6'd3: set_word = set[SecureLsb+DwinTargetLsb+32+:32];
        WordSecure + 6'd4: set_word = ctrl_word(set[SecureLsb+LwinCtrlLsb+:CtrlWidth]);
        WordMode: set_word = {30'd0, set[ModeLsb+:2]};
        default: begin
          if ((index >= WordRangeFirst) && (index <= WordRangeLast)) begin
            case (range_word[1:0])
              2'd0: set_word = {set[RangeBaseLsb+range*PageWidth+:20], 11'd0, enables[range]};
              2'd1: set_word = set[RangeBaseLsb+range*PageWidth+20+:32];
              2'd2: set_word = {set[RangeLimitLsb+range*PageWidth+:20], 12'd0};
              default: set_word = set[RangeLimitLsb+range*PageWidth+20+:32];
            endcase
          end
        end
      endcase
    end
  endfunction

  // Set after a register write to one of its words
  function automatic [SetWidth-1:0] set_write;
    input [SetWidth-1:0] set;
    input [5:0] index;
    input [31:0] data;
    reg [3:0] range_word;
    reg [1:0] range;
    reg [Ranges-1:0] enables;
    reg [CtrlWidth-1:0] ctrl;
    begin
      range_word = index[3:0] - WordRangeFirst[3:0];
      range = range_word[3:2];
      enables = set[RangeEnableLsb+:Ranges];
      enables[range] = data[0];
      ctrl = {
        data[`IPN_WIN_CTRL_SIZE_LSB+:SizeWidth],
        data[`IPN_WIN_CTRL_ALLOW_NP],
        data[`IPN_WIN_CTRL_ALLOW_POSTED],
        data[`IPN_WIN_CTRL_ENABLE]
      };
      set_write = set;
      case (index)
        WordHost + 6'd0: set_write[HostLsb+DwinCtrlLsb+:CtrlWidth] = ctrl;
        WordHost + 6'd2: set_write[HostLsb+DwinTargetLsb+:32] = data;
        WordHost + 6'd3: set_write[HostLsb+DwinTargetLsb+32+:32] = data;
        WordHost + 6'd4: set_write[HostLsb+LwinCtrlLsb+:CtrlWidth] = ctrl;
        WordSecure + 6'd0: set_write[SecureLsb+DwinCtrlLsb+:CtrlWidth] = ctrl;
        WordSecure + 6'd2: set_write[SecureLsb+DwinTargetLsb+:32] = data;
        WordSecure + 6'd3: set_write[SecureLsb+DwinTargetLsb+32+:32] = data;
        WordSecure + 6'd4: set_write[SecureLsb+LwinCtrlLsb+:CtrlWidth] = ctrl;
        WordMode: set_write[ModeLsb+:2] = data[1:0];
        default: begin
          if ((index >= WordRangeFirst) && (index <= WordRangeLast)) begin
            case (range_word[1:0])
              2'd0: begin
                set_write[RangeBaseLsb+range*PageWidth+:20] = data[31:12];
                set_write[RangeEnableLsb+:Ranges] = enables;
              end
              2'd1: set_write[RangeBaseLsb+range*PageWidth+20+:32] = data;
              2'd2: set_write[RangeLimitLsb+range*PageWidth+:20] = data[31:12];
              default: set_write[RangeLimitLsb+range*PageWidth+20+:32] = data;
            endcase
          end
        end
      endcase
    end
  endfunction

  // Commit scope of a shadow word: its own window, or everything for the mode and the
  // secure ranges
  function automatic [`IPN_SCOPE_W-1:0] set_scope;
    input [5:0] index;
    begin
      set_scope = {`IPN_SCOPE_W{1'b0}};
      case (index)
        WordHost + 6'd0, WordHost + 6'd2, WordHost + 6'd3: set_scope[`IPN_SCOPE_HOST_DIRECT] = 1'b1;
        WordHost + 6'd4: set_scope[`IPN_SCOPE_HOST_LUT] = 1'b1;
        WordSecure + 6'd0, WordSecure + 6'd2, WordSecure + 6'd3:
        set_scope[`IPN_SCOPE_SECURE_DIRECT] = 1'b1;
        WordSecure + 6'd4: set_scope[`IPN_SCOPE_SECURE_LUT] = 1'b1;
        default: set_scope[`IPN_SCOPE_ALL] = 1'b1;
      endcase
    end
  endfunction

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

  assign write_accept = s_axil_awvalid && s_axil_wvalid && !bvalid_reg;
  assign strobe_ok = (s_axil_wstrb == 4'hF);
  assign write_enable = write_accept && strobe_ok;
  assign write_addr = {s_axil_awaddr[15:2], 2'b00};
  assign write_data = s_axil_wdata;
  assign write_set_index = write_addr[7:2];
  assign write_global = (write_addr[15:7] == 9'd0);
  assign write_host_counters = ((write_addr & CounterBlockMask) == `IPN_REG_COUNTERS_HOST);
  assign write_secure_counters = ((write_addr & CounterBlockMask) == `IPN_REG_COUNTERS_SECURE);
  assign write_shadow = ((write_addr & SetBlockMask) == `IPN_REG_SHADOW_HOST);
  assign write_set_word = write_shadow && is_set_word(write_set_index);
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
  reg  [ 9:0] prescale_reg;
  reg  [31:0] time_us_reg;
  reg         us_tick_reg;
  wire        tick;

  assign tick = (prescale_reg == 10'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= `IPN_TICK_DIV_RESET - 10'd1;
      time_us_reg  <= 32'd0;
      us_tick_reg  <= 1'b0;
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
        time_us_reg <= time_us_reg + 32'd1;
      end
    end
  end

  assign us_tick = us_tick_reg;
  assign time_us = time_us_reg;

  // ------------------------------------------------------------------
  // Shadow set and live banks
  reg  [  SetWidth-1:0] shadow_set_reg;
  reg  [2*SetWidth-1:0] live_set_reg;
  wire                  live_epoch_reg;
  wire [  SetWidth-1:0] live_in_force;
  wire                  copy_enable;

  assign live_in_force = live_epoch_reg ? live_set_reg[SetWidth+:SetWidth] :
      live_set_reg[0+:SetWidth];

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_set_reg <= {SetWidth{1'b0}};
    end else if (shadow_write) begin
      shadow_set_reg <= set_write(shadow_set_reg, write_set_index, write_data);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_set_reg <= {(2 * SetWidth) {1'b0}};
    end else if (copy_enable) begin
      if (live_epoch_reg) begin
        live_set_reg[0+:SetWidth] <= shadow_set_reg;
      end else begin
        live_set_reg[SetWidth+:SetWidth] <= shadow_set_reg;
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      localparam integer BankLsb = bank * SetWidth;
      localparam integer HostCtrl = BankLsb + HostLsb + DwinCtrlLsb;
      localparam integer SecureCtrl = BankLsb + SecureLsb + DwinCtrlLsb;
      localparam integer HostLut = BankLsb + HostLsb + LwinCtrlLsb;
      localparam integer SecureLut = BankLsb + SecureLsb + LwinCtrlLsb;

      assign host_dwin_enable[bank] = live_set_reg[HostCtrl];
      assign host_dwin_allow_posted[bank] = live_set_reg[HostCtrl+1];
      assign host_dwin_allow_np[bank] = live_set_reg[HostCtrl+2];
      assign host_dwin_size[bank*SizeWidth+:SizeWidth] = live_set_reg[HostCtrl+3+:SizeWidth];
      assign host_dwin_target[bank*AddrWidth+:AddrWidth] =
          live_set_reg[BankLsb+HostLsb+DwinTargetLsb+:AddrWidth];

      assign host_lwin_enable[bank] = live_set_reg[HostLut];
      assign host_lwin_allow_posted[bank] = live_set_reg[HostLut+1];
      assign host_lwin_allow_np[bank] = live_set_reg[HostLut+2];
      assign host_lwin_size[bank*SizeWidth+:SizeWidth] = live_set_reg[HostLut+3+:SizeWidth];

      assign secure_lwin_enable[bank] = live_set_reg[SecureLut];
      assign secure_lwin_allow_posted[bank] = live_set_reg[SecureLut+1];
      assign secure_lwin_allow_np[bank] = live_set_reg[SecureLut+2];
      assign secure_lwin_size[bank*SizeWidth+:SizeWidth] = live_set_reg[SecureLut+3+:SizeWidth];

      assign secure_dwin_enable[bank] = live_set_reg[SecureCtrl];
      assign secure_dwin_allow_posted[bank] = live_set_reg[SecureCtrl+1];
      assign secure_dwin_allow_np[bank] = live_set_reg[SecureCtrl+2];
      assign secure_dwin_size[bank*SizeWidth+:SizeWidth] = live_set_reg[SecureCtrl+3+:SizeWidth];
      assign secure_dwin_target[bank*AddrWidth+:AddrWidth] =
          live_set_reg[BankLsb+SecureLsb+DwinTargetLsb+:AddrWidth];

      assign oneway_enable[bank] = live_set_reg[BankLsb+ModeLsb];
      assign oneway_dir[bank] = live_set_reg[BankLsb+ModeLsb+1];

      assign secure_range_enable[bank*Ranges+:Ranges] =
          live_set_reg[BankLsb+RangeEnableLsb+:Ranges];
      assign secure_range_base[bank*Ranges*PageWidth+:Ranges*PageWidth] =
          live_set_reg[BankLsb+RangeBaseLsb+:Ranges*PageWidth];
      assign secure_range_limit[bank*Ranges*PageWidth+:Ranges*PageWidth] =
          live_set_reg[BankLsb+RangeLimitLsb+:Ranges*PageWidth];
    end
  endgenerate

  assign live_epoch = live_epoch_reg;

  // ------------------------------------------------------------------
  // Commit sequencer
  wire [   `IPN_SCOPE_W-1:0] shadow_scope;
  wire                       commit_refused;
  wire                       commit_flip;
  wire                       refused;
  wire [               15:0] commits_done;
  wire [`IPN_WIN_CTRL_W-1:0] check_ctrl;

  // A segment write changes only the lookup-table window of its side
  wire [   `IPN_SCOPE_W-1:0] scope_one = {{(`IPN_SCOPE_W - 1) {1'b0}}, 1'b1};

  assign shadow_scope = !write_segments ? set_scope(
      write_set_index
  ) : write_addr[10] ? (scope_one << `IPN_SCOPE_SECURE_LUT) : (scope_one << `IPN_SCOPE_HOST_LUT);
  assign check_ctrl = shadow_set_reg[HostLsb+DwinCtrlLsb+:CtrlWidth];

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
      .scan_ctrl           (shadow_set_reg[HostLsb+LwinCtrlLsb+:CtrlWidth]),
      .scan_range_enable   (shadow_set_reg[RangeEnableLsb+:Ranges]),
      .scan_range_base     (shadow_set_reg[RangeBaseLsb+:Ranges*PageWidth]),
      .scan_range_limit    (shadow_set_reg[RangeLimitLsb+:Ranges*PageWidth]),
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
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit_start        (commit_start),
      .shadow_write        (shadow_write || segment_write),
      .shadow_scope        (shadow_scope),
      .lock                (lock_reg),
      .check_ctrl          (check_ctrl),
      .check_target        (shadow_set_reg[HostLsb+DwinTargetLsb+12+:PageWidth]),
      .shadow_range_enable (shadow_set_reg[RangeEnableLsb+:Ranges]),
      .shadow_range_base   (shadow_set_reg[RangeBaseLsb+:Ranges*PageWidth]),
      .shadow_range_limit  (shadow_set_reg[RangeLimitLsb+:Ranges*PageWidth]),
      .live_range_enable   (live_in_force[RangeEnableLsb+:Ranges]),
      .live_range_base     (live_in_force[RangeBaseLsb+:Ranges*PageWidth]),
      .live_range_limit    (live_in_force[RangeLimitLsb+:Ranges*PageWidth]),
      .seg_copy_start      (seg_copy_start),
      .seg_copy_epoch      (seg_copy_epoch),
      .seg_copy_done       (seg_copy_done),
      .seg_scan_hit        (seg_scan_hit),
      .host_win_busy       (host_win_busy),
      .secure_win_busy     (secure_win_busy),
      .live_mode           (live_in_force[ModeLsb+:2]),
      .shadow_mode         (shadow_set_reg[ModeLsb+:2]),
      .h2s_reads_empty     (h2s_reads_empty),
      .s2h_reads_empty     (s2h_reads_empty),
      .to_host_send_empty  (to_host_send_empty),
      .to_secure_send_empty(to_secure_send_empty),
      .host_exit_ready     (host_exit_ready),
      .secure_exit_ready   (secure_exit_ready),
      .host_posted_filter  (host_posted_filter),
      .secure_posted_filter(secure_posted_filter),
      .pacer_stop          (pacer_stop),
      .host_hold           (host_hold),
      .secure_hold         (secure_hold),
      .copy_enable         (copy_enable),
      .live_epoch          (live_epoch_reg),
      .busy                (commit_busy),
      .refused             (refused),
      .commits_done        (commits_done),
      .done_event          (commit_flip),
      .refused_event       (commit_refused)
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
  // AXI read channel
  // Stage 1 samples every candidate word in the acceptance cycle, so a write accepted in
  // the same cycle is not seen. Stage 2 picks the region. The segment tables read one
  // cycle later and their word arrives in the cycle rvalid rises, so it goes out directly
  // in that cycle and is kept in rdata_reg after it.
  wire                     read_accept;
  wire [             15:0] read_addr;
  wire [              3:0] read_counter_index;
  reg  [              2:0] read_region;
  reg  [             31:0] read_global_word;
  reg                      read_pending_reg;
  reg                      read_stage_reg;
  reg  [              2:0] read_region_reg;
  reg  [             31:0] read_global_reg;
  reg  [             31:0] read_host_counter_reg;
  reg  [             31:0] read_secure_counter_reg;
  reg  [             31:0] read_shadow_reg;
  reg  [             31:0] read_live_reg;
  reg                      rvalid_reg;
  reg  [             31:0] rdata_reg;
  reg                      segment_word_reg;
  reg  [             31:0] read_word;

  wire [             31:0] build_word;

  // The counter blocks padded to 16 words, the last one unmapped
  wire [16*`IPN_CNT_W-1:0] host_counter_words;
  wire [16*`IPN_CNT_W-1:0] secure_counter_words;

  assign host_counter_words   = {{(16 - `IPN_CNT_COUNT) * `IPN_CNT_W{1'b0}}, host_counters};
  assign secure_counter_words = {{(16 - `IPN_CNT_COUNT) * `IPN_CNT_W{1'b0}}, secure_counters};
  wire [31:0] commit_status_word;
  wire [31:0] contain_status_word;

  assign read_accept = s_axil_arvalid && !read_pending_reg;
  assign segment_read = read_accept && (read_region == RegionSegments);
  assign read_addr = {s_axil_araddr[15:2], 2'b00};
  assign read_counter_index = read_addr[5:2];

  assign build_word = {
    16'd0, `IPN_VERSION, 5'd0, READ_PATH_EN != 0, DOORBELL_EN != 0, LUT_WINDOW_EN != 0
  };
  assign commit_status_word = {commits_done, 13'd0, live_epoch_reg, refused, commit_busy};
  assign contain_status_word = {19'd0, contain_cause, 7'd0, containment};

  always @* begin
    if (read_addr[15:7] == 9'd0) begin
      read_region = RegionGlobal;
    end else if (((read_addr & CounterBlockMask) == `IPN_REG_COUNTERS_HOST) &&
                 (read_counter_index < `IPN_CNT_COUNT)) begin
      read_region = RegionHostCounters;
    end else if (((read_addr & CounterBlockMask) == `IPN_REG_COUNTERS_SECURE) &&
                 (read_counter_index < `IPN_CNT_COUNT)) begin
      read_region = RegionSecureCounters;
    end else if ((read_addr & SetBlockMask) == `IPN_REG_SHADOW_HOST) begin
      read_region = RegionShadow;
    end else if ((read_addr & SetBlockMask) == LiveBlock) begin
      read_region = RegionLive;
    end else if ((read_addr & SegmentBlockMask) == `IPN_REG_SEGMENTS_HOST) begin
      read_region = RegionSegments;
    end else begin
      read_region = RegionNone;
    end
  end

  always @* begin
    case (read_addr)
      `IPN_REG_ID: read_global_word = `IPN_ID_VALUE;
      `IPN_REG_BUILD: read_global_word = build_word;
      `IPN_REG_COMMIT_STATUS: read_global_word = commit_status_word;
      `IPN_REG_LOCK: read_global_word = {31'd0, lock_reg};
      `IPN_REG_CPL_TIMEOUT: read_global_word = {16'd0, cpl_timeout_reg};
      `IPN_REG_TICK_DIV: read_global_word = {22'd0, tick_div_reg};
      `IPN_REG_PACER_CREDITS: read_global_word = pacer_credits_reg;
      `IPN_REG_PACER_INTERVAL: read_global_word = {16'd0, pacer_interval_reg};
      `IPN_REG_CONTAIN_STATUS: read_global_word = contain_status_word;
      `IPN_REG_CONTAIN_MASK: read_global_word = contain_mask_reg;
      `IPN_REG_IRQ_STATUS: read_global_word = {24'd0, irq_status_reg};
      `IPN_REG_IRQ_ENABLE: read_global_word = {24'd0, irq_enable_reg};
      `IPN_REG_LOG_STATUS: read_global_word = {log_dropped, 7'd0, log_count};
      `IPN_REG_TIME_US: read_global_word = time_us_reg;
      default: begin
        if ((read_addr >= `IPN_REG_LOG_DATA) && (read_addr[15:7] == 9'd0)) begin
          read_global_word = log_data[read_addr[4:2]*32+:32];
        end else begin
          read_global_word = 32'd0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
      read_stage_reg   <= 1'b0;
      read_region_reg  <= RegionNone;
      rvalid_reg       <= 1'b0;
      rdata_reg        <= 32'd0;
      segment_word_reg <= 1'b0;
    end else begin
      if (read_accept) begin
        read_pending_reg <= 1'b1;
        read_region_reg  <= read_region;
      end else if (rvalid_reg && s_axil_rready) begin
        read_pending_reg <= 1'b0;
      end

      read_stage_reg <= read_accept;
      if (read_stage_reg) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= read_word;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end

      segment_word_reg <= read_stage_reg && (read_region_reg == RegionSegments);
      if (segment_word_reg) begin
        rdata_reg <= segment_read_data;
      end
    end
  end

  always @(posedge clk) begin
    if (read_accept) begin
      read_global_reg         <= read_global_word;
      read_host_counter_reg   <= host_counter_words[read_counter_index*`IPN_CNT_W+:`IPN_CNT_W];
      read_secure_counter_reg <= secure_counter_words[read_counter_index*`IPN_CNT_W+:`IPN_CNT_W];
      read_shadow_reg         <= set_word(shadow_set_reg, read_addr[7:2]);
      read_live_reg           <= set_word(live_in_force, read_addr[7:2]);
    end
  end

  always @* begin
    case (read_region_reg)
      RegionGlobal: read_word = read_global_reg;
      RegionHostCounters: read_word = read_host_counter_reg;
      RegionSecureCounters: read_word = read_secure_counter_reg;
      RegionShadow: read_word = read_shadow_reg;
      RegionLive: read_word = read_live_reg;
      default: read_word = 32'd0;
    endcase
  end

  assign s_axil_arready = !read_pending_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = segment_word_reg ? segment_read_data : rdata_reg;
  assign s_axil_rresp   = `IPN_AXI_RESP_OKAY;

  // Protection bits carry nothing here, and event bits 0 and 1 belong to the commit.
  wire unused_inputs = ^{
    s_axil_awaddr[1:0], s_axil_awprot, s_axil_araddr[1:0], s_axil_arprot, irq_events[1:0]
  };

endmodule
