// Scratchpads shared by both sides, written through either side's BAR0

`include "ipn_defs.vh"

module ipn_scratchpad (
    input wire clk,
    input wire rst_n,

    // writes of port H
    input wire                                host_scratch_wr_valid,
    input wire [$clog2(`IPN_SCRATCHPADS)-1:0] host_scratch_wr_index,
    input wire [                        63:0] host_scratch_wr_data,
    input wire [                         7:0] host_scratch_wr_be,

    // writes of port S
    input wire                                secure_scratch_wr_valid,
    input wire [$clog2(`IPN_SCRATCHPADS)-1:0] secure_scratch_wr_index,
    input wire [                        63:0] secure_scratch_wr_data,
    input wire [                         7:0] secure_scratch_wr_be,

    output wire [`IPN_SCRATCHPADS*32-1:0] scratch_rd_data
);

  localparam integer Scratchpads = `IPN_SCRATCHPADS;
  localparam integer IndexWidth = $clog2(Scratchpads);

  genvar word;
  genvar lane;
  generate
    for (word = 0; word < Scratchpads; word = word + 1) begin : g_word
      localparam integer Word = word;

      wire        host_low;
      wire        host_high;
      wire        secure_low;
      wire        secure_high;
      wire [ 3:0] host_enables;
      wire [ 3:0] secure_enables;
      wire [31:0] host_value;
      wire [31:0] secure_value;
      reg  [31:0] value_reg;

      // The high DW of a write lands on the word after its index
      assign host_low = {1'b0, host_scratch_wr_index} == Word[IndexWidth:0];
      assign host_high = {1'b0, host_scratch_wr_index} + 1'b1 == Word[IndexWidth:0];
      assign secure_low = {1'b0, secure_scratch_wr_index} == Word[IndexWidth:0];
      assign secure_high = {1'b0, secure_scratch_wr_index} + 1'b1 == Word[IndexWidth:0];

      assign host_enables = !host_scratch_wr_valid ? 4'd0 : host_low ? host_scratch_wr_be[3:0] :
          host_high ? host_scratch_wr_be[7:4] : 4'd0;
      assign secure_enables = !secure_scratch_wr_valid ? 4'd0 :
          secure_low ? secure_scratch_wr_be[3:0] : secure_high ? secure_scratch_wr_be[7:4] : 4'd0;
      assign host_value = host_low ? host_scratch_wr_data[31:0] : host_scratch_wr_data[63:32];
      assign secure_value = secure_low ? secure_scratch_wr_data[31:0] :
          secure_scratch_wr_data[63:32];

      // a byte written by both sides in one cycle takes the secure side's value
      for (lane = 0; lane < 4; lane = lane + 1) begin : g_byte
        always @(posedge clk) begin
          if (!rst_n) begin
            value_reg[8*lane+:8] <= 8'd0;
          end else if (secure_enables[lane]) begin
            value_reg[8*lane+:8] <= secure_value[8*lane+:8];
          end else if (host_enables[lane]) begin
            value_reg[8*lane+:8] <= host_value[8*lane+:8];
          end
        end
      end

      assign scratch_rd_data[32*word+:32] = value_reg;
    end
  endgenerate

endmodule
