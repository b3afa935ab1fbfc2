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

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ingress_rst_n = 1'b1;
  logic egress_rst_n = 1'b1;
  wire  logic_rst_n = rst_n & egress_rst_n;

  always #2 clk = ~clk;

  // Queue inputs from the ingress side
  logic                            alloc_valid = 1'b0;
  logic [     `IPN_MAX_ROWS_W-1:0] alloc_rows = '0;
  logic [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits = '0;
  wire                             alloc_ok;
  wire  [          `IPN_SEQ_W-1:0] alloc_seq;
  wire  [       `IPN_PQ_ROW_W-1:0] alloc_row;
  wire  [          `IPN_SEQ_W-1:0] arrival_count;
  logic                            pay_wr_valid = 1'b0;
  logic [       `IPN_PQ_ROW_W-1:0] pay_wr_row = '0;
  logic [         `IPN_DATA_W-1:0] pay_wr_data = '0;
  logic                            rec_wr_valid = 1'b0;
  logic [          `IPN_SEQ_W-1:0] rec_wr_seq = '0;
  logic [         `IPN_ADDR_W-1:0] rec_wr_addr = '0;
  logic [          `IPN_LEN_W-1:0] rec_wr_length = '0;

  // Queue to egress
  wire                             head_valid;
  wire  [          `IPN_SEQ_W-1:0] head_seq;
  wire  [         `IPN_ADDR_W-1:0] head_addr;
  wire  [          `IPN_LEN_W-1:0] head_length;
  wire  [           `IPN_BE_W-1:0] head_first_be;
  wire  [           `IPN_BE_W-1:0] head_last_be;
  wire  [           `IPN_TC_W-1:0] head_tc;
  wire  [         `IPN_ATTR_W-1:0] head_attr;
  wire  [       `IPN_PQ_ROW_W-1:0] head_row;
  wire                             head_retire;
  wire                             head_discard;
  wire                             head_started;
  wire                             flush;
  wire                             pay_rd_en;
  wire  [       `IPN_PQ_ROW_W-1:0] pay_rd_row;
  wire  [         `IPN_DATA_W-1:0] pay_rd_data;
  wire  [          `IPN_SEQ_W-1:0] retire_count;
  wire                             release_valid;
  wire                             release_retired;
  wire  [      `IPN_REL_HDR_W-1:0] retired_ph;
  wire  [     `IPN_REL_DATA_W-1:0] retired_pd;
  wire  [      `IPN_REL_HDR_W-1:0] quiet_ph;
  wire  [     `IPN_REL_DATA_W-1:0] quiet_pd;
  wire                             discard_valid;
  wire  [                     6:0] discard_count;
  wire                             discard_cause_egress;
  wire                             doorbell_valid;
  wire  [      `IPN_DOORBELLS-1:0] doorbell_bits;
  wire                             send_empty;

  // Returned completions
  logic                            rcpl_valid = 1'b0;
  wire                             rcpl_ready;
  logic [     `IPN_CBUF_ROW_W-1:0] rcpl_row = '0;
  wire                             rcpl_sent;
  wire                             cbuf_rd_en;
  wire  [     `IPN_CBUF_ROW_W-1:0] cbuf_rd_row;
  logic [         `IPN_DATA_W-1:0] cbuf_rd_data = '0;

  // Unused sources
  wire                             cpl_ready;
  wire                             piece_ready;
  wire                             msix_ready;

  logic [          `IPN_MPS_W-1:0] cfg_mps = '0;
  logic                            cfg_bme = 1'b1;

  // Arbiter to builder
  wire                             cmd_valid;
  wire                             cmd_ready;
  wire                             cmd_posted;
  wire  [          `IPN_HDR_W-1:0] cmd_header;
  wire                             cmd_header_4dw;
  wire  [                     6:0] cmd_length;
  wire  [                    11:0] cmd_src_dw;
  wire  [                    63:0] cmd_data;
  wire                             cmd_last_piece;
  wire  [                     4:0] cmd_data_credits;
  wire                             cmd_return;
  wire                             cmd_poison;
  wire  [     `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row;
  wire  [      `IPN_DW_LANE_W-1:0] cmd_cbuf_dw;
  wire                             discard_req;
  wire                             builder_idle;
  wire                             posted_idle;
  wire                             refund_valid;
  wire  [                     1:0] refund_ph;
  wire  [                     5:0] refund_pd;

  // TX stream
  wire  [         `IPN_DATA_W-1:0] tx_data;
  wire                             tx_valid;
  logic                            tx_ready = 1'b0;
  wire                             tx_sop;
  wire                             tx_eop;
  wire  [           `IPN_BV_W-1:0] tx_byte_valid;
  wire                             tx_poison;
  wire                             bme_discard;

  ipn_posted_queue u_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ingress_rst_n       (ingress_rst_n),
      .egress_rst_n        (egress_rst_n),
      .alloc_valid         (alloc_valid),
      .alloc_sender        (1'b1),
      .alloc_rows          (alloc_rows),
      .alloc_data_credits  (alloc_data_credits),
      .alloc_ok            (alloc_ok),
      .alloc_seq           (alloc_seq),
      .alloc_row           (alloc_row),
      .arrival_count       (arrival_count),
      .pay_wr_valid        (pay_wr_valid),
      .pay_wr_row          (pay_wr_row),
      .pay_wr_data         (pay_wr_data),
      .rec_wr_valid        (rec_wr_valid),
      .rec_wr_seq          (rec_wr_seq),
      .rec_wr_kind         (`IPN_PREC_FORWARD),
      .rec_wr_addr         (rec_wr_addr),
      .rec_wr_length       (rec_wr_length),
      .rec_wr_first_be     (4'hF),
      .rec_wr_last_be      (4'hF),
      .rec_wr_tc           (3'd0),
      .rec_wr_attr         (3'd0),
      .rec_wr_offset       ({(`IPN_BAR0_OFFSET_W - 2) {1'b0}}),
      .head_valid          (head_valid),
      .head_seq            (head_seq),
      .head_addr           (head_addr),
      .head_length         (head_length),
      .head_first_be       (head_first_be),
      .head_last_be        (head_last_be),
      .head_tc             (head_tc),
      .head_attr           (head_attr),
      .head_row            (head_row),
      .head_retire         (head_retire),
      .head_discard        (head_discard),
      .head_started        (head_started),
      .flush               (flush),
      .pay_rd_en           (pay_rd_en),
      .pay_rd_row          (pay_rd_row),
      .pay_rd_data         (pay_rd_data),
      .retire_count        (retire_count),
      .release_valid       (release_valid),
      .release_retired     (release_retired),
      .retired_ph          (retired_ph),
      .retired_pd          (retired_pd),
      .quiet_ph            (quiet_ph),
      .quiet_pd            (quiet_pd),
      .discard_valid       (discard_valid),
      .discard_count       (discard_count),
      .discard_cause_egress(discard_cause_egress),
      .doorbell_valid      (doorbell_valid),
      .doorbell_bits       (doorbell_bits),
      .send_empty          (send_empty)
  );

  ipn_tx_arbiter u_arbiter (
      .clk               (clk),
      .rst_n             (logic_rst_n),
      .head_valid        (head_valid),
      .head_addr         (head_addr),
      .head_length       (head_length),
      .head_first_be     (head_first_be),
      .head_last_be      (head_last_be),
      .head_tc           (head_tc),
      .head_attr         (head_attr),
      .head_row          (head_row),
      .head_retire       (head_retire),
      .flush             (flush),
      .retire_count      (retire_count),
      .arrival_count     (arrival_count),
      .oneway_sender     (1'b0),
      .cpl_valid         (1'b0),
      .cpl_ready         (cpl_ready),
      .cpl_status        (3'd0),
      .cpl_byte_count    (12'd0),
      .cpl_lower_addr    (7'd0),
      .cpl_requester_id  (16'd0),
      .cpl_tag           (10'd0),
      .cpl_tc            (3'd0),
      .cpl_attr          (3'd0),
      .cpl_length        (2'd0),
      .cpl_data          (64'd0),
      .cpl_locked        (1'b0),
      .cpl_stamp_en      (1'b0),
      .cpl_stamp         (8'd0),
      .piece_valid       (1'b0),
      .piece_ready       (piece_ready),
      .piece_addr        (64'd0),
      .piece_length      (10'd0),
      .piece_first_be    (4'd0),
      .piece_last_be     (4'd0),
      .piece_tag         (8'd0),
      .piece_tc          (3'd0),
      .piece_attr        (3'd0),
      .rcpl_valid        (rcpl_valid),
      .rcpl_ready        (rcpl_ready),
      .rcpl_status       (`IPN_CPL_SC),
      .rcpl_byte_count   (12'd256),
      .rcpl_lower_addr   (7'd0),
      .rcpl_requester_id (16'h0100),
      .rcpl_tag          (10'd5),
      .rcpl_tc           (3'd0),
      .rcpl_attr         (3'd0),
      .rcpl_length       (7'd64),
      .rcpl_row          (rcpl_row),
      .rcpl_dw           (4'd0),
      .rcpl_poison       (1'b0),
      .rcpl_data_credits (5'd16),
      .msix_valid        (1'b0),
      .msix_ready        (msix_ready),
      .msix_addr         (64'd0),
      .msix_data         (32'd0),
      .partner_ph_limit  (12'd0),
      .partner_pd_limit  (16'd0),
      .partner_nph_limit (12'd0),
      .partner_npd_limit (16'd0),
      .partner_cplh_limit(12'd0),
      .partner_cpld_limit(16'd0),
      .partner_infinite  ({`IPN_CRED_CLASSES{1'b1}}),
      .cfg_bus           (8'd3),
      .cfg_device        (5'd0),
      .cfg_mps           (cfg_mps),
      .cfg_bus_master_en (cfg_bme),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd_posted        (cmd_posted),
      .cmd_header        (cmd_header),
      .cmd_header_4dw    (cmd_header_4dw),
      .cmd_length        (cmd_length),
      .cmd_src_dw        (cmd_src_dw),
      .cmd_data          (cmd_data),
      .cmd_last_piece    (cmd_last_piece),
      .cmd_data_credits  (cmd_data_credits),
      .cmd_return        (cmd_return),
      .cmd_poison        (cmd_poison),
      .cmd_cbuf_row      (cmd_cbuf_row),
      .cmd_cbuf_dw       (cmd_cbuf_dw),
      .discard_req       (discard_req),
      .builder_idle      (builder_idle),
      .refund_valid      (refund_valid),
      .refund_ph         (refund_ph),
      .refund_pd         (refund_pd)
  );

  ipn_tx_builder u_builder (
      .clk             (clk),
      .rst_n           (logic_rst_n),
      .flush           (flush),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_posted      (cmd_posted),
      .cmd_header      (cmd_header),
      .cmd_header_4dw  (cmd_header_4dw),
      .cmd_length      (cmd_length),
      .cmd_src_dw      (cmd_src_dw),
      .cmd_data        (cmd_data),
      .cmd_last_piece  (cmd_last_piece),
      .cmd_data_credits(cmd_data_credits),
      .cmd_return      (cmd_return),
      .cmd_poison      (cmd_poison),
      .cmd_cbuf_row    (cmd_cbuf_row),
      .cmd_cbuf_dw     (cmd_cbuf_dw),
      .discard_req     (discard_req),
      .idle            (builder_idle),
      .posted_idle     (posted_idle),
      .refund_valid    (refund_valid),
      .refund_ph       (refund_ph),
      .refund_pd       (refund_pd),
      .pay_rd_en       (pay_rd_en),
      .pay_rd_row      (pay_rd_row),
      .pay_rd_data     (pay_rd_data),
      .head_retire     (head_retire),
      .head_discard    (head_discard),
      .head_started    (head_started),
      .bme_discard     (bme_discard),
      .cbuf_rd_en      (cbuf_rd_en),
      .cbuf_rd_row     (cbuf_rd_row),
      .cbuf_rd_data    (cbuf_rd_data),
      .rcpl_sent       (rcpl_sent),
      .m_tx_data       (tx_data),
      .m_tx_valid      (tx_valid),
      .m_tx_ready      (tx_ready),
      .m_tx_sop        (tx_sop),
      .m_tx_eop        (tx_eop),
      .m_tx_byte_valid (tx_byte_valid),
      .m_tx_poison     (tx_poison)
  );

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
