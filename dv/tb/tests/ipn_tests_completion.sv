// Completions, their checks and timeouts
class ipn_tests_completion extends ipn_env;

  static function bit owns(string name);
    return name inside {"read_completer", "read_timeout_tie", "read_tag_reuse", "dr8", "dr11",
                        "dr12", "model_orphan_retire", "model_rcb_64",
                        "model_tag_reuse_no_quarantine"};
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
endclass
