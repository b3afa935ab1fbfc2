// Random stress of one-way commits, port resets and register writes together
class ipn_tests_stress extends ipn_tests_registers;

  static function bit owns(string name);
    return name inside {"mode_reset_random"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "mode_reset_random": test_mode_reset_random();
      default: super.run_test(name);
    endcase
  endtask

  // Port resets come from several processes. Each asks through request_reset, and one driver
  // holds the reset input low while any request lasts.
  longint reset_until[2] = '{0, 0};

  typedef struct {
    longint due;
    int port;
    int length;
    int cause;
  } reset_trigger_t;

  reset_trigger_t triggers[$];

  localparam int CAUSE_RANDOM = 0;
  localparam int CAUSE_HOLD = 1;
  localparam int CAUSE_FLIP = 2;
  localparam int CAUSE_PREDICTED = 3;
  localparam int CAUSE_WALK = 4;

  // Live MODE, and the commit in progress as the management side sees it
  int live_mode;
  bit commit_open;
  int entry_sender = -1;
  longint commit_accepted;
  longint last_flip = -1000;
  longint flip_latency[4] = '{-1, -1, -1, -1};
  longint worst_latency[4] = '{0, 0, 0, 0};
  int kind_count[4] = '{0, 0, 0, 0};

  // Counts of what the run reached
  int resets_by_cause[5] = '{0, 0, 0, 0, 0};
  int resets_of_port[2] = '{0, 0};
  int resets_in_hold[2] = '{0, 0};
  int resets_near_flip;
  int resets_in_walk;
  int holds;
  longint hold_cycles;
  longint longest_hold;
  int base_ready;

  // Recent first cycles of resets, for the count of those that met a flip
  longint recent_resets[$];
  longint last_reset = -1000;

  // RX hold of the pending entry's sender, as seen at the falling edge
  bit holding;
  bit prev_ready[2] = '{1, 1};
  bit prev_up[2] = '{0, 0};
  bit prev_irq;
  longint hold_start;

  function automatic void request_reset(int port, int length, int cause);
    longint now = tb_cycle;
    if (now >= reset_until[port]) begin
      resets_of_port[port]++;
      resets_by_cause[cause]++;
      if (entry_sender >= 0 && holding) resets_in_hold[port == entry_sender ? 0 : 1]++;
      if (now - last_flip <= 2) resets_near_flip++;
      if (now - last_reset <= 72) resets_in_walk++;
      last_reset = now;
      recent_resets.push_back(now);
      if (recent_resets.size() > 8) void'(recent_resets.pop_front());
      // A reset now and then gets a second one during the walk through its flushed entries
      if (cause != CAUSE_WALK && $urandom_range(99) < 35)
        add_trigger(now + $urandom_range(72, 1), $urandom_range(1), $urandom_range(4, 1),
                    CAUSE_WALK);
    end
    if (now + length > reset_until[port]) reset_until[port] = now + length;
  endfunction

  function automatic void add_trigger(longint due, int port, int length, int cause);
    reset_trigger_t next;
    next.due = due;
    next.port = port;
    next.length = length;
    next.cause = cause;
    triggers.push_back(next);
  endfunction

  // Runs after every other process of the falling edge, so that a reset asked for in it goes
  // low at the next rising edge
  task automatic drive_resets();
    forever begin
      @(negedge mgmt.clk);
      #2;
      for (int p = 0; p < 2; p++) vif[p].rst_n <= !(tb_cycle < reset_until[p]);
    end
  endtask

  // Follows irq, RX ready and the scheduled resets. RX ready out of reset may only rise in the
  // flip cycle, because a held stream stays low until then.
  task automatic watch();
    forever begin
      @(negedge mgmt.clk);
      begin
        bit irq_now = mgmt.irq === 1'b1;
        bit flip = commit_open && irq_now && !prev_irq;
        longint cycle = tb_cycle - 1;

        for (int p = 0; p < 2; p++) begin
          bit up = vif[p].rst_n === 1'b1 && mgmt.rst_n === 1'b1;
          bit ready = vif[p].rx_ready === 1'b1;
          if (up && prev_up[p] && ready && !prev_ready[p] && !flip)
            tb_fail($sformatf("%s RX ready rose in cycle %0d, which is not a flip", port_name(p),
                              cycle));
          prev_ready[p] = ready;
          prev_up[p] = up;
        end

        // Hold spans of the sender
        if (entry_sender >= 0 && !flip) begin
          bit held = prev_up[entry_sender] && !prev_ready[entry_sender];
          if (held && !holding) begin
            holds++;
            hold_start = cycle;
            if ($urandom_range(99) < 70)
              add_trigger(tb_cycle + ($urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(8)),
                          $urandom_range(1), $urandom_range(6, 1), CAUSE_HOLD);
          end
          if (held) hold_cycles++;
          if (held && cycle - hold_start + 1 > longest_hold) longest_hold = cycle - hold_start + 1;
          holding = held;
        end else begin
          holding = 0;
        end

        if (flip) begin
          last_flip = cycle;
          foreach (recent_resets[i])
            if (recent_resets[i] <= cycle && cycle - recent_resets[i] <= 2) resets_near_flip++;
          if ($urandom_range(99) < 25)
            request_reset($urandom_range(1), $urandom_range(4, 1), CAUSE_FLIP);
        end
        prev_irq = irq_now;

        for (int i = 0; i < triggers.size(); i++)
          if (triggers[i].due <= tb_cycle) begin
            if (!traffic_done) request_reset(triggers[i].port, triggers[i].length, triggers[i].cause);
            triggers.delete(i);
            i--;
          end
      end
    end
  endtask

  // One port reset at random times: one cycle, a few, or up to 120
  task automatic random_resets(int p);
    while (!traffic_done) begin
      int roll = $urandom_range(99);
      cycles($urandom_range(5000, 800));
      if (traffic_done) break;
      request_reset(p, roll < 40 ? 1 : (roll < 70 ? $urandom_range(8, 2) : $urandom_range(120, 9)),
                    CAUSE_RANDOM);
    end
  endtask

  // The partner withholds posted or non-posted credits, or takes TX beats slowly, for a while.
  // While an entry is pending a stall ends 400 cycles after the later of its start and the
  // COMMIT write, because the entry's conditions wait for the partners.
  task automatic stalls(int p);
    while (!traffic_done) begin
      int duration = $urandom_range(1500, 50);
      longint start;
      cycles($urandom_range(3000, 200));
      if (traffic_done) break;
      start = tb_cycle;
      case ($urandom_range(3))
        0: sink[p].withhold[CLASS_P] = 1;
        1: sink[p].withhold[CLASS_NP] = 1;
        2: sink[p].withhold = '{1, 1, 0};
        default: sink[p].ready_percent = $urandom_range(60, 10);
      endcase
      while (tb_cycle - start < duration && !traffic_done) begin
        if (entry_sender >= 0 && tb_cycle - (start > commit_accepted ? start : commit_accepted) > 400)
          break;
        @(negedge mgmt.clk);
      end
      sink[p].withhold = '{0, 0, 0};
      sink[p].ready_percent = base_ready;
    end
  endtask

  // Window writes and reads, every kind of BAR0 register write, rings and BAR0 reads. SCRATCH14
  // and SCRATCH15 are kept for the final check, and the MSI-X writes go to the data words of
  // entries 16 and 17 only, as in the other random register tests.
  task automatic stress_traffic(int p);
    while (!traffic_done) begin
      int roll = $urandom_range(99);
      int pad = $urandom_range(13);
      bit [3:0] first_be = 4'($urandom_range(15, 1));
      while (rx[p].pending.size() > 12 && !traffic_done) @(negedge mgmt.clk);
      if (traffic_done) break;
      if (roll < 30) begin
        send(p, window_write(p));
      end else if (roll < 38) begin
        send(p, window_read(p));
      end else if (roll < 50) begin
        if (pad % 2 == 0 && $urandom_range(2) == 0)
          send(p, bar0_write2(p, BAR0_SCRATCH + 4 * pad, $urandom(), $urandom(), first_be,
                              4'($urandom_range(15, 1))));
        else send(p, bar0_write(p, BAR0_SCRATCH + 4 * pad, $urandom(), first_be));
      end else if (roll < 55) begin
        send(p, bar0_write(p, BAR0_DB_MASK, $urandom_range(1) ? 32'h0 : $urandom() & $urandom(),
                           first_be));
      end else if (roll < 59) begin
        send(p, bar0_write(p, BAR0_DB_STATUS, $urandom(), first_be));
      end else if (roll < 66) begin
        bit [31:0] bits = $urandom_range(3) == 0 ? $urandom() : 32'h1 << $urandom_range(31);
        send(p, bar0_write(p, BAR0_DB_RING, bits, first_be));
      end else if (roll < 70) begin
        send(p, bar0_write(p, entry_word(16 + $urandom_range(1), 2), $urandom(), first_be));
      end else if (roll < 84) begin
        if (pad % 2 == 0 && $urandom_range(1)) send(p, bar0_read(p, BAR0_SCRATCH + 4 * pad, 2));
        else send(p, bar0_read(p, BAR0_SCRATCH + 4 * $urandom_range(15), 1));
      end else if (roll < 89) begin
        send(p, bar0_read(p, BAR0_DB_STATUS, 2));
      end else if (roll < 92) begin
        send(p, bar0_read(p, BAR0_MSIX_PBA, 2));
      end else if (roll < 95) begin
        send(p, bar0_read(p, entry_word(16 + $urandom_range(1), 2), 2));
      end else begin
        send(p, bar0_read(p, BAR0_DROP_COUNT, 1));
      end
      if ($urandom_range(59) == 0) cycles($urandom_range(300, 40));
      else cycles($urandom_range(6));
    end
  endtask

  // MODE: 0 two-way, 1 H sends to S, 3 S sends to H. Kinds as in commit_random: 0 window only,
  // 1 entry, 2 exit, 3 turn.
  task automatic stress_commits(longint end_cycle);
    while (tb_cycle < end_cycle) begin
      int next_mode = live_mode;
      int kind;
      int status;
      int waited = 0;
      cycles($urandom_range(2500, 300));
      if (tb_cycle >= end_cycle) break;

      if ($urandom_range(99) < 85) begin
        if (live_mode == 0) next_mode = $urandom_range(1) ? 3 : 1;
        else if ($urandom_range(2) == 0) next_mode = live_mode ^ 2;
        else next_mode = 0;
        if (next_mode != 0 && $urandom_range(2) == 0)
          set_pacer($urandom_range(16, 2), $urandom_range(256, 16), $urandom_range(128, 0));
        axil.write_reg(REG_MODE, next_mode);
      end
      if (next_mode == live_mode || $urandom_range(4) == 0) begin
        int side = $urandom_range(1);
        move_target(side);
        program_window_as(side, 1, 1, 1, win_exp[side], win_target[side]);
      end
      kind = next_mode == live_mode ? 0 : live_mode == 0 ? 1 : next_mode == 0 ? 2 : 3;
      kind_count[kind]++;

      axil.write_reg(REG_IRQ_STATUS, 1);
      entry_sender = kind == 1 || kind == 3 ? (next_mode == 3 ? PORT_SECURE : PORT_HOST) : -1;
      commit_open = 1;
      commit_accepted = tb_cycle;
      if (flip_latency[kind] >= 0 && $urandom_range(99) < 30)
        add_trigger(commit_accepted + flip_latency[kind] + $urandom_range(4) - 2,
                    $urandom_range(1), $urandom_range(4, 1), CAUSE_PREDICTED);
      axil.write_reg(REG_COMMIT, 1);

      while (mgmt.irq !== 1'b1 && waited < 8000) begin
        @(negedge mgmt.clk);
        waited++;
      end
      if (mgmt.irq !== 1'b1) begin
        tb_fail($sformatf("%s commit of cycle %0d not live after %0d cycles",
                          ipn_tests_commit::commit_kind_name(kind), commit_accepted, waited));
      end else begin
        longint latency = tb_cycle - 1 - commit_accepted;
        flip_latency[kind] = latency;
        if (latency > worst_latency[kind]) worst_latency[kind] = latency;
      end
      commit_wait(status);
      if (status[1])
        tb_fail($sformatf("%s commit of cycle %0d refused",
                          ipn_tests_commit::commit_kind_name(kind), commit_accepted));
      live_mode = next_mode;
      entry_sender = -1;
      commit_open = 0;
    end
  endtask

  // Commits that enter, leave and turn one-way mode under traffic both ways, with rings and every
  // kind of BAR0 register write and read, partner stalls, and port resets at random times, in
  // the new sender's RX hold, at the flip (seen on irq, or guessed from the last commit of the
  // same kind) and during the walk after another reset. The model checks every output, the port
  // checker RX ready out of reset, and the test that ready rises only at a flip. After the run a
  // scratchpad written by each port reads back from both and a window write of each leaves.
  task automatic test_mode_reset_random();
    int span = 60000;
    longint end_cycle;
    ipn_tlp probes[2][2];
    ipn_tlp writes[2];
    bit [31:0] values[2];
    void'($value$plusargs("cycles=%d", span));
    base_ready = sink[0].ready_percent;
    doorbell_bring_up();
    for (int p = 0; p < 2; p++) set_mrrs(p, $urandom_range(2));
    wait_all_idle();
    log_words(0);
    end_cycle = tb_cycle + span;
    watchdog_cycles = end_cycle + 200000;
    traffic_done = 0;
    live_mode = 0;
    fork
      drive_resets();
      watch();
    join_none
    fork
      begin
        stress_commits(end_cycle);
        traffic_done = 1;
      end
      stress_traffic(PORT_HOST);
      stress_traffic(PORT_SECURE);
      stalls(PORT_HOST);
      stalls(PORT_SECURE);
      random_resets(PORT_HOST);
      random_resets(PORT_SECURE);
    join
    while (tb_cycle < reset_until[0] || tb_cycle < reset_until[1]) @(negedge mgmt.clk);
    cycles(20);

    $display("STRESS commits: %0d window, %0d entries, %0d exits, %0d turns; longest to the flip: window %0d, entry %0d, exit %0d, turn %0d cycles",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3], worst_latency[0],
             worst_latency[1], worst_latency[2], worst_latency[3]);
    $display("STRESS resets: host %0d, secure %0d; random %0d, hold %0d, flip %0d, predicted flip %0d, walk %0d",
             resets_of_port[0], resets_of_port[1], resets_by_cause[CAUSE_RANDOM],
             resets_by_cause[CAUSE_HOLD], resets_by_cause[CAUSE_FLIP],
             resets_by_cause[CAUSE_PREDICTED], resets_by_cause[CAUSE_WALK]);
    $display("STRESS met: %0d RX holds (%0d cycles, longest %0d), resets of the sender %0d and the receiver %0d in a hold, %0d within 2 cycles of a flip, %0d within 72 cycles of the other port's reset",
             holds, hold_cycles, longest_hold, resets_in_hold[0], resets_in_hold[1],
             resets_near_flip, resets_in_walk);
    if (kind_count[1] == 0 || kind_count[2] == 0)
      tb_fail($sformatf("%0d entries and %0d exits in %0d cycles", kind_count[1], kind_count[2],
                        span));
    if (resets_in_walk == 0) tb_fail("no reset came in the walk after another");

    // Quiet again and two-way
    for (int p = 0; p < 2; p++) begin
      sink[p].withhold = '{0, 0, 0};
      sink[p].ready_percent = 100;
    end
    wait_both_idle(40000, "after the random phase");
    wait_reads(20000);
    if (live_mode != 0) begin
      axil.write_reg(REG_MODE, 0);
      commit_expect(0);
      live_mode = 0;
    end
    for (int p = 0; p < 2; p++) wait_credits_home(p, 30000, "after the random phase");

    log_words(1);
    for (int p = 0; p < 2; p++) begin
      values[p] = {8'h5E, 8'(p), 16'($urandom())};
      send(p, bar0_write(p, BAR0_SCRATCH + 4 * (14 + p), values[p]));
      writes[p] = window_write(p);
      send(p, writes[p]);
    end
    wait_both_idle(20000, "final writes");
    cycles(100);
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) begin
        probes[p][q] = probe(p, BAR0_SCRATCH + 4 * (14 + q));
        send(p, probes[p][q]);
      end
    wait_both_idle(20000, "final reads");
    cycles(300);
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) check_answer(probes[p][q], p, values[q], -1, "final read");
    for (int p = 0; p < 2; p++)
      if (write_left(1 - p, direct_target(p, writes[p].addr)) < 0)
        tb_fail($sformatf("the final window write from %s never left %s", port_name(p),
                          port_name(1 - p)));
    log_words(0);
    min_tx = 400;
    min_rx = 800;
  endtask

endclass
