// Unit test of the translator and local completer of both sides

module tb;

  logic clk = 0;
  logic host_done;
  logic secure_done;
  logic no_lut_done;
  int   host_errors;
  int   secure_errors;
  int   no_lut_errors;

  always #1 clk = ~clk;

  xlate_harness #(
      .SIDE        (0),
      .DOORBELL_EN (1),
      .READ_PATH_EN(1)
  ) u_host (
      .clk   (clk),
      .done  (host_done),
      .errors(host_errors)
  );

  xlate_harness #(
      .SIDE        (1),
      .DOORBELL_EN (0),
      .READ_PATH_EN(0)
  ) u_secure (
      .clk   (clk),
      .done  (secure_done),
      .errors(secure_errors)
  );

  // Host side of a build without the lookup-table window
  xlate_harness #(
      .SIDE         (0),
      .LUT_WINDOW_EN(0),
      .DOORBELL_EN  (1),
      .READ_PATH_EN (1)
  ) u_no_lut (
      .clk   (clk),
      .done  (no_lut_done),
      .errors(no_lut_errors)
  );

  initial begin
    wait (host_done && secure_done && no_lut_done);
    if (host_errors == 0 && secure_errors == 0 && no_lut_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", host_errors + secure_errors + no_lut_errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
