// Shadow configuration set and its two live banks.
// Software writes the shadow set word by word. On copy_enable the shadow is copied into
// the bank that is not live, and live_epoch picks the bank in force. We also lay out every
// set as the 64 words of its register block, so a register read only selects a word.

`include "ipn_defs.vh"

module ipn_shadow_set (
    input wire clk,
    input wire rst_n,

    // register writes
    input  wire [             5:0] write_index,
    input  wire [            31:0] write_data,
    input  wire                    write_enable,
    output wire                    write_known,
    output wire [`IPN_SCOPE_W-1:0] write_scope,

    // copy and flip
    input wire copy_enable,
    input wire live_epoch,

    // fields of the shadow set for the commit checks
    output wire [               `IPN_WIN_CTRL_W-1:0] shadow_host_dwin_ctrl,
    output wire [                   `IPN_PAGE_W-1:0] shadow_host_dwin_page,
    output wire [               `IPN_WIN_CTRL_W-1:0] shadow_host_lwin_ctrl,
    output wire [                               1:0] shadow_mode,
    output wire [            `IPN_SECURE_RANGES-1:0] shadow_range_enable,
    output wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_base,
    output wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_limit,

    // fields of the live set in force
    output wire [                               1:0] live_mode,
    output wire [            `IPN_SECURE_RANGES-1:0] live_range_enable,
    output wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_base,
    output wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_limit,

    // register words of the shadow set and of each live bank, bank b at [b*W +: W]
    output wire [  `IPN_SET_WORDS*32-1:0] shadow_words,
    output wire [2*`IPN_SET_WORDS*32-1:0] bank_words,

    // live banks, bank b at [b*W +: W]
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
    output wire [                                 1:0] host_lwin_enable,
    output wire [                                 1:0] host_lwin_allow_posted,
    output wire [                                 1:0] host_lwin_allow_np,
    output wire [               2*`IPN_WIN_SIZE_W-1:0] host_lwin_size,
    output wire [                                 1:0] secure_lwin_enable,
    output wire [                                 1:0] secure_lwin_allow_posted,
    output wire [                                 1:0] secure_lwin_allow_np,
    output wire [               2*`IPN_WIN_SIZE_W-1:0] secure_lwin_size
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
  localparam integer PageLsb = AddrWidth - PageWidth;
  localparam integer TailWidth = SetWidth - ModeLsb;

  // Word indexes inside the 0x0400 block
  localparam reg [5:0] WordHost = 6'd0;
  localparam reg [5:0] WordSecure = 6'd16;
  localparam reg [5:0] WordMode = 6'd32;
  localparam reg [5:0] WordRangeFirst = 6'd36;
  localparam reg [5:0] WordRangeLast = 6'd51;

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
  // Write decode
  assign write_known = is_set_word(write_index);
  assign write_scope = set_scope(write_index);

  // ------------------------------------------------------------------
  // Shadow set and live banks
  reg [  SetWidth-1:0] shadow_set_reg;
  reg [2*SetWidth-1:0] live_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_set_reg <= {SetWidth{1'b0}};
    end else if (write_enable) begin
      shadow_set_reg <= set_write(shadow_set_reg, write_index, write_data);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_set_reg <= {(2 * SetWidth) {1'b0}};
    end else if (copy_enable) begin
      if (live_epoch) begin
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

  // Commit check fields
  assign shadow_host_dwin_ctrl = shadow_set_reg[HostLsb+DwinCtrlLsb+:CtrlWidth];
  assign shadow_host_dwin_page = shadow_set_reg[HostLsb+DwinTargetLsb+PageLsb+:PageWidth];
  assign shadow_host_lwin_ctrl = shadow_set_reg[HostLsb+LwinCtrlLsb+:CtrlWidth];
  assign shadow_mode = shadow_set_reg[ModeLsb+:2];
  assign shadow_range_enable = shadow_set_reg[RangeEnableLsb+:Ranges];
  assign shadow_range_base = shadow_set_reg[RangeBaseLsb+:Ranges*PageWidth];
  assign shadow_range_limit = shadow_set_reg[RangeLimitLsb+:Ranges*PageWidth];

  // The mode and the ranges sit at the end of a set, so they are taken as one piece
  wire [TailWidth-1:0] live_tail;

  assign live_tail = live_epoch ? live_set_reg[SetWidth+ModeLsb+:TailWidth] :
      live_set_reg[ModeLsb+:TailWidth];
  assign live_mode = live_tail[0+:2];
  assign live_range_enable = live_tail[RangeEnableLsb-ModeLsb+:Ranges];
  assign live_range_base = live_tail[RangeBaseLsb-ModeLsb+:Ranges*PageWidth];
  assign live_range_limit = live_tail[RangeLimitLsb-ModeLsb+:Ranges*PageWidth];

  // Register words
  // Each word is set_word at a fixed index, so it is only wiring, and a read selects
  // among finished words.
  genvar word;
  generate
    for (word = 0; word < `IPN_SET_WORDS; word = word + 1) begin : g_word
      localparam reg [5:0] Index = word;

      assign shadow_words[word*32+:32] = set_word(shadow_set_reg, Index);
      assign bank_words[word*32+:32] = set_word(live_set_reg[0+:SetWidth], Index);
      assign bank_words[(`IPN_SET_WORDS+word)*32+:32] = set_word(
          live_set_reg[SetWidth+:SetWidth], Index
      );
    end
  endgenerate

endmodule
