// Egress unit testbench: discard counts of writes caught in the builder by a reset

`include "ipn_defs.vh"

module tb_discard;

  // Trial shape, from plusargs
  int writes_per_trial = 6;
  int write_dws = 16;
  int returns_per_trial = 12;
  int ready_percent = 100;
  int mps_code = 1;
  int reset_cycles = 2;
  int last_offset = 23;
  bit ingress_reset = 1'b0;
  bit bme_trials = 1'b0;

  localparam int MAX_WRITES = 16;
  localparam int MAX_CYCLES = 200000;
  localparam int REPORT_WINDOW = 12;

  logic [`IPN_DATA_W-1:0] cbuf_rd_data = '0;

  `include "egress.svh"

  always @(posedge clk) begin
    if (cbuf_rd_en) cbuf_rd_data <= {16{cbuf_rd_row, 23'h5A5A5A}};
  end

  // Writes of the running trial
  typedef struct {
    logic [31:0] addr;
    int seq;
    int row;
    bit allocated;
    bit recorded;
    bit first_started;
    bit last_started;
    bit bme_dropped;
  } write_t;

  write_t writes[MAX_WRITES];

  int cycle = 0;
  int errors = 0;
  int trials = 0;
  int slot_hits = 0;
  int offer_hits = 0;
  int started_hits = 0;
  int bme_count = 0;
  int next_row = 0;
  bit rcpl_taken = 1'b0;

  // Returned completions sent, so the writes had a busy TX stream to wait for
  int cpl_sops = 0;
  always @(posedge clk) if (tx_valid && tx_ready && tx_sop && tx_data[28:24] == 5'b01010) cpl_sops++;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle >= MAX_CYCLES) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  endtask

  function automatic int piece_bytes();
    return 128 << mps_code;
  endfunction

  // A posted start beat on offer marks its piece started. Pieces are told apart by address.
  task automatic watch_tx();
    logic [31:0] addr;
    int last_addr;
    if (!(tx_valid && tx_sop && tx_data[30] && tx_data[28:24] == `IPN_TYPE_MEM)) return;
    addr = {tx_data[95:66], 2'b00};
    for (int index = 0; index < writes_per_trial; index++) begin
      last_addr = writes[index].addr + ((write_dws * 4 - 1) / piece_bytes()) * piece_bytes();
      if (addr == writes[index].addr) writes[index].first_started = 1'b1;
      if (addr == last_addr) writes[index].last_started = 1'b1;
    end
  endtask

  function automatic bit write_in_slots();
    return (u_builder.slot0_valid_reg && u_builder.s0_posted && !u_builder.slot0_started_reg) ||
        (u_builder.slot1_valid_reg && u_builder.s1_posted);
  endfunction

  // One trial: completions fill the TX stream, writes follow, and a reset comes offset cycles
  // after the first write. With bme set, Bus Master Enable falls instead.
  task automatic run_trial(input int offset, input bit bme);
    int returns_left = returns_per_trial;
    int fed = 0;
    int rows = (write_dws + 15) / 16;
    int phase = 0;
    int phase_left = 0;
    int reset_left = -1;
    int reported = 0;
    int window = -1;
    int expected = 0;
    int since_feed = -1;
    bit stop_feed = 1'b0;

    foreach (writes[index]) begin
      writes[index] = '{default: 0};
      writes[index].addr = 32'h1000_0000 + (trials * MAX_WRITES + index) * 1024;
    end

    while (1) begin
      step();
      alloc_valid  = 1'b0;
      pay_wr_valid = 1'b0;
      rec_wr_valid = 1'b0;
      tx_ready = egress_rst_n && ($urandom_range(99) < ready_percent);
      if (rcpl_taken) rcpl_valid = 1'b0;

      // Completions first, then the writes behind them
      if (egress_rst_n && !rcpl_valid && returns_left > 0) begin
        rcpl_valid = 1'b1;
        rcpl_row = 9'(next_row);
        next_row = (next_row + 4) % `IPN_CBUF_ROWS;
        returns_left--;
      end
      if (returns_left < returns_per_trial - 2 && since_feed < 0) since_feed = 0;

      // Each write is allocated, gets its rows and then its record
      if (since_feed >= 0 && fed < writes_per_trial) begin
        if (phase == 0 && !stop_feed) begin
          alloc_valid = 1'b1;
          alloc_rows = rows[`IPN_MAX_ROWS_W-1:0];
          alloc_data_credits = 9'(write_dws / 4);
          phase_left = rows;
          phase = 1;
        end else if (phase == 1) begin
          pay_wr_valid = 1'b1;
          pay_wr_row = 8'(writes[fed].row + rows - phase_left);
          pay_wr_data = {16{writes[fed].addr}};
          phase_left--;
          if (phase_left == 0) phase = 2;
        end else if (phase == 2) begin
          rec_wr_valid = 1'b1;
          rec_wr_seq = 8'(writes[fed].seq);
          rec_wr_addr = {32'd0, writes[fed].addr};
          rec_wr_length = 10'(write_dws);
          writes[fed].recorded = 1'b1;
          phase = 0;
          fed++;
        end
      end

      // The reset or the Bus Master Enable drop
      if (since_feed == offset) begin
        if (write_in_slots()) slot_hits++;
        if (tx_valid && tx_sop && tx_data[30] && !tx_ready) offer_hits++;
        if (bme) begin
          cfg_bme = 1'b0;
        end else begin
          reset_left = reset_cycles;
          window = REPORT_WINDOW;
        end
        stop_feed = !bme;
      end
      if (reset_left > 0) begin
        if (ingress_reset) ingress_rst_n = 1'b0;
        else egress_rst_n = 1'b0;
        tx_ready = tx_ready && egress_rst_n;
        reset_left--;
      end else begin
        ingress_rst_n = 1'b1;
        egress_rst_n  = 1'b1;
      end
      if (!egress_rst_n) begin
        rcpl_valid   = 1'b0;
        returns_left = 0;
      end

      #1;
      if (alloc_valid) begin
        if (!alloc_ok) fail("no room for a write");
        writes[fed].seq = alloc_seq;
        writes[fed].row = alloc_row;
        writes[fed].allocated = 1'b1;
      end
      rcpl_taken = rcpl_valid && rcpl_ready;
      if (since_feed <= offset || bme) watch_tx();
      if (head_retire && head_discard) begin
        for (int index = 0; index < writes_per_trial; index++) begin
          if (writes[index].seq == head_seq && writes[index].allocated) begin
            writes[index].bme_dropped = 1'b1;
          end
        end
      end
      if (bme_discard) bme_count++;
      if (discard_valid) begin
        reported += discard_count;
        if (discard_cause_egress == ingress_reset) begin
          fail($sformatf("discard cause egress %0d", discard_cause_egress));
        end
      end
      if (since_feed >= 0) since_feed++;
      if (window > 0) window--;

      if (!bme && window == 0) break;
      if (bme && since_feed > offset + 1 && !head_valid && arrival_count == retire_count &&
          builder_idle && !tx_valid && fed == writes_per_trial && !rcpl_valid &&
          returns_left == 0) begin
        break;
      end
    end

    // Writes whose start beat had not been on offer. Under an ingress reset a write counts
    // while its last piece has not started.
    for (int index = 0; index < writes_per_trial; index++) begin
      if (!writes[index].allocated || writes[index].bme_dropped) continue;
      if (writes[index].first_started) started_hits++;
      if (ingress_reset ? !writes[index].last_started : !writes[index].first_started) expected++;
    end
    if (bme) begin
      // Every write is sent whole or has the rest discarded and counted once
      expected = 0;
      for (int index = 0; index < writes_per_trial; index++) begin
        expected += writes[index].allocated && !writes[index].last_started;
        if (writes[index].bme_dropped && writes[index].last_started) begin
          fail($sformatf("write %0d discarded by Bus Master Enable after its last piece", index));
        end
      end
      if (bme_count != expected) begin
        fail($sformatf("offset %0d: %0d Bus Master Enable discards for %0d writes not sent",
                       offset, bme_count, expected));
      end
    end else if ($test$plusargs("trace")) begin
      $display("offset %0d: reported %0d expected %0d", offset, reported, expected);
    end
    if (!bme && reported != expected) begin
      fail($sformatf("offset %0d: %0d discards reported for %0d writes not started", offset,
                     reported, expected));
    end
    trials++;
    bme_count = 0;
    cfg_bme = 1'b1;

    // Drain before the next trial
    while (!(!head_valid && arrival_count == retire_count && builder_idle && !tx_valid &&
             !rcpl_valid)) begin
      step();
      alloc_valid  = 1'b0;
      pay_wr_valid = 1'b0;
      rec_wr_valid = 1'b0;
      tx_ready = 1'b1;
      if (rcpl_taken) rcpl_valid = 1'b0;
      #1;
      rcpl_taken = rcpl_valid && rcpl_ready;
    end
    repeat (8) step();
  endtask

  initial begin
    // Fixed fields of the records and the returned completions
    rec_wr_kind = `IPN_PREC_FORWARD;
    rec_wr_first_be = 4'hF;
    rec_wr_last_be = 4'hF;
    rcpl_status = `IPN_CPL_SC;
    rcpl_byte_count = 12'd256;
    rcpl_requester_id = 16'h0100;
    rcpl_tag = 10'd5;
    rcpl_length = 7'd64;
    rcpl_data_credits = 5'd16;
    infinite = '1;
    cfg_bus = 8'd3;

    void'($value$plusargs("writes=%d", writes_per_trial));
    void'($value$plusargs("write_dws=%d", write_dws));
    void'($value$plusargs("returns=%d", returns_per_trial));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("mps=%d", mps_code));
    void'($value$plusargs("last_offset=%d", last_offset));
    ingress_reset = $test$plusargs("ingress");
    bme_trials = $test$plusargs("bme");
    cfg_mps = 3'(mps_code);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) step();

    for (int offset = 0; offset <= last_offset; offset++) begin
      run_trial(offset, 1'b0);
      if (bme_trials) run_trial(offset, 1'b1);
    end

    $display("trials %0d, writes in the builder at the reset %0d, start beats stalled %0d",
             trials, slot_hits, offer_hits);
    $display("writes started before the reset %0d, completions sent %0d", started_hits,
             cpl_sops);
    if (slot_hits == 0) fail("no reset caught a write in the builder");
    if (cpl_sops == 0) fail("no returned completion was sent");
    if (started_hits == 0) fail("no write started before a reset");
    if (ready_percent < 100 && offer_hits == 0) fail("no reset met a stalled start beat");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("discard test failed");
    end
    $finish;
  end

endmodule
