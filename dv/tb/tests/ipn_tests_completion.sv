// Completions, their checks and timeouts
class ipn_tests_completion extends ipn_env;

  // What ends the read in the read_prefix tests
  localparam int END_UR = 0;
  localparam int END_POISONED = 1;
  localparam int END_CA = 2;
  localparam int END_TIMEOUT = 3;
  localparam int END_CONTAIN = 4;
  localparam int END_BUS_MASTER = 5;
  localparam int END_RESET = 6;
  localparam int END_PARTIAL = 7;

  static function bit owns(string name);
    return name inside {"read_completer", "read_timeout_tie", "read_tag_reuse", "dr8", "dr11",
                        "dr12", "model_orphan_retire", "model_rcb_64",
                        "model_tag_reuse_no_quarantine",
                        "timeout_tie_last_cpl", "reuse_after_timeout", "rf19",
                        "read_prefix_ur", "read_prefix_poisoned", "read_prefix_ca",
                        "read_prefix_timeout", "read_prefix_contain",
                        "read_prefix_bus_master", "read_prefix_reset", "read_prefix_partial"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "read_completer": test_read_completer();
      "read_timeout_tie": test_read_timeout_tie();
      "read_tag_reuse": test_read_tag_reuse();
      "dr8": test_dr8();
      "dr11": test_dr11();
      "dr12": test_dr12();
      "model_orphan_retire": test_model_orphan_retire();
      "model_rcb_64": test_model_rcb_64();
      "model_tag_reuse_no_quarantine": test_model_tag_reuse();
      "timeout_tie_last_cpl": test_timeout_tie_last_cpl();
      "reuse_after_timeout": test_reuse_after_timeout();
      "rf19": test_rf19();
      "read_prefix_ur": test_read_prefix(END_UR);
      "read_prefix_poisoned": test_read_prefix(END_POISONED);
      "read_prefix_ca": test_read_prefix(END_CA);
      "read_prefix_timeout": test_read_prefix(END_TIMEOUT);
      "read_prefix_contain": test_read_prefix(END_CONTAIN);
      "read_prefix_bus_master": test_read_prefix(END_BUS_MASTER);
      "read_prefix_reset": test_read_prefix(END_RESET);
      "read_prefix_partial": test_read_prefix(END_PARTIAL);
      default: super.run_test(name);
    endcase
  endtask

  // Completers that poison, refuse, forget, answer late, twice, for others or too much
  task automatic test_read_completer();
    bring_up(layout);
    set_timeout(50, 10);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      memory[p].stale_delay = 2500;
      sink[p].ready_percent = 60;
    end
    for (int phase = 0; phase < 9; phase++) begin
      for (int p = 0; p < 2; p++) begin
        memory[p].poison_percent = phase == 0 || phase == 8 ? 30 : 0;
        memory[p].ur_percent = phase == 1 || phase == 8 ? 25 : 0;
        memory[p].ca_percent = phase == 1 || phase == 8 ? 15 : 0;
        memory[p].silent_percent = phase == 2 || phase == 8 ? 15 : 0;
        memory[p].stale_percent = phase == 3 || phase == 8 ? 15 : 0;
        memory[p].duplicate_percent = phase == 4 || phase == 8 ? 25 : 0;
        memory[p].foreign_percent = phase == 5 || phase == 8 ? 25 : 0;
        memory[p].overrun_percent = phase == 6 || phase == 8 ? 25 : 0;
        memory[p].split_mode = phase % 4;
      end
      reads_both(40, 128, 32);
      wait_all_idle();
      wait_reads(20000);
      cycles(3000);
    end
    min_tx = 2 * 9 * 40;
    min_err = 50;
  endtask

  // The last completion of a piece in the cycle its timeout fires: answers swept across it
  task automatic test_read_timeout_tie();
    int failed_before;
    bring_up(layout);
    set_timeout(50, 1);
    for (int p = 0; p < 2; p++) rx[p].paced = 0;
    for (int delay = 30; delay <= 70; delay++)
      for (int p = 0; p < 2; p++) begin
        memory[1-p].fixed_delay = delay;
        memory[1-p].gap_max = 0;
        memory[1-p].split_mode = 3;
        failed_before = int'(monitor.ports[p].reader_failed);
        read(p, 64'h100 * delay, 1 + delay % 4, 4'hF, 4'hF, 1);
        while (reads_open(p) != 0) @(negedge mgmt.clk);
        wait_reads(2000);
        cycles(100);
        if (verbose)
          $display("TIE %s delay %0d: %s", port_name(p), delay,
                   monitor.ports[p].reader_failed != failed_before ? "timed out" : "completed");
      end
    $display("TIE reads ended by the timeout: host %0d, secure %0d of %0d each",
             monitor.ports[0].reader_failed, monitor.ports[1].reader_failed, 41);
    min_tx = 2 * 41 * 2;
  endtask

  // Completions reusing tags freed by timeout, with reads issued through the quarantine
  task automatic test_read_tag_reuse();
    bring_up(layout);
    set_timeout(50, 20);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      memory[p].stale_every = 4;
      memory[p].stale_phase = 1;
      memory[p].stale_delay = 2400;
    end
    for (int round = 0; round < 3; round++) begin
      reads_both(200, 48, 120);
      wait_all_idle();
      wait_reads(20000);
      cycles(3000);
    end
    min_tx = 2 * 600;
    min_err = 20;
  endtask

  // DR8: back-to-back one-beat completions at unaligned addresses at full rate
  task automatic test_dr8();
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      rx[p].paced = 0;
      memory[p].split_mode = 3;
      memory[p].fixed_delay = 0;
      memory[p].gap_max = 0;
      memory[p].interleave = 0;
      set_mrrs(p, 0);
    end
    fork
      for (int i = 0; i < 400; i++) read(0, 64'(128 * i + 4 * (1 + i % 15)), 13 - i % 3, 4'hF, 4'hF, 128);
      for (int i = 0; i < 400; i++) read(1, 64'(128 * i + 4 * (1 + i % 15)), 13 - i % 3, 4'hF, 4'hF, 128);
    join
    min_tx = 2 * 800;
  endtask

  // DR11: memories split at 64 bytes, returns must end at 128-byte boundaries or the end
  task automatic test_dr11();
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      memory[p].split_mode = 0;
      memory[p].gap_max = 60;
      set_mrrs(p, 2);
    end
    reads_both(120, 512, 64);
    min_tx = 2 * 240;
  endtask

  // DR12: 16-piece reads answered UR on their first piece
  task automatic test_dr12();
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      memory[p].ur_align = 2048;
      memory[p].delay_max = 200;
    end
    fork
      for (int i = 0; i < 40; i++) read(0, 64'(2048 * i), 512, 4'hF, 4'hF, 8);
      for (int i = 0; i < 40; i++) read(1, 64'(2048 * i), 512, 4'hF, 4'hF, 8);
    join
    wait_all_idle();
    wait_reads(20000);
    for (int p = 0; p < 2; p++)
      if (monitor.ports[p].reader_failed != 40)
        tb_fail($sformatf("%s requester got %0d failed reads, expected 40 UR", port_name(p),
                          monitor.ports[p].reader_failed));
    min_tx = 2 * 40 * 2;
  endtask

  // Case model_orphan_retire: UR on the first piece, a good second piece, a commit between
  task automatic test_model_orphan_retire();
    int status;
    bring_up(layout);
    set_mrrs(0, 0);
    memory[0].ur_align = 256;
    memory[0].delay_min = 100;
    memory[0].delay_max = 200;
    for (int round = 0; round < 8; round++) begin
      send(1, window_write(1));
      read(1, 64'h10000 + 64'(256 * round), 64, 4'hF, 4'hF);
      cycles(30);
      program_window(1);
      commit(status);
      wait_all_idle();
      wait_reads(5000);
    end
    if (monitor.ports[1].reader_failed != 8)
      tb_fail($sformatf("secure requester got %0d failed reads, expected 8 UR",
                        monitor.ports[1].reader_failed));
    min_tx = 8 * 4;
  endtask

  // Case model_rcb_64: 128 bytes answered in two 64-byte completions, the second late
  task automatic test_model_rcb_64();
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      memory[p].split_mode = 0;
      memory[p].gap_max = 0;
      memory[p].interleave = 0;
    end
    for (int i = 0; i < 16; i++) begin
      int p = i % 2;
      memory[1-p].fixed_delay = 5;
      memory[1-p].gap_max = 80 + i;
      read(p, 64'h8000 + 64'(128 * i), 32, 4'hF, 4'hF, 1);
      while (reads_open(p) != 0) @(negedge mgmt.clk);
    end
    min_tx = 16 * 2;
  endtask

  // Case model_tag_reuse_no_quarantine: a late completion on a tag freed by timeout
  task automatic test_model_tag_reuse();
    bring_up(layout);
    set_timeout(50, 20);
    for (int round = 0; round < 4; round++) begin
      int p = round % 2;
      set_mrrs(1 - p, 0);
      memory[1-p].stale_every = 2;
      memory[1-p].stale_phase = (memory[1-p].pieces + 1) % 2;
      memory[1-p].stale_delay = 2400;
      read(p, 64'h6040, 48, 4'hF, 4'hF);
      cycles(200);
      memory[1-p].stale_every = 0;
      while (reads_open(p) != 0) @(negedge mgmt.clk);
      read(p, 64'h6040, 16, 4'hF, 4'hF);
      for (int i = 0; i < 60; i++) read(p, 64'h7000 + 64'(64 * i), 1, 4'hF, 4'h0);
      wait_all_idle();
      wait_reads(20000);
      cycles(3000);
    end
    min_tx = 4 * 62;
    min_err = 4;
  endtask

  // The last of two completions of a piece swept in single cycles across the piece's timeout.
  // A completion that meets the expiry in its cycle wins, so the read that showed the case
  // must end with its data. Every read's outcome must be one the model allows. At 2 cycles per
  // microsecond the timeout is 98 to 100 cycles, and the first completion comes long before the
  // 64 cycles ahead of it in which the model lets the timeout take a completion's place.
  task automatic test_timeout_tie_last_cpl();
    int reads = 0;
    bring_up(layout);
    set_timeout(50, 2);
    answer_pieces_self(1);
    for (int delay = 80; delay <= 124; delay++)
      for (int p = 0; p < 2; p++) begin
        int y = 1 - p;
        int errors = ipn_model_error_count();
        int unsigned ties = ipn_cov_pkg::timeout_tie_last_cpl;
        longint failed = monitor.ports[p].reader_failed;
        longint issued;
        bit [127:0] header;
        read(p, 64'h1000 + 64'h100 * delay, 32, 4'hF, 4'hF, 1);
        next_piece(y, header, issued);
        cycles(4);
        send(y, piece_cpl(y, header, 0, 16));
        while (tb_cycle < issued + delay) @(negedge mgmt.clk);
        send(y, piece_cpl(y, header, 16, 16));
        wait_read_done(p);
        wait_reads(2000);
        cycles(100);
        reads++;
        if (ipn_model_error_count() != errors)
          tb_fail($sformatf("%s read answered %0d cycles after issue: outcome not the model's",
                            port_name(p), delay));
        if (ipn_cov_pkg::timeout_tie_last_cpl != ties && monitor.ports[p].reader_failed != failed)
          tb_fail($sformatf("%s read answered %0d cycles after issue met its timeout and failed",
                            port_name(p), delay));
        if (verbose)
          $display("TIE %s delay %0d: %s%s", port_name(p), delay,
                   monitor.ports[p].reader_failed != failed ? "timed out" : "completed",
                   ipn_cov_pkg::timeout_tie_last_cpl != ties ? ", tie" : "");
      end
    if (ipn_cov_pkg::timeout_tie_last_cpl == 0)
      tb_fail("no last completion met its piece's timeout (timeout_tie_last_cpl is 0)");
    $display("COVER timeout_tie_last_cpl %0d", ipn_cov_pkg::timeout_tie_last_cpl);
    min_tx = 2 * reads;
  endtask

  // A piece times out and its tag comes back from quarantine to a new piece. A completion of
  // the old piece then arrives first and is unexpected, and the new piece's own completion is
  // taken. The old piece asks 8 bytes at offset 8 and the new ones 4 bytes at offset 0, so the
  // stale completion cannot pass for the new one.
  task automatic test_reuse_after_timeout();
    bring_up(layout);
    set_timeout(50, 2);
    answer_pieces_self(1);
    // Which free tag a piece takes is not specified, so the test waits for the timed-out
    // tag to come back among the 32 tags that a clear Extended Tag Field Enable allows.
    for (int port = 0; port < 2; port++) begin
      cfg_ext_tag_en[port] = 0;
      drive_cfg(port);
    end
    cycles(4);
    for (int round = 0; round < 4; round++) begin
      int p = round % 2;
      int y = 1 - p;
      int unsigned stale = ipn_cov_pkg::reuse_after_timeout_stale_cpl;
      int unsigned first = ipn_cov_pkg::reuse_after_timeout_first_cpl;
      longint failed;
      longint issued;
      bit [127:0] old_piece;
      bit [127:0] header;
      bit found = 0;
      read(p, 64'h2008 + 64'h100 * round, 2, 4'hF, 4'hF);
      next_piece(y, old_piece, issued);
      wait_read_done(p);
      failed = monitor.ports[p].reader_failed;
      for (int tries = 0; tries < 700 && !found; tries++) begin
        read(p, 64'h3000 + 64'(64 * (tries % 32)), 1, 4'hF, 4'h0);
        next_piece(y, header, issued);
        if (header[47:40] == old_piece[47:40]) begin
          found = 1;
        end else begin
          send(y, piece_cpl(y, header, 0, 1));
          wait_read_done(p);
        end
      end
      if (!found) begin
        tb_fail($sformatf("round %0d: tag %0d never came back from quarantine", round,
                          old_piece[47:40]));
        continue;
      end
      send(y, piece_cpl(y, old_piece, 0, 2));
      cycles(20);
      send(y, piece_cpl(y, header, 0, 1));
      wait_read_done(p);
      if (monitor.ports[p].reader_failed != failed)
        tb_fail($sformatf("round %0d: the read on the reused tag failed", round));
      if (ipn_cov_pkg::reuse_after_timeout_stale_cpl == stale)
        tb_fail($sformatf("round %0d: reuse_after_timeout_stale_cpl not hit", round));
      if (ipn_cov_pkg::reuse_after_timeout_first_cpl == first)
        tb_fail($sformatf("round %0d: reuse_after_timeout_first_cpl not hit", round));
      cycles(50);
    end
    min_tx = 4 * 2;
    $display("COVER reuse_after_timeout_stale_cpl %0d",
             ipn_cov_pkg::reuse_after_timeout_stale_cpl);
    $display("COVER reuse_after_timeout_first_cpl %0d",
             ipn_cov_pkg::reuse_after_timeout_first_cpl);
    min_err = 4 * 2;
  endtask

  // RF19: containment with a read open, a completion of the read's piece that fails its commit
  // (one DW beyond its Length, so malformed), and the exit from containment, swept in single
  // cycles around each other and just before the piece's timeout. The model accepts a timeout
  // that may have come before containment landed, so a trial in which the flush and the
  // timeout met is judged here too: the read gets exactly one completion and the completer
  // port no Completion Timeout. The case must have been reached at least once. +lead=N runs
  // the trials of one lead alone.
  task automatic test_rf19();
    int x = sender;
    int y = 1 - sender;
    int trials = 0;
    bit stop = 0;
    int only_lead = -1;
    watchdog_cycles = 3000000;
    bring_up(layout);
    set_timeout(50, 1);
    axil.write_reg(REG_CONTAIN_MASK, 1 << 20);
    answer_pieces_self(1);
    void'($value$plusargs("lead=%d", only_lead));
    for (int lead = 38; lead <= 46 && !stop; lead += 2)
      for (int skew = 0; skew <= 4 && !stop; skew++)
        for (int leave = 5; leave <= 9 && !stop; leave++) begin
          longint issued;
          longint at;
          bit [127:0] header;
          ipn_tlp bad;
          int errors = ipn_model_error_count();
          int unsigned hits = ipn_cov_pkg::deferred_flush_expiry;
          longint done = monitor.ports[x].reader_done;
          int timeouts;
          int timeouts_after;
          if (only_lead >= 0 && lead != only_lead) continue;
          read_counter(y, CNT_CPL_TIMEOUT, timeouts);
          read(x, 64'h6000 + 64'h80 * (trials % 16), 32, 4'hF, 4'hF, 1);
          next_piece(y, header, issued);
          at = issued + lead;
          while (tb_cycle < at) @(negedge mgmt.clk);
          fork
            send(x, mem_read(x, bar2_base[x] + (64'd1 << win_exp[x]), 1, 4'hF, 4'h0));
            begin
              if (skew > 0) cycles(skew);
              bad = piece_cpl(y, header, 0, 32);
              bad.extra_dws = 1;
              send(y, bad);
            end
            begin
              cycles(leave);
              leave_containment();
            end
          join
          wait_read_done(x);
          wait_all_idle();
          cycles(150);
          leave_containment();
          cycles(20);
          read_counter(y, CNT_CPL_TIMEOUT, timeouts_after);
          trials++;
          if (monitor.ports[x].reader_done - done != 1)
            tb_fail($sformatf("lead %0d skew %0d leave %0d: %0d completions ended the read", lead,
                              skew, leave, monitor.ports[x].reader_done - done));
          if (ipn_cov_pkg::deferred_flush_expiry != hits && timeouts_after != timeouts)
            tb_fail($sformatf("lead %0d skew %0d leave %0d: the flushed piece timed out as well",
                              lead, skew, leave));
          if (ipn_model_error_count() != errors) begin
            tb_fail($sformatf("lead %0d skew %0d leave %0d: outcome not the model's", lead, skew,
                              leave));
            stop = 1;
          end
        end
    if (ipn_cov_pkg::deferred_flush_expiry == 0)
      tb_fail($sformatf("%0d trials, none flushed a piece as it expired (deferred_flush_expiry)",
                        trials));
    $display("COVER deferred_flush_expiry %0d", ipn_cov_pkg::deferred_flush_expiry);
    min_tx = trials;
  endtask

  // A completion without data for a whole piece, with the given status
  function automatic ipn_tlp piece_status(int y, bit [127:0] header, int status);
    bit [31:0] dw0 = header[31:0];
    bit [31:0] dw1 = header[63:32];
    bit [63:0] addr = dw0[29] ? {header[95:64], header[127:98], 2'b00} :
                                {32'h0, header[95:66], 2'b00};
    int length = dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
    return memory[y].completion(dw1[31:16], header_tag(dw0, dw1), status, 4 * length,
                                int'(addr[6:0]), addr, 0, dw0[22:20], {dw0[18], dw0[13:12]});
  endfunction

  function automatic string cpl_text(bit [95:0] header);
    bit [31:0] dw0 = header[31:0];
    bit [31:0] dw1 = header[63:32];
    bit [31:0] dw2 = header[95:64];
    int bytes = dw0[30] ? 4 * (dw0[9:0] == 0 ? 1024 : int'(dw0[9:0])) : 0;
    return $sformatf("[tag %03h status %0d, %0d bytes, byte count %0d, lower address %02h]",
                     header_tag(dw0, dw2), dw1[15:13], bytes, dw1[11:0], dw2[6:0]);
  endfunction

  // H reads one DW (A, tag 00Bh) and then B (tag 00Fh), which S's MRRS of 128 bytes cuts in
  // 128-byte pieces. B ends while data of a piece ahead of the end is still to come, and that
  // data comes 100 cycles later, then A's 100 cycles after that. B's outcome waits behind A's,
  // so the late data is in by the time B's outcome is built. H must see A's outcome, then the
  // data of B that had arrived in order when B ended, then one completion without data.
  task automatic test_read_prefix(int cause);
    int x = PORT_HOST;
    int y = PORT_SECURE;
    int pieces = cause == END_PARTIAL ? 3 : 2;
    int prefix = cause == END_PARTIAL || cause == END_TIMEOUT ? 128 : 0;
    int status = cause == END_UR || cause == END_POISONED || cause == END_PARTIAL ? 1 : 4;
    bit a_ends = cause == END_CONTAIN || cause == END_RESET;
    bit quiet = !a_ends && cause != END_TIMEOUT;
    bit [63:0] offset_a = 64'h4000;
    bit [63:0] offset_b = 64'h5000;
    bit [127:0] piece_a;
    bit [127:0] piece_b[3];
    bit [127:0] late;
    longint issued;
    int poisoned_before;
    int poisoned_after;
    int unexpected_before;
    int unexpected_after;
    longint errors_before;
    int waited;
    ipn_tlp tlp;
    audit_record_t records[$];
    string seen = "";
    int a_index = -1;
    int a_count = 0;
    int b_first = -1;
    int b_count = 0;
    int b_data = 0;
    bit [95:0] b_status;
    int b_status_count = 0;
    bit b_in_order = 1;

    // Two non-posted credits at S, so that B's second piece waits on offer
    if (cause == END_BUS_MASTER) begin
      sink[y].advertised[CRED_NPH] = 2;
      sink[y].withhold[CLASS_NP] = 1;
    end
    bring_up(layout);
    if (cause == END_TIMEOUT) set_timeout(50, 2);
    set_mrrs(y, 0);
    cycles(20);
    audit_flush();
    read_counter(y, CNT_POISONED, poisoned_before);
    read_counter(y, CNT_UNEXPECTED_CPL, unexpected_before);
    errors_before = monitor.ports[y].err_reqs;
    answer_pieces_self(1);
    monitor.ports[x].log_tx = 1;
    monitor.ports[x].tx_log_header.delete();

    // A, then B in the next cycle
    tlp = reader_read(x, offset_a, 1, 4'hF, 4'h0);
    tlp.tag = 10'h00B;
    send(x, tlp);
    tlp = reader_read(x, offset_b, 32 * pieces, 4'hF, 4'hF);
    tlp.tag = 10'h00F;
    send(x, tlp);
    reads_sent[x] += 2;

    next_piece(y, piece_a, issued);
    for (int i = 0; i < (cause == END_BUS_MASTER ? 1 : pieces); i++)
      next_piece(y, piece_b[i], issued);
    if (piece_a[9:0] != 1 || piece_b[0][9:0] != 32)
      tb_fail($sformatf("pieces of %0d and %0d DWs, expected 1 and 32", piece_a[9:0],
                        piece_b[0][9:0]));

    // The end of B
    case (cause)
      END_TIMEOUT: begin
        // H's TX is held so that B's outcome is still in the bridge when the late data comes
        sink[x].ready_percent = 0;
        send(y, piece_cpl(y, piece_a, 0, 1));
        send(y, piece_cpl(y, piece_b[0], 0, 32));
        waited = 0;
        while (monitor.ports[y].err_types[14] == 0 && waited < 3000) begin
          @(negedge mgmt.clk);
          waited++;
        end
        if (monitor.ports[y].err_types[14] == 0) tb_fail("B's second piece never timed out");
      end
      END_CONTAIN: begin
        tlp = mem_write(x, bar2_base[x] + 64'h100, 4, 4'hF, 4'hF);
        tlp.extra_dws = 2;
        send(x, tlp);
      end
      END_BUS_MASTER: begin
        cfg_bme[y] = 0;
        drive_cfg(y);
      end
      END_RESET: port_reset(y, 2);
      default: begin
        if (cause == END_PARTIAL) begin
          send(y, piece_cpl(y, piece_b[0], 0, 32));
          cycles(20);
        end
        send(y, piece_status(y, piece_b[pieces-1], status));
      end
    endcase

    // Data for a piece ahead of the end, then A's
    late = cause == END_PARTIAL || cause == END_TIMEOUT ? piece_b[1] : piece_b[0];
    cycles(100);
    tlp = piece_cpl(y, late, 0, 32);
    if (cause == END_POISONED) tlp.ep = 1;
    send(y, tlp);
    if (cause == END_TIMEOUT) begin
      cycles(20);
      sink[x].ready_percent = 100;
    end else begin
      cycles(100);
      send(y, piece_cpl(y, piece_a, 0, 1));
    end
    wait_read_done(x);
    cycles(200);
    if (cause == END_CONTAIN) leave_containment();
    if (cause == END_BUS_MASTER) begin
      cfg_bme[y] = 1;
      drive_cfg(y);
    end

    // What H received
    foreach (monitor.ports[x].tx_log_header[i]) begin
      bit [95:0] header = monitor.ports[x].tx_log_header[i];
      bit [9:0] tag = header_tag(header[31:0], header[95:64]);
      if (header[28:24] != 5'b01010 || header[95:80] != 16'(reader_rid(x))) continue;
      seen = {seen, " ", cpl_text(header)};
      if (tag == 10'h00B) begin
        a_count++;
        if (a_index < 0) a_index = i;
        if (a_ends ? header[30] || header[47:45] != 4 : !header[30] || header[47:45] != 0)
          tb_fail($sformatf("A's outcome %s, expected %s", cpl_text(header),
                            a_ends ? "CA without data" : "its one DW"));
      end else if (tag == 10'h00F) begin
        if (b_first < 0) b_first = i;
        b_count++;
        if (b_status_count != 0) b_in_order = 0;
        if (header[30]) b_data += 4 * int'(header[9:0]);
        else begin
          b_status = header;
          b_status_count++;
        end
      end
    end
    $display("PREFIX H received:%s", seen);
    if (a_count != 1) tb_fail($sformatf("%0d completions for A, expected one", a_count));
    if (b_first >= 0 && a_index > b_first) tb_fail("B's outcome left ahead of A's");
    if (b_data != prefix)
      tb_fail($sformatf("B returned %0d bytes of data, expected the %0d that had arrived in order when it ended",
                        b_data, prefix));
    if (b_status_count != 1 || !b_in_order)
      tb_fail($sformatf("B got %0d completions without data%s, expected exactly one, last",
                        b_status_count, b_in_order ? "" : " and data after one"));
    else if (b_status[47:45] != 3'(status) || int'(b_status[43:32]) != 32 * 4 * pieces - prefix ||
             b_status[70:64] != 7'(offset_b + 64'(prefix)))
      tb_fail($sformatf("B's completion without data %s, expected status %0d, byte count %0d, lower address %02h",
                        cpl_text(b_status), status, 32 * 4 * pieces - prefix,
                        7'(offset_b + 64'(prefix))));

    // The late data of an orphan leaves no trace
    audit_collect(records, "read_prefix");
    read_counter(y, CNT_POISONED, poisoned_after);
    read_counter(y, CNT_UNEXPECTED_CPL, unexpected_after);
    if (quiet) begin
      if (poisoned_after != poisoned_before)
        tb_fail($sformatf("S's POISONED went from %0d to %0d", poisoned_before, poisoned_after));
      if (unexpected_after != unexpected_before)
        tb_fail($sformatf("S's UNEXPECTED_CPL went from %0d to %0d", unexpected_before,
                          unexpected_after));
      if (monitor.ports[y].err_reqs != errors_before)
        tb_fail($sformatf("%0d error requests on S, of which %0d Poisoned TLP, expected none",
                          monitor.ports[y].err_reqs - errors_before,
                          monitor.ports[y].err_types[12]));
      foreach (records[i])
        tb_fail($sformatf("audit record of reason %0d, error type %0d, expected none",
                          records[i].word[4][3:0], records[i].word[4][8:4]));
    end
    answer_pieces_self(0);
    min_tx = 2;
  endtask
endclass
