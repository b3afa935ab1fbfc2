// Unit testbench of the completion buffer: random row writes to both banks and random reads,
// checked against an array of rows. The read data must show the row of the last read until
// the next one, as the builder's row FIFO may take it in any later cycle.

`include "ipn_defs.vh"

module tb;

  localparam int Rows = `IPN_CBUF_ROWS;
  localparam int BankRows = Rows / 2;

  logic clk = 1'b0;
  always #2 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  int checks = 0;

  logic                       even_wr_en = 1'b0;
  logic [`IPN_CBUF_ROW_W-2:0] even_wr_addr = '0;
  logic [    `IPN_DATA_W-1:0] even_wr_data = '0;
  logic                       odd_wr_en = 1'b0;
  logic [`IPN_CBUF_ROW_W-2:0] odd_wr_addr = '0;
  logic [    `IPN_DATA_W-1:0] odd_wr_data = '0;
  logic                       rd_en = 1'b0;
  logic [`IPN_CBUF_ROW_W-1:0] rd_row = '0;
  wire  [    `IPN_DATA_W-1:0] rd_data;

  ipn_cbuf dut (
      .clk         (clk),
      .even_wr_en  (even_wr_en),
      .even_wr_addr(even_wr_addr),
      .even_wr_data(even_wr_data),
      .odd_wr_en   (odd_wr_en),
      .odd_wr_addr (odd_wr_addr),
      .odd_wr_data (odd_wr_data),
      .rd_en       (rd_en),
      .rd_row      (rd_row),
      .rd_data     (rd_data)
  );

  // Model
  logic [`IPN_DATA_W-1:0] rows_model[Rows];
  bit written[Rows];
  logic [`IPN_DATA_W-1:0] expected;
  bit expected_known = 0;
  int row_known;

  // Coverage of the cases the test must reach
  int cover_held = 0;
  int cover_odd_after_even = 0;
  int cover_even_after_odd = 0;
  int cover_idle_odd_address = 0;

  function automatic logic [`IPN_DATA_W-1:0] random_row();
    logic [`IPN_DATA_W-1:0] value;
    for (int word = 0; word < `IPN_DATA_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  // Reads and writes of one cycle, driven after the falling edge. A row is never read in
  // the cycle it is written, because the banks do not define that case.
  task automatic drive(input int read_percent);
    int even_row, odd_row, row;
    even_wr_en = $urandom_range(0, 99) < 40;
    odd_wr_en = $urandom_range(0, 99) < 40;
    even_wr_addr = $urandom_range(0, BankRows - 1);
    odd_wr_addr = $urandom_range(0, BankRows - 1);
    even_wr_data = random_row();
    odd_wr_data = random_row();
    even_row = 2 * even_wr_addr;
    odd_row = 2 * odd_wr_addr + 1;

    // Between reads the row input wanders, odd rows included
    rd_en = $urandom_range(0, 99) < read_percent;
    do begin
      row = $urandom_range(0, Rows - 1);
    end while ((even_wr_en && row == even_row) || (odd_wr_en && row == odd_row));
    rd_row = row;
  endtask

  always @(posedge clk) begin
    if (rd_en) begin
      if (expected_known && row_known % 2 != rd_row[0]) begin
        if (rd_row[0]) cover_odd_after_even++;
        else cover_even_after_odd++;
      end
      expected_known = written[rd_row];
      expected = rows_model[rd_row];
      row_known = rd_row;
    end else if (expected_known) begin
      cover_held++;
      if (rd_row[0]) cover_idle_odd_address++;
    end
    if (even_wr_en) begin
      rows_model[2*even_wr_addr] = even_wr_data;
      written[2*even_wr_addr] = 1;
    end
    if (odd_wr_en) begin
      rows_model[2*odd_wr_addr+1] = odd_wr_data;
      written[2*odd_wr_addr+1] = 1;
    end
  end

  // Checked before the next edge, in every cycle after a read of a written row
  always @(negedge clk) begin
    if (expected_known) begin
      checks++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 10)
          $display("ERROR at cycle %0d: rd_data differs from row %0d", cycle, row_known);
      end
    end
  end

  int cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // Every row written once, so that later reads have a known value
    for (int row = 0; row < BankRows; row++) begin
      @(negedge clk);
      even_wr_en = 1;
      odd_wr_en = 1;
      even_wr_addr = row;
      odd_wr_addr = row;
      even_wr_data = random_row();
      odd_wr_data = random_row();
    end
    @(negedge clk);
    even_wr_en = 0;
    odd_wr_en = 0;

    // Busy reads, then sparse ones, so the data must hold over long idle stretches
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive(i < cycles / 2 ? 70 : 10);
    end
    @(negedge clk);
    rd_en = 0;
    even_wr_en = 0;
    odd_wr_en = 0;
    repeat (2) @(negedge clk);

    if (cover_held == 0) begin
      errors++;
      $display("ERROR: the read data never had to hold");
    end
    if (cover_idle_odd_address == 0 || cover_odd_after_even == 0 || cover_even_after_odd == 0) begin
      errors++;
      $display("ERROR: bank changes or idle odd rows not reached");
    end
    $display("cbuf: %0d checks, %0d cycles held, %0d with an odd idle row", checks, cover_held,
             cover_idle_odd_address);
    if (errors == 0 && checks > 1000) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED (time-out at cycle %0d)", cycle);
    $finish;
  end

endmodule
