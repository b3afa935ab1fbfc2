// AXI4-Lite read channel of the management registers.
// In the acceptance cycle we sample one candidate word of each region, selected from
// finished word tables by the address alone, so a write accepted in the same cycle is not
// seen. The next cycle picks the region and selects the live word. The segment tables read
// one cycle later and their word arrives in the cycle rvalid rises, so it goes out directly
// in that cycle and is kept in rdata_reg after it.

`include "ipn_defs.vh"

module ipn_ctrl_read (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite read channels
    input  wire [`IPN_AXI_ADDR_W-1:0] s_axil_araddr,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`IPN_AXI_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    // word tables
    input wire [     `IPN_GLOBAL_WORDS*32-1:0] global_words,
    input wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] host_counters,
    input wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] secure_counters,
    input wire [        `IPN_SET_WORDS*32-1:0] shadow_words,
    input wire                                 live_epoch,
    input wire [      2*`IPN_SET_WORDS*32-1:0] bank_words,

    // segment tables
    output wire        segment_read,
    input  wire [31:0] segment_read_data
);

  localparam reg [15:0] CounterBlockMask = 16'hFFC0;
  localparam reg [15:0] SetBlockMask = 16'hFF00;
  localparam reg [15:0] SegmentBlockMask = 16'hF800;
  localparam reg [15:0] LiveBlock = `IPN_REG_SHADOW_HOST + `IPN_REG_LIVE_OFFSET;
  localparam integer GlobalIndexWidth = $clog2(`IPN_GLOBAL_WORDS);
  localparam integer SetIndexWidth = $clog2(`IPN_SET_WORDS);
  localparam integer CounterIndexWidth = 4;

  // Read regions
  localparam reg [2:0] RegionNone = 3'd0;
  localparam reg [2:0] RegionGlobal = 3'd1;
  localparam reg [2:0] RegionHostCounters = 3'd2;
  localparam reg [2:0] RegionSecureCounters = 3'd3;
  localparam reg [2:0] RegionShadow = 3'd4;
  localparam reg [2:0] RegionLive = 3'd5;
  localparam reg [2:0] RegionSegments = 3'd6;

  wire                         read_accept;
  wire [                 15:0] read_addr;
  wire [ GlobalIndexWidth-1:0] read_global_index;
  wire [    SetIndexWidth-1:0] read_set_index;
  wire [CounterIndexWidth-1:0] read_counter_index;
  reg  [                  2:0] read_region;
  reg                          read_pending_reg;
  reg                          read_stage_reg;
  reg  [                  2:0] read_region_reg;
  reg  [                 31:0] read_global_reg;
  reg  [                 31:0] read_host_counter_reg;
  reg  [                 31:0] read_secure_counter_reg;
  reg  [                 31:0] read_shadow_reg;
  reg  [    SetIndexWidth-1:0] read_set_index_reg;
  reg                          read_epoch_reg;
  wire [                 31:0] read_live_word;
  reg                          rvalid_reg;
  reg  [                 31:0] rdata_reg;
  reg                          segment_word_reg;
  reg  [                 31:0] read_word;

  // The counter blocks padded to 16 words, the last one unmapped
  wire [    16*`IPN_CNT_W-1:0] host_counter_words;
  wire [    16*`IPN_CNT_W-1:0] secure_counter_words;

  assign host_counter_words = {{(16 - `IPN_CNT_COUNT) * `IPN_CNT_W{1'b0}}, host_counters};
  assign secure_counter_words = {{(16 - `IPN_CNT_COUNT) * `IPN_CNT_W{1'b0}}, secure_counters};

  assign read_accept = s_axil_arvalid && s_axil_arready;
  assign segment_read = read_accept && (read_region == RegionSegments);
  assign read_addr = {s_axil_araddr[15:2], 2'b00};
  assign read_global_index = read_addr[2+:GlobalIndexWidth];
  assign read_set_index = read_addr[2+:SetIndexWidth];
  assign read_counter_index = read_addr[2+:CounterIndexWidth];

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

  // Candidate words, loaded in every cycle that could accept a read. The enable comes from
  // a register, so arvalid stays off the wide word select, and a loaded word is only used
  // in the cycle after its read is accepted.
  always @(posedge clk) begin
    if (!read_pending_reg) begin
      read_global_reg         <= global_words[read_global_index*32+:32];
      read_host_counter_reg   <= host_counter_words[read_counter_index*`IPN_CNT_W+:`IPN_CNT_W];
      read_secure_counter_reg <= secure_counter_words[read_counter_index*`IPN_CNT_W+:`IPN_CNT_W];
      read_shadow_reg         <= shadow_words[read_set_index*32+:32];
      read_set_index_reg      <= read_set_index;
      read_epoch_reg          <= live_epoch;
    end
  end

  // The live word is picked a cycle later from the bank that was in force at acceptance.
  // That bank cannot have changed, because a copy only ever writes the other bank, so
  // the address stays off the live banks' wide select in the acceptance cycle.
  assign read_live_word = bank_words[{read_epoch_reg, read_set_index_reg}*32+:32];

  always @* begin
    case (read_region_reg)
      RegionGlobal: read_word = read_global_reg;
      RegionHostCounters: read_word = read_host_counter_reg;
      RegionSecureCounters: read_word = read_secure_counter_reg;
      RegionShadow: read_word = read_shadow_reg;
      RegionLive: read_word = read_live_word;
      default: read_word = 32'd0;
    endcase
  end

  // Low in every reset cycle, the first one included, so no read is taken and lost
  assign s_axil_arready = rst_n && !read_pending_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = segment_word_reg ? segment_read_data : rdata_reg;
  assign s_axil_rresp   = `IPN_AXI_RESP_OKAY;

  // Address bits 1:0 carry nothing, because registers are whole words.
  wire unused_address = ^s_axil_araddr[1:0];

endmodule
