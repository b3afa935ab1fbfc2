// Segment tables of the two lookup-table windows.
// Each side has a shadow table written through AXI and two live tables, one per epoch,
// read by that side's translator. A commit copies both shadow tables into the live
// tables of the inactive epoch, one row per cycle, and on the way checks every host
// segment against the shadow secure ranges for the lock. Register reads and writes reach
// the shadow tables one cycle after their AXI acceptance, so no late AXI input steers the
// table ports. Valid bits live in flops, so the tables need no clearing after reset.

`include "ipn_defs.vh"

module ipn_seg_tables #(
    parameter integer LUT_WINDOW_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // register access: word 0 holds valid and target bits 31:13, word 1 bits 63:32.
    // rd_data holds the word in the second cycle after rd_en, and in that cycle only.
    input  wire                      wr_en,
    input  wire                      wr_side,
    input  wire [`IPN_SEGMENT_W-1:0] wr_index,
    input  wire                      wr_high,
    input  wire [              31:0] wr_data,
    input  wire                      rd_en,
    input  wire                      rd_side,
    input  wire [`IPN_SEGMENT_W-1:0] rd_index,
    input  wire                      rd_high,
    output wire [              31:0] rd_data,

    // copy into the live tables of one epoch, with the lock scan of the host table
    input  wire                                      copy_start,
    input  wire                                      copy_epoch,
    output wire                                      copy_done,
    output wire                                      scan_hit,
    input  wire [               `IPN_WIN_CTRL_W-1:0] scan_ctrl,
    input  wire [            `IPN_SECURE_RANGES-1:0] scan_range_enable,
    input  wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] scan_range_base,
    input  wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] scan_range_limit,

    // translator lookups, {epoch, segment}, answered in the next cycle
    input  wire                         host_lookup_en,
    input  wire [  `IPN_SEG_ADDR_W-1:0] host_lookup_addr,
    output wire                         host_lookup_valid,
    output wire [`IPN_SEG_TARGET_W-1:0] host_lookup_target,
    input  wire                         secure_lookup_en,
    input  wire [  `IPN_SEG_ADDR_W-1:0] secure_lookup_addr,
    output wire                         secure_lookup_valid,
    output wire [`IPN_SEG_TARGET_W-1:0] secure_lookup_target
);

  localparam integer Segments = `IPN_SEGMENTS;
  localparam integer IndexWidth = `IPN_SEGMENT_W;
  localparam integer TargetWidth = `IPN_SEG_TARGET_W;
  localparam integer LowWidth = 32 - `IPN_SEG_TARGET_LSB;
  localparam integer HighWidth = 32;
  localparam integer PageWidth = `IPN_PAGE_W;
  localparam integer Ranges = `IPN_SECURE_RANGES;
  localparam integer SizeWidth = `IPN_WIN_SIZE_W;
  localparam integer AddrWidth = `IPN_SEG_ADDR_W;

  // Segment pages are 2^(size - 19): 4 KB pages, 128 segments per window
  localparam reg [SizeWidth-1:0] SegmentPageShift = 6'd19;

  generate
    if (LUT_WINDOW_EN != 0) begin : g_tables

      // x <= y on 52-bit pages, in halves: {upper less, upper equal, lower less or equal}
      function automatic [2:0] page_le_parts;
        input [PageWidth-1:0] x;
        input [PageWidth-1:0] y;
        begin
          page_le_parts = {
            x[PageWidth-1:PageWidth/2] < y[PageWidth-1:PageWidth/2],
            x[PageWidth-1:PageWidth/2] == y[PageWidth-1:PageWidth/2],
            x[PageWidth/2-1:0] <= y[PageWidth/2-1:0]
          };
        end
      endfunction

      function automatic page_le;
        input [2:0] parts;
        begin
          page_le = parts[2] || (parts[1] && parts[0]);
        end
      endfunction

      // Copy sequencing
      reg                   copy_active_reg;
      reg  [IndexWidth-1:0] copy_index_reg;
      reg                   copy_epoch_reg;
      reg                   fetch_valid_reg;
      reg  [IndexWidth-1:0] fetch_index_reg;
      reg                   fetch_last_reg;
      reg  [           3:0] tail_reg;

      wire                  copy_fetch;
      wire                  copy_last;

      // Register access, one cycle after acceptance
      reg                   access_wr_en_reg;
      reg                   access_wr_side_reg;
      reg  [IndexWidth-1:0] access_wr_index_reg;
      reg                   access_wr_high_reg;
      reg  [          31:0] access_wr_data_reg;
      reg                   access_rd_en_reg;
      reg  [IndexWidth-1:0] access_rd_index_reg;
      reg                   read_side_reg;
      reg                   read_high_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          access_wr_en_reg <= 1'b0;
          access_rd_en_reg <= 1'b0;
        end else begin
          access_wr_en_reg <= wr_en;
          access_rd_en_reg <= rd_en;
        end
      end

      // The write is delayed along with the read, so a read accepted together with a write
      // still returns the old word.
      always @(posedge clk) begin
        if (wr_en) begin
          access_wr_side_reg  <= wr_side;
          access_wr_index_reg <= wr_index;
          access_wr_high_reg  <= wr_high;
          access_wr_data_reg  <= wr_data;
        end
        if (rd_en) begin
          access_rd_index_reg <= rd_index;
          read_side_reg       <= rd_side;
          read_high_reg       <= rd_high;
        end
      end

      // A register read takes the shadow read ports, so the copy waits that cycle
      assign copy_fetch = copy_active_reg && !access_rd_en_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          copy_active_reg <= 1'b0;
          copy_index_reg  <= {IndexWidth{1'b0}};
          copy_epoch_reg  <= 1'b0;
          fetch_valid_reg <= 1'b0;
          fetch_index_reg <= {IndexWidth{1'b0}};
          fetch_last_reg  <= 1'b0;
          tail_reg        <= 4'd0;
        end else begin
          if (copy_start) begin
            copy_active_reg <= 1'b1;
            copy_index_reg  <= {IndexWidth{1'b0}};
            copy_epoch_reg  <= copy_epoch;
          end else if (copy_fetch) begin
            copy_index_reg <= copy_index_reg + 1'b1;
            if (copy_last) begin
              copy_active_reg <= 1'b0;
            end
          end

          fetch_valid_reg <= copy_fetch;
          fetch_index_reg <= copy_index_reg;
          fetch_last_reg  <= copy_fetch && copy_last;

          // The scan result settles three cycles after the last row is fetched
          if (fetch_last_reg) begin
            tail_reg <= 4'd1;
          end else if (tail_reg != 4'd0) begin
            tail_reg <= (tail_reg == 4'd3) ? 4'd0 : tail_reg + 4'd1;
          end
        end
      end

      assign copy_last = (copy_index_reg == {IndexWidth{1'b1}});

      assign copy_done = (tail_reg == 4'd3);

      // Shadow and live tables of both sides
      wire [              1:0] side_lookup_en;
      wire [  2*AddrWidth-1:0] side_lookup_addr;
      wire [              1:0] side_lookup_valid;
      wire [2*TargetWidth-1:0] side_lookup_target;
      wire [   2*LowWidth-1:0] shadow_low;
      wire [   2*LowWidth-1:0] shadow_low_masked;
      wire [  2*HighWidth-1:0] shadow_high_masked;
      wire [  2*HighWidth-1:0] shadow_high;
      wire [              1:0] shadow_valid_fetched;
      wire [              1:0] shadow_valid_read;

      assign side_lookup_en   = {secure_lookup_en, host_lookup_en};
      assign side_lookup_addr = {secure_lookup_addr, host_lookup_addr};

      genvar side;
      for (side = 0; side < 2; side = side + 1) begin : g_side
        reg  [  Segments-1:0] shadow_valid_reg;
        reg  [  Segments-1:0] low_written_reg;
        reg  [  Segments-1:0] high_written_reg;
        reg                   fetched_low_reg;
        reg                   fetched_high_reg;
        reg                   read_low_reg;
        reg                   read_high_written_reg;
        reg  [  Segments-1:0] live_valid_reg        [0:1];
        reg                   fetched_valid_reg;
        reg                   read_valid_reg;
        reg                   lookup_valid_reg;

        wire                  lookup_epoch;
        wire [IndexWidth-1:0] lookup_index;
        wire                  write_low;
        wire                  write_high;
        wire                  shadow_rd_en;
        wire [IndexWidth-1:0] shadow_rd_index;

        assign lookup_epoch = side_lookup_addr[side*AddrWidth+IndexWidth];
        assign lookup_index = side_lookup_addr[side*AddrWidth+:IndexWidth];
        assign write_low = access_wr_en_reg && (access_wr_side_reg == side[0]) &&
            !access_wr_high_reg;
        assign write_high = access_wr_en_reg && (access_wr_side_reg == side[0]) &&
            access_wr_high_reg;
        assign shadow_rd_en = access_rd_en_reg || copy_fetch;
        assign shadow_rd_index = access_rd_en_reg ? access_rd_index_reg : copy_index_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            shadow_valid_reg      <= {Segments{1'b0}};
            low_written_reg       <= {Segments{1'b0}};
            high_written_reg      <= {Segments{1'b0}};
            fetched_low_reg       <= 1'b0;
            fetched_high_reg      <= 1'b0;
            read_low_reg          <= 1'b0;
            read_high_written_reg <= 1'b0;
            live_valid_reg[0]     <= {Segments{1'b0}};
            live_valid_reg[1]     <= {Segments{1'b0}};
            fetched_valid_reg     <= 1'b0;
            read_valid_reg        <= 1'b0;
            lookup_valid_reg      <= 1'b0;
          end else begin
            if (write_low) begin
              shadow_valid_reg[access_wr_index_reg] <= access_wr_data_reg[0];
              low_written_reg[access_wr_index_reg]  <= 1'b1;
            end
            if (write_high) begin
              high_written_reg[access_wr_index_reg] <= 1'b1;
            end
            if (copy_fetch) begin
              fetched_valid_reg <= shadow_valid_reg[copy_index_reg];
              fetched_low_reg   <= low_written_reg[copy_index_reg];
              fetched_high_reg  <= high_written_reg[copy_index_reg];
            end
            if (access_rd_en_reg) begin
              read_valid_reg        <= shadow_valid_reg[access_rd_index_reg];
              read_low_reg          <= low_written_reg[access_rd_index_reg];
              read_high_written_reg <= high_written_reg[access_rd_index_reg];
            end
            if (fetch_valid_reg) begin
              live_valid_reg[copy_epoch_reg][fetch_index_reg] <= fetched_valid_reg;
            end
            // Only the cycle after a lookup reads the valid bit, so it loads in every cycle.
            // Its enable is the parser's record pop, which comes late, and synthesis folded
            // it into the 128-way select.
            lookup_valid_reg <= live_valid_reg[lookup_epoch][lookup_index];
          end
        end

        ipn_ram_1r1w #(
            .DEPTH(Segments),
            .WIDTH(LowWidth)
        ) u_shadow_low (
            .clk    (clk),
            .wr_en  (write_low),
            .wr_addr(access_wr_index_reg),
            .wr_data(access_wr_data_reg[31:`IPN_SEG_TARGET_LSB]),
            .rd_en  (shadow_rd_en),
            .rd_addr(shadow_rd_index),
            .rd_data(shadow_low[side*LowWidth+:LowWidth])
        );

        ipn_ram_1r1w #(
            .DEPTH(Segments),
            .WIDTH(HighWidth)
        ) u_shadow_high (
            .clk    (clk),
            .wr_en  (write_high),
            .wr_addr(access_wr_index_reg),
            .wr_data(access_wr_data_reg),
            .rd_en  (shadow_rd_en),
            .rd_addr(shadow_rd_index),
            .rd_data(shadow_high[side*HighWidth+:HighWidth])
        );

        ipn_ram_1r1w #(
            .DEPTH(2 * Segments),
            .WIDTH(TargetWidth)
        ) u_live (
            .clk(clk),
            .wr_en(fetch_valid_reg),
            .wr_addr({copy_epoch_reg, fetch_index_reg}),
            .wr_data({
              shadow_high_masked[side*HighWidth+:HighWidth],
              shadow_low_masked[side*LowWidth+:LowWidth]
            }),
            .rd_en(side_lookup_en[side]),
            .rd_addr(side_lookup_addr[side*AddrWidth+:AddrWidth]),
            .rd_data(side_lookup_target[side*TargetWidth+:TargetWidth])
        );

        // A half never written since reset reads as zero, because the RAM has no reset
        // value. A fetch and a register read never share a cycle, so the mask follows the
        // port that read last.
        assign shadow_low_masked[side*LowWidth+:LowWidth] =
            shadow_low[side*LowWidth+:LowWidth] &
            {LowWidth{fetch_valid_reg ? fetched_low_reg : read_low_reg}};
        assign shadow_high_masked[side*HighWidth+:HighWidth] =
            shadow_high[side*HighWidth+:HighWidth] &
            {HighWidth{fetch_valid_reg ? fetched_high_reg : read_high_written_reg}};

        assign shadow_valid_fetched[side] = fetched_valid_reg;
        assign shadow_valid_read[side] = read_valid_reg;
        assign side_lookup_valid[side] = lookup_valid_reg;
      end

      assign host_lookup_valid = side_lookup_valid[0];
      assign host_lookup_target = side_lookup_target[0+:TargetWidth];
      assign secure_lookup_valid = side_lookup_valid[1];
      assign secure_lookup_target = side_lookup_target[TargetWidth+:TargetWidth];

      // Register reads, two cycles after rd_en
      assign rd_data = read_high_reg ? shadow_high_masked[read_side_reg*HighWidth+:HighWidth] : {
        shadow_low_masked[read_side_reg*LowWidth+:LowWidth],
        {(`IPN_SEG_TARGET_LSB - 1) {1'b0}},
        shadow_valid_read[read_side_reg]
      };

      // Lock scan of the host table: a valid segment of an open window whose pages meet
      // an enabled secure range
      wire [SizeWidth-1:0] scan_size;
      wire                 scan_open;
      wire [PageWidth-1:0] scan_mask;
      wire [PageWidth-1:0] scan_page;

      assign scan_size = scan_ctrl[3+:SizeWidth];
      assign scan_open = scan_ctrl[0] && (scan_ctrl[1] || scan_ctrl[2]) &&
          (scan_size >= `IPN_WIN_SIZE_MIN) && (scan_size <= `IPN_WIN_SIZE_MAX);
      assign scan_mask = ~({PageWidth{1'b1}} << (scan_size - SegmentPageShift));
      assign scan_page = {shadow_high_masked[0+:HighWidth], shadow_low_masked[0+:LowWidth], 1'b0};

      reg                  seg_valid_reg;
      reg  [PageWidth-1:0] seg_first_reg;
      reg  [PageWidth-1:0] seg_last_reg;
      reg                  parts_valid_reg;
      reg  [   Ranges-1:0] parts_armed_reg;
      reg  [ Ranges*9-1:0] parts_reg;
      reg                  hit_reg;

      wire [   Ranges-1:0] range_hit;

      always @(posedge clk) begin
        if (!rst_n) begin
          seg_valid_reg   <= 1'b0;
          parts_valid_reg <= 1'b0;
          parts_armed_reg <= {Ranges{1'b0}};
          hit_reg         <= 1'b0;
        end else begin
          seg_valid_reg   <= fetch_valid_reg && shadow_valid_fetched[0] && scan_open;
          parts_valid_reg <= seg_valid_reg;
          parts_armed_reg <= seg_valid_reg ? scan_range_enable : {Ranges{1'b0}};
          if (copy_start) begin
            hit_reg <= 1'b0;
          end else if (parts_valid_reg && (range_hit != {Ranges{1'b0}})) begin
            hit_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        seg_first_reg <= scan_page & ~scan_mask;
        seg_last_reg  <= scan_page | scan_mask;
      end

      genvar range;
      for (range = 0; range < Ranges; range = range + 1) begin : g_range
        wire [PageWidth-1:0] base;
        wire [PageWidth-1:0] limit;

        assign base  = scan_range_base[range*PageWidth+:PageWidth];
        assign limit = scan_range_limit[range*PageWidth+:PageWidth];

        always @(posedge clk) begin
          parts_reg[range*9+:9] <= {
            page_le_parts(seg_first_reg, limit),
            page_le_parts(base, seg_last_reg),
            page_le_parts(base, limit)
          };
        end

        assign range_hit[range] = parts_armed_reg[range] && page_le(
            parts_reg[range*9+6+:3]
        ) && page_le(
            parts_reg[range*9+3+:3]
        ) && page_le(
            parts_reg[range*9+:3]
        );
      end

      assign scan_hit = hit_reg;

      // Only the host table is scanned
      wire unused_secure_fetch = shadow_valid_fetched[1];
    end else begin : g_none
      reg done_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          done_reg <= 1'b0;
        end else begin
          done_reg <= copy_start;
        end
      end

      assign copy_done            = done_reg;
      assign scan_hit             = 1'b0;
      assign rd_data              = 32'd0;
      assign host_lookup_valid    = 1'b0;
      assign host_lookup_target   = {TargetWidth{1'b0}};
      assign secure_lookup_valid  = 1'b0;
      assign secure_lookup_target = {TargetWidth{1'b0}};

      wire unused_inputs = ^{
        wr_en,
        wr_side,
        wr_index,
        wr_high,
        wr_data,
        rd_en,
        rd_side,
        rd_index,
        rd_high,
        copy_epoch,
        scan_ctrl,
        scan_range_enable,
        scan_range_base,
        scan_range_limit,
        host_lookup_en,
        host_lookup_addr,
        secure_lookup_en,
        secure_lookup_addr
      };
    end
  endgenerate

endmodule
