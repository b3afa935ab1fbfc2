// Completion timeout of one read path.
// A walker steps one ring entry per cycle over pieces that no longer hold a tag and stops
// at the oldest one that does. Every piece has the same timeout, so that piece expires
// first. A flushed piece there only sends its tag to quarantine, a waiting one is timed
// out when its age reaches CPL_TIMEOUT and reported with the header it was issued with.

`include "ipn_defs.vh"

module ipn_cpl_timeout (
    input wire clk,
    input wire rst_n,

    input wire [    `IPN_US_W-1:0] time_us,
    input wire [    `IPN_US_W-1:0] cpl_timeout_us,
    input wire [   `IPN_BUS_W-1:0] cpl_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cpl_cfg_device,

    // Ring
    input wire [`IPN_PIECE_W:0] tail,
    input wire [`IPN_PIECE_W:0] retire_ptr,
    input wire                  retire,

    // Issued pieces, written at the tail
    input wire                         alloc_valid,
    input wire [      `IPN_ADDR_W-1:0] alloc_addr,
    input wire [       `IPN_LEN_W-1:0] alloc_length,
    input wire [        `IPN_BE_W-1:0] alloc_first_be,
    input wire [        `IPN_BE_W-1:0] alloc_last_be,
    input wire [        `IPN_TC_W-1:0] alloc_tc,
    input wire [      `IPN_ATTR_W-1:0] alloc_attr,
    input wire                         alloc_epoch,
    input wire [`IPN_REQ_SERIAL_W-1:0] alloc_serial,

    // Entry at the walker
    output wire [  `IPN_PIECE_W:0] walk_ptr,
    output wire [`IPN_PIECE_W-1:0] walk_index,
    input  wire                    walk_tag_held,
    input  wire                    walk_entry_waiting,
    input  wire [   `IPN_US_W-1:0] walk_issue_time,
    input  wire [  `IPN_TAG_W-1:0] walk_tag,
    input  wire                    walk_busy,
    input  wire                    hold,

    output wire                         walk_timeout,
    // Serial of the piece at the walker, valid with walk_timeout
    output wire [`IPN_REQ_SERIAL_W-1:0] walk_serial,
    output wire                         walk_release,
    output wire                         quarantine_valid,
    output wire [       `IPN_TAG_W-1:0] quarantine_tag,

    output wire                  ev_timeout_valid,
    output wire [`IPN_HDR_W-1:0] ev_timeout_header,
    output wire                  ev_timeout_epoch
);

  localparam integer IndexW = `IPN_PIECE_W;
  localparam integer IssueW = `IPN_ADDR_W + `IPN_LEN_W + 2 * `IPN_BE_W + `IPN_TC_W +
      `IPN_ATTR_W + 1 + `IPN_REQ_SERIAL_W;
  localparam integer IdPadW = `IPN_RID_W - `IPN_BUS_W - `IPN_DEVICE_W;
  localparam integer Header3W = 3 * 32;

  reg [IndexW:0] walk_reg;
  reg [`IPN_US_W-1:0] issue_reg;
  reg [IndexW:0] sample_reg;
  reg sample_valid_reg;
  reg expired_reg;
  reg [IndexW:0] expired_at_reg;
  reg quarantine_valid_reg;
  reg [`IPN_TAG_W-1:0] quarantine_tag_reg;

  wire live = (walk_reg != tail);
  wire held = live & walk_tag_held;
  wire waiting = live & walk_entry_waiting;
  wire release_flushed = held & ~waiting;

  // The completion wins over its timeout: a piece with a completion in intake waits
  wire timeout_due = waiting & expired_reg & (expired_at_reg == walk_reg) & ~walk_busy;
  wire timeout = timeout_due & ~hold;
  wire release_tag = release_flushed | timeout;
  wire step = live & (~held | release_tag);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg <= {(IndexW + 1) {1'b0}};
    end else if (retire && (walk_reg == retire_ptr)) begin
      // A walker left behind by the head moves to the head
      walk_reg <= retire_ptr + 1'b1;
    end else if (step) begin
      walk_reg <= walk_reg + 1'b1;
    end
  end

  // Issue time, then the compare, then the decision
  wire [`IPN_US_W-1:0] age = time_us - issue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_valid_reg     <= 1'b0;
      expired_reg          <= 1'b0;
      quarantine_valid_reg <= 1'b0;
    end else begin
      sample_valid_reg     <= waiting;
      expired_reg          <= sample_valid_reg & (sample_reg == walk_reg) & (age >= cpl_timeout_us);
      quarantine_valid_reg <= release_tag;
    end
  end

  always @(posedge clk) begin
    issue_reg          <= walk_issue_time;
    sample_reg         <= walk_reg;
    expired_at_reg     <= sample_reg;
    quarantine_tag_reg <= walk_tag;
  end

  assign walk_ptr         = walk_reg;
  assign walk_index       = walk_reg[IndexW-1:0];
  assign walk_timeout     = timeout;
  assign walk_release     = release_tag;
  assign quarantine_valid = quarantine_valid_reg;
  assign quarantine_tag   = quarantine_tag_reg;

  // Pieces as issued, read at the walker
  // A timeout needs the walker on its piece for two cycles, so the read made in the cycle
  // before already shows that piece and its serial.
  wire [IssueW-1:0] issue_word;

  ipn_ram_1r1w #(
      .DEPTH(`IPN_PIECES),
      .WIDTH(IssueW)
  ) u_issue_ram (
      .clk(clk),
      .wr_en(alloc_valid),
      .wr_addr(tail[IndexW-1:0]),
      .wr_data({
        alloc_addr,
        alloc_length,
        alloc_first_be,
        alloc_last_be,
        alloc_tc,
        alloc_attr,
        alloc_epoch,
        alloc_serial
      }),
      .rd_en(1'b1),
      .rd_addr(walk_index),
      .rd_data(issue_word)
  );

  // Timeout event, with the header of the MRd as it was issued
  reg timeout_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      timeout_reg <= 1'b0;
    end else begin
      timeout_reg <= timeout;
    end
  end

  wire [`IPN_ADDR_W-1:0] issue_addr;
  wire [ `IPN_LEN_W-1:0] issue_length;
  wire [  `IPN_BE_W-1:0] issue_first_be;
  wire [  `IPN_BE_W-1:0] issue_last_be;
  wire [  `IPN_TC_W-1:0] issue_tc;
  wire [`IPN_ATTR_W-1:0] issue_attr;
  wire                   issue_epoch;

  assign {issue_addr, issue_length, issue_first_be, issue_last_be, issue_tc, issue_attr,
          issue_epoch, walk_serial} = issue_word;

  wire issue_4dw = (issue_addr[63:32] != 32'd0);
  wire [31:0] issue_dw0 = {
    issue_4dw ? `IPN_FMT_4DW_NODATA : `IPN_FMT_3DW_NODATA,
    `IPN_TYPE_MEM,
    1'b0,
    issue_tc,
    1'b0,
    issue_attr[2],
    3'b000,
    1'b0,
    issue_attr[1:0],
    2'b00,
    issue_length
  };
  wire [31:0] issue_dw1 = {
    cpl_cfg_bus, cpl_cfg_device, {IdPadW{1'b0}}, quarantine_tag_reg, issue_last_be, issue_first_be
  };

  assign ev_timeout_valid = timeout_reg;
  assign ev_timeout_header = issue_4dw ?
      {issue_addr[31:0], issue_addr[63:32], issue_dw1, issue_dw0} :
      {{(`IPN_HDR_W - Header3W) {1'b0}}, issue_addr[31:0], issue_dw1, issue_dw0};
  assign ev_timeout_epoch = issue_epoch;

endmodule
