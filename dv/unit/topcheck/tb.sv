// Unit test of the top checker's numbering of register records and BAR0 reads across wraps
// of the 8-bit arrival count

`include "ipn_defs.vh"

module tb;

  localparam int Rounds = 700;
  localparam int DbMaskDw = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic alloc_fire = 1'b0;
  logic [`IPN_SEQ_W-1:0] arrival_count = '0;
  logic req_valid = 1'b0;
  logic [`IPN_SEQ_W-1:0] req_stamp = '0;
  logic rec_wr_valid = 1'b0;
  logic [`IPN_SEQ_W-1:0] rec_wr_seq = '0;
  logic np_valid = 1'b0;
  logic read_executed = 1'b0;
  logic queue_reg_wr_valid = 1'b0;
  longint arrivals = 0;
  int errors = 0;
  int wrapped_reads = 0;

  always #2 clk = ~clk;

  ipn_top_checker #(
      .SIDE(0)
  ) u_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .oneway_live       (1'b0),
      .oneway_dir_live   (1'b0),
      .port_rst_n        (1'b1),
      .egress_rst_n      (1'b1),
      .xlate_reg_wr_valid(1'b0),
      .queue_reg_wr_valid(queue_reg_wr_valid),
      .req_valid         (req_valid),
      .req_posted        (1'b0),
      .req_np_overflow   (1'b0),
      .req_kind          (`IPN_KIND_MRD),
      .req_stamp         (req_stamp),
      .alloc_fire        (alloc_fire),
      .arrival_count     (arrival_count),
      .rec_wr_valid      (rec_wr_valid),
      .rec_wr_kind       (`IPN_PREC_REGISTER),
      .rec_wr_seq        (rec_wr_seq),
      .rec_wr_offset     (DbMaskDw[`IPN_BAR0_OFFSET_W-3:0]),
      .rec_fire          (1'b1),
      .queue_dropping    (1'b0),
      .registers_pending (1'b0),
      .np_valid          (np_valid),
      .np_action         (`IPN_NP_BAR0_READ),
      .read_executed     (read_executed)
  );

  // The arrival count follows an allocation a cycle later, as the queue's register does
  always @(posedge clk) begin
    if (alloc_fire) begin
      arrival_count <= arrival_count + 1'b1;
      arrivals <= arrivals + 1;
    end
  end

  // One assignment of the valid per time step, because simulators order two differently
  task automatic allocate(int count);
    if (count == 0) return;
    alloc_fire <= 1'b1;
    repeat (count) @(negedge clk);
    alloc_fire <= 1'b0;
  endtask

  task automatic fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endtask

  // A read takes its stamp, the queue allocates a few more entries before the read's record
  // comes, then a later register write is queued, and the read executes while it waits
  task automatic round();
    logic [`IPN_SEQ_W-1:0] stamp;
    longint read_number;
    int late = 1 + $urandom_range(2);
    longint write_number;

    // Every other round takes its stamp just below a wrap
    if ($urandom_range(1) == 0) begin
      int below = 255 - int'(arrival_count) - int'($urandom_range(1));
      allocate(below < 0 ? below + 256 : below);
    end
    stamp = arrival_count;
    read_number = arrivals;
    allocate(late);
    if (arrival_count < stamp) wrapped_reads++;
    req_stamp <= stamp;
    req_valid <= 1'b1;
    @(negedge clk);
    req_valid <= 1'b0;
    if (u_checker.request_marks.size() != 1 || u_checker.request_marks[0] != read_number)
      fail($sformatf(
           "read stamped %0d with %0d arrivals took mark %0d",
           stamp,
           read_number,
           u_checker.request_marks.size() != 0 ? u_checker.request_marks[0] : -1
           ));

    np_valid <= 1'b1;
    @(negedge clk);
    np_valid <= 1'b0;

    write_number = arrivals;
    rec_wr_seq <= arrival_count;
    allocate(1);
    rec_wr_valid <= 1'b1;
    @(negedge clk);
    rec_wr_valid <= 1'b0;
    if (u_checker.queued_registers.size() != 1 ||
        u_checker.queued_registers[0].mark != write_number)
      fail($sformatf("register write number %0d was not queued with that mark", write_number));

    // The checker's a_read_after_registers holds here, since the queued write came later
    read_executed <= 1'b1;
    @(negedge clk);
    read_executed <= 1'b0;
    queue_reg_wr_valid <= 1'b1;
    @(negedge clk);
    queue_reg_wr_valid <= 1'b0;
    allocate($urandom_range(5));
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    for (int r = 0; r < Rounds; r++) round();
    repeat (4) @(negedge clk);
    $display("tb: %0d rounds, %0d reads whose record came after the count wrapped past the stamp",
             Rounds, wrapped_reads);
    if (wrapped_reads < 30) fail("fewer than 30 reads met a wrap between stamp and record");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
