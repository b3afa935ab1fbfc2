// Request and completion record FIFOs of the parser.
// Each FIFO takes up to two records a cycle (a truncated TLP and the TLP ending on the
// beat) and pops one. Its head sits in a register of its own, so the units behind the
// parser start from a flop rather than from the FIFO's read mux.

module ipn_rx_records #(
    parameter integer REC_WIDTH     = 8,
    parameter integer CPL_REC_WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    // request records
    input  wire                 old_req_push,
    input  wire [REC_WIDTH-1:0] old_record,
    input  wire                 cur_req_push,
    input  wire [REC_WIDTH-1:0] cur_record,
    input  wire                 req_rows_done,
    output wire                 req_pop,
    output wire [REC_WIDTH-1:0] req_head,

    // completion records
    input  wire                     old_cpl_push,
    input  wire [CPL_REC_WIDTH-1:0] old_cpl_record,
    input  wire                     cur_cpl_push,
    input  wire [CPL_REC_WIDTH-1:0] cur_cpl_record,
    output wire                     cpl_pop,
    output wire [CPL_REC_WIDTH-1:0] cpl_head
);

  localparam integer RecWidth = REC_WIDTH;
  localparam integer CplRecWidth = CPL_REC_WIDTH;
  localparam integer FifoDepth = 4;
  localparam integer FifoPtrWidth = 2;

  // Request record FIFO
  reg [FifoDepth*RecWidth-1:0] req_fifo_reg;
  reg [FifoPtrWidth-1:0] req_wr_ptr_reg;
  reg [FifoPtrWidth-1:0] req_rd_ptr_reg;
  reg [FifoPtrWidth:0] req_count_reg;
  reg [RecWidth-1:0] req_head_reg;

  wire [FifoPtrWidth-1:0] req_second_ptr = req_wr_ptr_reg + {1'b0, old_req_push};
  wire [FifoPtrWidth:0] req_pushes = {{FifoPtrWidth{1'b0}}, old_req_push} +
      {{FifoPtrWidth{1'b0}}, cur_req_push};

  // A posted record leaves only once its last row has been handed to the RAM
  assign req_pop = (req_count_reg != 0) & req_rows_done & rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_wr_ptr_reg <= {FifoPtrWidth{1'b0}};
      req_rd_ptr_reg <= {FifoPtrWidth{1'b0}};
      req_count_reg  <= 0;
    end else begin
      req_wr_ptr_reg <= req_wr_ptr_reg + req_pushes[FifoPtrWidth-1:0];
      req_rd_ptr_reg <= req_rd_ptr_reg + {{(FifoPtrWidth - 1) {1'b0}}, req_pop};
      req_count_reg  <= req_count_reg + req_pushes - {{FifoPtrWidth{1'b0}}, req_pop};
    end
  end

  // Head register
  // A pop loads the entry behind the head, and a FIFO that empties takes the first record
  // pushed in the same cycle.
  wire [FifoPtrWidth-1:0] req_behind_ptr = req_rd_ptr_reg + 1'b1;
  wire req_emptying = (req_count_reg == 0) || ((req_count_reg == 1) && req_pop);

  always @(posedge clk) begin
    if (req_emptying) begin
      req_head_reg <= old_req_push ? old_record : cur_record;
    end else if (req_pop) begin
      req_head_reg <= req_fifo_reg[req_behind_ptr*RecWidth+:RecWidth];
    end
  end

  always @(posedge clk) begin
    if (old_req_push) req_fifo_reg[req_wr_ptr_reg*RecWidth+:RecWidth] <= old_record;
    if (cur_req_push) req_fifo_reg[req_second_ptr*RecWidth+:RecWidth] <= cur_record;
  end

  assign req_head = req_head_reg;

  // Completion record FIFO
  reg [FifoDepth*CplRecWidth-1:0] cpl_fifo_reg;
  reg [FifoPtrWidth-1:0] cpl_wr_ptr_reg;
  reg [FifoPtrWidth-1:0] cpl_rd_ptr_reg;
  reg [FifoPtrWidth:0] cpl_count_reg;
  reg [CplRecWidth-1:0] cpl_head_reg;

  wire [FifoPtrWidth-1:0] cpl_second_ptr = cpl_wr_ptr_reg + {1'b0, old_cpl_push};
  wire [FifoPtrWidth:0] cpl_pushes = {{FifoPtrWidth{1'b0}}, old_cpl_push} +
      {{FifoPtrWidth{1'b0}}, cur_cpl_push};
  assign cpl_pop = (cpl_count_reg != 0) & rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_wr_ptr_reg <= {FifoPtrWidth{1'b0}};
      cpl_rd_ptr_reg <= {FifoPtrWidth{1'b0}};
      cpl_count_reg  <= 0;
    end else begin
      cpl_wr_ptr_reg <= cpl_wr_ptr_reg + cpl_pushes[FifoPtrWidth-1:0];
      cpl_rd_ptr_reg <= cpl_rd_ptr_reg + {{(FifoPtrWidth - 1) {1'b0}}, cpl_pop};
      cpl_count_reg  <= cpl_count_reg + cpl_pushes - {{FifoPtrWidth{1'b0}}, cpl_pop};
    end
  end

  // Head register, as for the requests
  wire [FifoPtrWidth-1:0] cpl_behind_ptr = cpl_rd_ptr_reg + 1'b1;
  wire cpl_emptying = (cpl_count_reg == 0) || ((cpl_count_reg == 1) && cpl_pop);

  always @(posedge clk) begin
    if (cpl_emptying) begin
      cpl_head_reg <= old_cpl_push ? old_cpl_record : cur_cpl_record;
    end else if (cpl_pop) begin
      cpl_head_reg <= cpl_fifo_reg[cpl_behind_ptr*CplRecWidth+:CplRecWidth];
    end
  end

  always @(posedge clk) begin
    if (old_cpl_push) cpl_fifo_reg[cpl_wr_ptr_reg*CplRecWidth+:CplRecWidth] <= old_cpl_record;
    if (cur_cpl_push) cpl_fifo_reg[cpl_second_ptr*CplRecWidth+:CplRecWidth] <= cur_cpl_record;
  end

  assign cpl_head = cpl_head_reg;

endmodule
