// Commits under traffic
class ipn_tests_commit extends ipn_env;

  static function bit owns(string name);
    return name inside {"commit_remap", "commit_read_remap", "commit_mps", "commit_dr1",
                        "commit_lock", "commit_containment", "commit_shadow_race",
                        "commit_back_to_back", "commit_random", "model_commit_posted_hold",
                        "remap_half_completed", "mps_shrink_commit_queued"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "commit_remap": test_commit_remap();
      "commit_read_remap": test_commit_read_remap();
      "commit_mps": test_commit_mps();
      "commit_dr1": test_commit_dr1();
      "commit_lock": test_commit_lock();
      "commit_containment": test_commit_containment();
      "commit_shadow_race": test_commit_shadow_race();
      "commit_back_to_back": test_commit_back_to_back();
      "commit_random": test_commit_random();
      "model_commit_posted_hold": test_model_commit_posted_hold();
      "remap_half_completed": test_remap_half_completed();
      "mps_shrink_commit_queued": test_mps_shrink_commit_queued();
      default: super.run_test(name);
    endcase
  endtask

  // Window targets changed under posted traffic
  task automatic test_commit_remap();
    bring_up(layout);
    fork
      begin
        posted_stream(0, 1200);
      end
      begin
        posted_stream(1, 1200);
      end
      begin
        for (int i = 0; i < 16; i++) begin
          int side = $urandom_range(1);
          cycles($urandom_range(400, 20));
          win_target[side] ^= 64'(1) << $urandom_range(win_exp[side] + 2, win_exp[side]);
          if (i % 5 == 4) win_posted[side] = !win_posted[side];
          program_window(side);
          commit_expect(0);
        end
      end
    join
    // Every fifth commit toggles a side's posted policy, so the share of the 2400 writes
    // that are refused depends on how the commits fall against the traffic. Half of them
    // leaving is enough to show the remaps were exercised.
    min_tx = 1200;
    min_rx = 2400;
  endtask

  // A remap while reads through the window are half complete: the commit waits, the
  // remaining pieces and completions follow the old translation back to the requester
  task automatic test_commit_read_remap();
    int status;
    bring_up(layout);
    set_timeout(50000, 20);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 1);
      memory[p].delay_min = 100;
      memory[p].delay_max = 300;
      memory[p].gap_max = 100;
      memory[p].split_mode = 1;
    end
    for (int round = 0; round < 6; round++) begin
      int side = round % 2;
      for (int i = 0; i < 6; i++) read(side, 64'h4000 * i + 64'h1000 * round, 512, 4'hF, 4'hF);
      posted_stream(side, 20);
      cycles($urandom_range(300, 200));
      move_target(side);
      program_window(side);
      if (reads_open(side) == 0) tb_fail("no read left open at the remap");
      fork
        commit(status);
        begin
          cycles($urandom_range(200, 20));
          for (int i = 0; i < 4; i++) random_read(side, 256);
          posted_stream(side, 20);
        end
      join
      if (status[1]) tb_fail("remap refused");
      wait_all_idle();
      wait_reads(60000);
    end
    expect_no_failed_reads("remap");
    min_tx = 400;
  endtask

  // Egress MPS falls and rises during commits while long writes are queued behind a slow
  // TX stream, so that some writes are split on both sides of the change
  task automatic test_commit_mps();
    int status;
    bring_up(layout);

    // Completions stay within 128 bytes, so that none in flight is malformed by the change
    for (int p = 0; p < 2; p++) begin
      sink[p].ready_percent = 35;
      memory[p].split_mode = 2;
    end
    for (int round = 0; round < 8; round++) begin
      int side = round % 2;
      int egress = 1 - side;
      fork
        posted_stream(side, 60, 256);
        posted_stream(egress, 20, 128);
        begin
          random_read(side, 64);
          cycles($urandom_range(60, 10));
          move_target(side);
          program_window(side);
          commit_start();
          cycles($urandom_range(120, 5));
          set_mps(egress, round % 4 < 2 ? 0 : 1);
          commit_wait(status);
          cycles($urandom_range(60, 5));
          set_mps(egress, 1);

          // The bridge may see the larger MPS up to 8 cycles late
          cycles(16);
        end
      join
      wait_all_idle();
    end
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 100;
    min_tx = 800;
  endtask

  // DR1: a commit touching windows on both sides with reads outstanding both ways while
  // one partner withholds posted credits, so the other partner's completions wait behind
  // its own posted writes. The commit must not hold posted writes, and no read may time out.
  task automatic test_commit_dr1();
    int status;
    bring_up(layout);
    set_timeout(2000, 20);
    for (int p = 0; p < 2; p++) set_mrrs(p, 0);
    for (int round = 0; round < 3; round++) begin
      int blocked = round % 2;
      sink[blocked].withhold[CLASS_P] = 1;
      fork
        posted_stream(1 - blocked, 120, 256);
        for (int i = 0; i < 24; i++) random_read(0, 128);
        for (int i = 0; i < 24; i++) random_read(1, 128);
      join
      cycles(300);
      move_target(0);
      move_target(1);
      commit_releasing(blocked, 1500, status);
      if (status[1]) tb_fail("DR1 commit refused");
      wait_all_idle();
      wait_reads(60000);
    end
    expect_no_failed_reads("DR1");
    min_tx = 300;
  endtask

  // A commit refused by the lock while traffic runs through the live windows
  task automatic test_commit_lock();
    bit [63:0] saved;
    bring_up(layout);
    set_secure_range(0, 1, 64'h0000_0777_0000_0000, 64'h0000_0777_0FFF_F000);
    commit_expect(0);
    axil.write_reg(REG_LOCK, 1);
    for (int round = 0; round < 4; round++) begin
      fork
        posted_stream(0, 150);
        posted_stream(1, 150);
        for (int i = 0; i < 10; i++) random_read(0, 64);
        for (int i = 0; i < 10; i++) random_read(1, 64);
        begin
          cycles($urandom_range(200, 20));
          saved = win_target[0];
          if (round % 2 == 0) begin
            // The host window onto the secure range
            win_target[0] = 64'h0000_0777_0000_0000 + (64'd1 << win_exp[0]);
            if (win_exp[0] > 27) win_target[0] = 64'h0000_0777_0000_0000;
            program_window(0);
          end else begin
            set_secure_range(1, 1, 64'h0000_0888_0000_0000, 64'h0000_0888_0000_0000);
          end
          commit_expect(1);
          cycles($urandom_range(100, 10));
          win_target[0] = saved;
          move_target(0);
          program_window(0);
          set_secure_range(1, 0, 0, 0);
          commit_expect(0);
        end
      join
      wait_all_idle();
      wait_reads(20000);
    end
    min_tx = 900;
  endtask

  // A commit entered while the bridge is contained, and containment entered while a commit
  // waits for reads: refused requests depend on the window set, and the reads end with CA
  task automatic test_commit_containment();
    ipn_tlp tlp;
    int status;
    bring_up(layout);
    for (int round = 0; round < 4; round++) begin
      int port = round % 2;
      if (round < 2) begin
        tlp = window_write(port);
        tlp.extra_dws = 1;
        send(port, tlp);
        cycles(60);
        fork
          posted_stream(1 - port, 80);
          for (int i = 0; i < 8; i++) send(port, window_read(port));
          begin
            move_target(port);
            program_window(port);
            commit(status);
          end
        join
      end else begin
        memory[1 - port].hold = 1;
        for (int i = 0; i < 6; i++) random_read(port, 256);
        cycles(200);
        move_target(port);
        program_window(port);
        fork
          commit(status);
          begin
            cycles($urandom_range(400, 100));
            tlp = window_write(1 - port);
            tlp.extra_dws = -1;
            send(1 - port, tlp);
          end
        join
        memory[1 - port].hold = 0;
      end
      if (status[1]) tb_fail("commit in containment refused");
      wait_all_idle();
      wait_reads(30000);
      cycles(100);
      leave_containment();
      fork
        posted_stream(0, 60);
        posted_stream(1, 60);
        for (int i = 0; i < 4; i++) send(port, window_read(port));
      join
      wait_all_idle();
      wait_reads(30000);
    end
    min_tx = 400;
  endtask

  // Shadow writes back to back across the flip: each is refused while the commit runs and
  // taken from the first cycle after it. COMMIT writes race the flip the same way.
  task automatic test_commit_shadow_race();
    int status;
    int resp;
    int taken;
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int side = round % 2;
      int writes = 0;
      memory[1 - side].hold = 1;
      for (int i = 0; i < 3; i++) random_read(side, 64);
      fork
        posted_stream(side, 40);
        posted_stream(1 - side, 40);
      join_none
      cycles(200);
      move_target(side);
      program_window(side);
      commit_start();
      cycles($urandom_range(300, 200));
      memory[1 - side].hold = 0;
      taken = 0;
      while (!taken && writes < 4000) begin
        if (round < 4) begin
          axil.write(shadow_base(side) + 'h0C, int'(win_target[side][63:32]), resp);
        end else begin
          axil.write(REG_COMMIT, 1, resp);
        end
        writes++;
        taken = resp == 0;
      end
      if (!taken) tb_fail("shadow writes still refused after 4000 tries");
      commit_wait(status);
      wait_all_idle();
      wait_reads(30000);
      program_window(side);
      commit_expect(0);
    end
    min_tx = 200;
  endtask

  // Two commits back to back, the second written in the first cycle the first allows,
  // with reads and writes through both windows
  task automatic test_commit_back_to_back();
    int status;
    int resp;
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int side = round % 2;
      fork
        posted_stream(0, 100);
        posted_stream(1, 100);
        for (int i = 0; i < 8; i++) random_read(0, 128);
        for (int i = 0; i < 8; i++) random_read(1, 128);
        begin
          cycles($urandom_range(100, 10));
          move_target(side);
          program_window(side);
          commit_start();
          move_target(side);
          do axil.write(shadow_base(side) + 'h08, int'(win_target[side][31:0]), resp);
          while (resp != 0);
          axil.write(shadow_base(side) + 'h0C, int'(win_target[side][63:32]), resp);
          axil.write(REG_COMMIT, 1, resp);
          if (resp != 0) tb_fail("second COMMIT refused");
          commit_wait(status);
        end
      join
      wait_all_idle();
      wait_reads(30000);
    end
    min_tx = 800;
  endtask

  // Random commits under traffic both ways: moves, resizes, policy changes, enables and
  // disables of the windows the traffic goes through. The model checks every TLP against
  // the set it was translated under and times each commit from its drain to the flip.
  // With +oneway=1 a share of the commits (+mode_percent=, 25 by default) also enter, leave or
  // turn one-way mode, and both ports mix BAR0 register writes and reads into their traffic
  // unless +register_traffic=0.
  task automatic test_commit_random();
    int commits = 40;
    int oneway = 0;
    int mode_percent = 25;
    int register_traffic = 1;
    int mode = 0;
    int done = 0;
    int status;
    int entries = 0;
    int exits = 0;
    int turns = 0;
    longint longest[4] = '{0, 0, 0, 0};
    string worst_kind = "none";
    void'($value$plusargs("commits=%d", commits));
    void'($value$plusargs("oneway=%d", oneway));
    void'($value$plusargs("mode_percent=%d", mode_percent));
    void'($value$plusargs("register_traffic=%d", register_traffic));
    traffic_done = 0;
    generators = 2;
    register_writes = 0;
    watchdog_cycles = 4000 * longint'(commits) + 200000;
    bring_up(layout);
    set_timeout(50000, 20);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, $urandom_range(2));
      memory[p].delay_max = 80;
    end
    fork
      for (int p = 0; p < 2; p++)
        fork
          automatic int port = p;
          automatic int until_register = oneway && register_traffic ? $urandom_range(50, 20) : 0;
          begin
            while (!traffic_done) begin
              if (until_register != 0 && --until_register == 0) begin
                register_access(port);
                until_register = $urandom_range(50, 20);
              end else if ($urandom_range(3) == 0) begin
                random_read(port, 256, 48);
              end else begin
                send(port, window_write(port));
              end
              while (rx[port].pending.size() > 8) @(negedge mgmt.clk);
            end
            generators--;
          end
        join_none
      begin
        for (done = 0; done < commits; done++) begin
          int side = $urandom_range(1);
          int size = win_exp[side];
          bit enable = 1;
          bit posted = 1;
          bit np = 1;
          int next_mode = mode;
          int kind;
          longint worst_before = ipn_model_commit_worst();
          longint started;
          cycles($urandom_range(300, 20));

          // MODE: 0 two-way, 1 H sends to S, 3 S sends to H
          if (oneway && $urandom_range(99) < mode_percent) begin
            if (mode == 0) next_mode = $urandom_range(1) ? 3 : 1;
            else if ($urandom_range(2) == 0) next_mode = mode ^ 2;
            else next_mode = 0;
            if (next_mode != 0 && $urandom_range(2) == 0)
              set_pacer($urandom_range(16, 2), $urandom_range(256, 16), $urandom_range(128, 0));
            axil.write_reg(REG_MODE, next_mode);
          end
          kind = next_mode == mode ? 0 : mode == 0 ? 1 : next_mode == 0 ? 2 : 3;

          case ($urandom_range(5))
            0, 1: move_target(side);
            2: size = $urandom_range(win_exp[side], 20);
            3: begin
              posted = $urandom_range(3) != 0;
              np = $urandom_range(3) != 0;
            end
            4: enable = 0;
            default: begin
              move_target(0);
              move_target(1);
              program_window_as(1 - side, 1, 1, 1, win_exp[1 - side], win_target[1 - side]);
            end
          endcase
          program_window_as(side, enable, posted, np, size, win_target[side]);
          started = tb_cycle;
          commit(status);
          if (status[1]) tb_fail("random commit refused");
          mode = next_mode;
          if (tb_cycle - started > longest[kind]) longest[kind] = tb_cycle - started;
          if (kind == 1 || kind == 3) entries++;
          if (kind == 2 || kind == 3) exits++;
          if (kind == 3) turns++;
          if (ipn_model_commit_worst() > worst_before) worst_kind = commit_kind_name(kind);
          if (done % 50 == 49) $display("%0d: %0d commits done", tb_cycle, done + 1);
        end
        traffic_done = 1;
      end
    join
    while (generators != 0) @(negedge mgmt.clk);
    wait_all_idle();
    wait_reads(60000);
    if (mode != 0) axil.write_reg(REG_MODE, 0);
    commit_windows();
    if (!oneway) begin
      $display("PERF reconfig commits=%0d live_seen=%0d worst_cycles_after_drain=%0d", commits,
               ipn_model_commits_live(), ipn_model_commit_worst());
    end else begin
      string mode_figures = $sformatf(
          "oneway_entries=%0d oneway_exits=%0d direction_changes=%0d worst_kind=%s register_writes=%0d",
          entries, exits, turns, worst_kind, register_writes);
      $display("PERF reconfig commits=%0d live_seen=%0d worst_cycles_after_drain=%0d %s", commits,
               ipn_model_commits_live(), ipn_model_commit_worst(), mode_figures);
      for (int kind = 0; kind < 4; kind++)
        $display("commit_random: longest %s commit %0d cycles from its start to not busy",
                 commit_kind_name(kind), longest[kind]);
      if (ipn_model_commit_worst() > 2000)
        tb_fail($sformatf("a commit went live %0d cycles after its last affected read drained",
                          ipn_model_commit_worst()));
      if (entries == 0 || exits == 0)
        tb_fail($sformatf("%0d commits entered and %0d left one-way mode", entries, exits));
    end
    if (ipn_model_commits_live() < commits)
      tb_fail($sformatf("only %0d of %0d commits were seen going live",
                        ipn_model_commits_live(), commits));
    min_tx = 20 * commits;
  endtask

  int register_writes;

  static function string commit_kind_name(int kind);
    case (kind)
      0: return "window";
      1: return "entry";
      2: return "exit";
      default: return "turn";
    endcase
  endfunction

  // A write of a scratchpad, DB_MASK or an MSI-X table word on the port's own BAR0, and half
  // the time a read of the same DW behind it
  function automatic void register_access(int port);
    int offset;
    case ($urandom_range(3))
      0, 1: offset = BAR0_SCRATCH + 4 * $urandom_range(15);
      2: offset = BAR0_DB_MASK;
      default: offset = BAR0_MSIX_TABLE + 4 * $urandom_range(127);
    endcase
    if (offset >= BAR0_MSIX_TABLE && offset % 8 == 0 && $urandom_range(3) == 0)
      send(port, bar0_write2(port, offset, $urandom(), $urandom()));
    else send(port, bar0_write(port, offset, $urandom()));
    register_writes++;
    if ($urandom_range(1)) send(port, bar0_read(port, offset, 1));
  endfunction

  // Case model_commit_posted_hold: the completer's completions wait behind its own posted
  // write during a commit drain
  task automatic test_model_commit_posted_hold();
    int status;
    bring_up(layout);
    set_timeout(2000, 20);
    set_mrrs(0, 0);
    for (int round = 0; round < 2; round++) begin
      sink[1].withhold[CLASS_P] = 1;
      send(0, bar0_read(0, 'hC, 1));
      posted_stream(0, 80, 256);
      cycles(400);
      read(1, 64'h20000 + 64'(512 * round), 64, 4'hF, 4'hF);
      cycles(200);
      commit_releasing(1, 600, status);
      wait_all_idle();
      wait_reads(60000);
    end
    if (monitor.ports[1].reader_failed != 0)
      tb_fail($sformatf("secure requester got %0d failed reads during the drain",
                        monitor.ports[1].reader_failed));
    min_tx = 160;
  endtask

  // A remap requested while a read through the window has 128 of its piece's 2048 bytes. The
  // flip waits for the rest, which follows the old translation, and a read after the flip goes
  // to the new target.
  task automatic test_remap_half_completed();
    int status;
    bring_up(layout);
    set_timeout(50000, 20);
    answer_pieces_self(1);
    for (int p = 0; p < 2; p++) set_mrrs(p, 5);
    for (int round = 0; round < 4; round++) begin
      int side = round % 2;
      int y = 1 - side;
      int unsigned hits = ipn_cov_pkg::remap_half_completed;
      longint issued;
      longint flip_polls;
      bit [127:0] header;
      read(side, 64'h8000 + 64'h1000 * round, 512, 4'hF, 4'hF);
      next_piece(y, header, issued);
      send(y, piece_cpl(y, header, 0, 16));
      send(y, piece_cpl(y, header, 16, 16));
      wait_rx_idle(y);
      cycles(30);
      move_target(side);
      program_window(side);
      fork
        commit(status);
        begin
          cycles(200);
          for (int from = 32; from < 512; from += 16) send(y, piece_cpl(y, header, from, 16));
        end
      join
      if (status[1]) tb_fail("remap refused");
      wait_read_done(side);
      read(side, 64'h20000 + 64'h1000 * round, 16, 4'hF, 4'hF);
      next_piece(y, header, issued);
      send(y, piece_cpl(y, header, 0, 16));
      wait_read_done(side);
      if (ipn_cov_pkg::remap_half_completed == hits)
        tb_fail($sformatf("round %0d: no remap met a half completed piece (remap_half_completed)",
                          round));
    end
    expect_no_failed_reads("remap");
    $display("COVER remap_half_completed %0d", ipn_cov_pkg::remap_half_completed);
    min_tx = 8;
  endtask

  // The egress MPS falls from 256 to 128 bytes while a commit waits for a read through the
  // changed window, with 256-byte writes queued toward that port behind a TX stream that is
  // not ready. Each piece samples MPS at its start, which the model checks piece by piece.
  task automatic test_mps_shrink_commit_queued();
    int status;
    bring_up(layout);
    for (int p = 0; p < 2; p++) memory[p].split_mode = 2;
    for (int round = 0; round < 4; round++) begin
      int side = round % 2;
      int egress = 1 - side;
      int unsigned hits = ipn_cov_pkg::mps_shrink_commit_queued;
      memory[egress].hold = 1;
      read(side, 64'h4000, 64, 4'hF, 4'hF);
      cycles(100);
      sink[egress].ready_percent = 0;
      for (int i = 0; i < 12; i++)
        send(side, mem_write(side, bar2_base[side] + 64'h10000 + 64'(256 * i), 64, 4'hF, 4'hF));
      wait_rx_idle(side);
      cycles(50);
      move_target(side);
      program_window(side);
      commit_start();
      cycles(60);
      set_mps(egress, 0);
      cycles(40);
      sink[egress].ready_percent = 100;
      cycles(300);
      memory[egress].hold = 0;
      commit_wait(status);
      if (status[1]) tb_fail("commit refused");
      wait_all_idle();
      wait_reads(20000);
      cycles(100);
      set_mps(egress, 1);
      cycles(16);
      if (ipn_cov_pkg::mps_shrink_commit_queued == hits)
        tb_fail($sformatf("round %0d: mps_shrink_commit_queued not hit", round));
    end
    $display("COVER mps_shrink_commit_queued %0d", ipn_cov_pkg::mps_shrink_commit_queued);
    min_tx = 4 * 12;
  endtask
endclass
