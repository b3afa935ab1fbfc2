// One-way mode
class ipn_tests_oneway extends ipn_env;

  static function bit owns(string name);
    return name inside {"oneway_entry_orphan", "oneway_reads_outstanding", "oneway_withheld",
                        "oneway_exit", "oneway_dr3", "oneway_dr5", "oneway_pacer",
                        "oneway_overflow", "oneway_toggle", "oneway_after_overflow",
                        "oneway_overflow_drained", "model_oneway_weak_drain",
                        "oneway_entry_reads_open", "scratch_oneway_entry_reset",
                        "scratch_oneway_behind_data", "scratch_oneway_behind_data_reset",
                        "oneway_exit_scratch", "oneway_entry_traffic", "oneway_entry_mask_stream"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "oneway_entry_orphan": test_oneway_entry_orphan();
      "oneway_reads_outstanding": test_oneway_reads_outstanding();
      "oneway_withheld": test_oneway_withheld();
      "oneway_exit": test_oneway_exit();
      "oneway_dr3": test_oneway_dr3();
      "oneway_dr5": test_oneway_dr5();
      "oneway_pacer": test_oneway_pacer();
      "oneway_overflow": test_oneway_overflow();
      "oneway_toggle": test_oneway_toggle();
      "oneway_after_overflow": test_oneway_after_overflow(0);
      "oneway_overflow_drained": test_oneway_after_overflow(1);
      "model_oneway_weak_drain": test_model_oneway_weak_drain();
      "oneway_entry_reads_open": test_oneway_entry_reads_open();
      "scratch_oneway_entry_reset": test_scratch_oneway_entry_reset();
      "scratch_oneway_behind_data": scratch_behind_data(0);
      "scratch_oneway_behind_data_reset": scratch_behind_data(1);
      "oneway_exit_scratch": test_oneway_exit_scratch();
      "oneway_entry_traffic": test_oneway_entry_traffic();
      "oneway_entry_mask_stream": test_oneway_entry_mask_stream();
      default: super.run_test(name);
    endcase
  endtask

  // Multi-piece reads both ways whose first piece is answered UR at once while the other
  // pieces are answered late. The entry into one-way mode must wait until every orphan has
  // retired, and nothing from the receiver reaches the sender afterwards.
  task automatic test_oneway_entry_orphan();
    watchdog_cycles = 300000;
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      memory[p].ur_align = 2048;
      memory[p].ur_delay = 10;
      memory[p].delay_min = 600;
      memory[p].delay_max = 1800;
    end
    for (int round = 0; round < 4; round++) begin
      int x = round % 2 == 0 ? sender : 1 - sender;
      int y = 1 - x;
      longint failed[2];
      for (int p = 0; p < 2; p++) failed[p] = monitor.ports[p].reader_failed;
      for (int i = 0; i < 3; i++)
        for (int p = 0; p < 2; p++) read(p, 64'h40000 + 64'(2048 * (4 * round + i)), 512, 4'hF, 4'hF, 8);
      cycles(200);
      fork
        set_mode(1, x);
        posted_stream(y, 40);
      join
      for (int p = 0; p < 2; p++)
        if (memory[p].replies.size() != 0 || memory[p].outstanding.size() != 0)
          tb_fail($sformatf("entry finished with %0d completions still owed by the memory behind %s",
                            memory[p].replies.size() + memory[p].outstanding.size(), port_name(p)));
      posted_stream(y, 40);
      posted_stream(x, 40);
      for (int i = 0; i < 4; i++) send(y, window_read(y));
      wait_both_idle(40000, test_name);
      wait_reads(20000);
      for (int p = 0; p < 2; p++)
        if (monitor.ports[p].reader_failed - failed[p] != 3)
          tb_fail($sformatf("%s requester got %0d failed reads in round %0d, expected 3 UR",
                            port_name(p), monitor.ports[p].reader_failed - failed[p], round));
      set_mode(0, x);
      wait_credits_home(x, 20000, "after one-way mode");
    end
    min_tx = 4 * 80;
  endtask

  // The mode switched on with reads outstanding from both sides. The memories hold their
  // answers past the COMMIT write, and every read must end with its data before the flip.
  task automatic test_oneway_reads_outstanding();
    watchdog_cycles = 300000;
    bring_up(layout);
    for (int p = 0; p < 2; p++) set_mrrs(p, $urandom_range(2));
    for (int round = 0; round < 4; round++) begin
      int x = round % 2 == 0 ? sender : 1 - sender;
      int y = 1 - x;
      longint failed[2];
      longint released_at;
      longint live_at;
      for (int p = 0; p < 2; p++) begin
        failed[p] = monitor.ports[p].reader_failed;
        memory[p].hold = 1;
      end
      for (int i = 0; i < 24; i++)
        for (int p = 0; p < 2; p++) begin
          random_read(p, 96, 64);
          if (i % 6 == 0) send(p, window_write(p));
        end
      wait_both_idle(40000, test_name);
      cycles(300);
      mode_releasing(x, 900, 2'b11, live_at, released_at);
      if (live_at <= released_at)
        tb_fail($sformatf("one-way entry finished in cycle %0d, before the memories answered in %0d",
                          live_at, released_at));
      for (int p = 0; p < 2; p++) begin
        if (reads_open(p) != 0)
          tb_fail($sformatf("%s requester still waits for %0d reads after the flip", port_name(p),
                            reads_open(p)));
        if (monitor.ports[p].reader_failed != failed[p])
          tb_fail($sformatf("%s requester got %0d failed reads at entry, expected none",
                            port_name(p), monitor.ports[p].reader_failed - failed[p]));
      end
      for (int i = 0; i < 8; i++)
        for (int p = 0; p < 2; p++) random_read(p, 32, 64);
      wait_both_idle(40000, test_name);
      wait_reads(20000);
      set_mode(0, x);
    end
    min_tx = 4 * 2 * 24;
  endtask

  // The receiver's partner credits withheld while the sender writes beyond the room, writes
  // and reads its own BAR0 registers, reads its window and sends malformed and unsupported
  // TLPs: its register writes take effect, its errors are reported, drops count on Y only
  task automatic test_oneway_withheld();
    int x = sender;
    int y = 1 - sender;
    int dropped;
    int value;
    longint errors_before;
    int errors_due = 0;
    ipn_tlp tlp;
    watchdog_cycles = 300000;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    msix_program(x);
    msix_config(x, 1, 0, 1);
    wait_both_idle(40000, test_name);
    set_pacer(16, 256, 8);
    set_mode(1, x);
    for (int c = 0; c < 3; c++) sink[y].withhold[c] = 1;
    cycles(50);
    errors_before = monitor.ports[x].err_reqs;
    for (int i = 0; i < 320; i++) begin
      send(x, window_write(x, 256));
      case (i % 16)
        1: send(x, bar0_write(x, BAR0_SCRATCH + 4 * (i % 16), 32'h5C00_0000 + 32'(i)));
        2: send(x, bar0_read(x, BAR0_SCRATCH + 4 * ((i - 1) % 16), 1));
        3: begin
          send(x, window_read(x));
          errors_due++;
        end
        4: send(x, bar0_write(x, BAR0_DB_MASK, $urandom()));
        5: send(x, bar0_read(x, BAR0_DB_STATUS, 2));
        6: send(x, bar0_write(x, BAR0_MSIX_TABLE + 16 * (i % 32) + 8, $urandom()));
        7: send(x, bar0_read(x, BAR0_MSIX_TABLE + 16 * ((i - 1) % 32) + 8, 1));
        8: begin
          tlp = window_write(x, 64, 4);
          tlp.extra_dws = 1;
          send(x, tlp);
          errors_due++;
        end
        9: begin
          send(x, request(x, FMT_3DW, TYPE_CFG0, 64'h0, 1, 4'hF, 4'h0));
          errors_due++;
        end
        10: begin
          send(x, mem_write(x, 64'h0000_0000_1000_0000, 2, 4'hF, 4'hF));
          errors_due++;
        end
        11: begin
          tlp = window_write(x, 64);
          tlp.ep = 1;
          send(x, tlp);
          errors_due++;
        end
        12: send(x, bar0_read(x, BAR0_MSIX_PBA, 2));
        default: ;
      endcase
    end
    gave_up[x] = 0;
    wait_idle_for(x, 40000, test_name);
    cycles(400);
    if (!gave_up[x] && monitor.ports[x].err_reqs - errors_before != errors_due)
      tb_fail($sformatf("%0d error requests on %s with the receiver withheld, expected %0d",
                        monitor.ports[x].err_reqs - errors_before, port_name(x), errors_due));
    for (int k = 0; k < 16; k++) send(x, bar0_read(x, BAR0_SCRATCH + 4 * k, 1));
    send(x, bar0_read(x, BAR0_DB_STATUS, 2));
    send(x, bar0_read(x, BAR0_MSIX_PBA, 2));
    wait_idle_for(x, 40000, test_name);
    cycles(300);
    settle_drops(y, dropped);
    if (dropped == 0) tb_fail("no write of the sender was dropped while the receiver withheld");
    read_counter(x, CNT_OVERFLOW_DROP, value);
    if (value != 0) tb_fail($sformatf("sender counts %0d overflow drops", value));
    read_counter(x, CNT_OVERFLOW, value);
    if (value != 0) tb_fail($sformatf("sender counts %0d receiver overflows", value));
    set_mode(0, x);
    wait_credits_home(x, 20000, "after one-way mode");
    min_tx = 320 / 16 * 6;
    min_err = errors_due;
  endtask

  // Leaving the mode with a slow receiver after the sender spent none, some or all of the
  // credits the pacer gave it, and after a burst that drained before the pacer released
  // anything. After the flip the sender spends all it holds at once: no overflow, no drop,
  // and every credit comes home.
  task automatic test_oneway_exit();
    int status;
    watchdog_cycles = 500000;
    bring_up(layout);
    for (int round = 0; round < 8; round++) begin
      int x = round < 4 ? sender : 1 - sender;
      int y = 1 - x;
      int spend = round % 4;
      int drops_before;
      int drops_after;
      int value;
      int held;
      set_pacer(4, 64, spend == 0 ? 30000 : 96);
      set_mode(1, x);
      if (spend != 0) sink[y].withhold[CLASS_P] = 1;
      for (int i = 0; i < 64; i++) send(x, window_write(x, 64));
      wait_idle_for(x, 40000, test_name);
      cycles(spend == 0 ? 1500 : 1200);
      held = credits_held(x, 0);
      if (spend == 0 && held != 0)
        tb_fail($sformatf("pacer released %0d headers before its first interval ended", held));
      if (spend == 2) for (int i = 0; i < held / 2; i++) send(x, window_write(x, 64));
      if (spend == 3) for (int i = 0; i < held + 16; i++) send(x, window_write(x, 64));
      cycles(60);
      sink[y].slow_divider = 8;
      axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b0}));
      fork
        commit(status);
        begin
          cycles(700);
          sink[y].withhold[CLASS_P] = 0;
        end
      join
      if (status[1]) tb_fail("commit leaving one-way mode refused");
      cycles(100);
      read_counter(y, CNT_OVERFLOW_DROP, drops_before);
      for (int i = 0; i < 90; i++) send(x, window_write(x, 256));
      wait_idle_for(x, 40000, test_name);
      sink[y].slow_divider = 1;
      wait_credits_home(x, 30000, $sformatf("exit case %0d", spend));
      cycles(300);
      ipn_model_settle(tb_cycle);
      cycles(60);
      read_counter(y, CNT_OVERFLOW_DROP, drops_after);
      if (drops_after != drops_before)
        tb_fail($sformatf("exit case %0d: %0d writes dropped after the flip out of one-way mode",
                          spend, drops_after - drops_before));
      read_counter(x, CNT_OVERFLOW, value);
      if (value != 0) tb_fail($sformatf("exit case %0d: %0d receiver overflows", spend, value));
    end
    min_tx = 8 * 100;
  endtask

  // The receiver writes every scratchpad and rings every doorbell bit, also with writes that
  // only partly cover them: the sender's scratchpads, DB_STATUS and MSI-X show nothing of it
  task automatic test_oneway_dr3();
    for (int round = 0; round < 2; round++) begin
      int x = round == 0 ? sender : 1 - sender;
      int y = 1 - x;
      ipn_tlp tlp;
      if (round == 0) doorbell_bring_up();
      for (int k = 0; k < 16; k++)
        send(x, bar0_write(x, BAR0_SCRATCH + 4 * k, 32'h5C00_0000 + 32'(16 * round + k)));
      wait_both_idle(40000, test_name);
      cycles(100);
      fork
        set_mode(1, x);
        for (int n = 0; n < 8; n++) send(y, bar0_write(y, BAR0_DB_RING, 32'h1 << n));
      join
      wait_both_idle(40000, test_name);
      cycles(400);
      monitor.ports[x].log_tx = 1;
      monitor.ports[x].tx_log_header.delete();
      monitor.ports[x].tx_log_start.delete();
      for (int k = 0; k < 16; k++) send(y, bar0_write(y, BAR0_SCRATCH + 4 * k, 32'hBAD0_0000 + 32'(k)));
      for (int n = 0; n < 32; n++) begin
        send(y, bar0_write(y, BAR0_DB_RING, 32'h1 << n));
        if (n % 8 == 0) send(y, window_write(y));
      end
      send(y, bar0_write2(y, BAR0_DB_RING, 32'hFFFF_FFFF, 32'h0));
      tlp = mem_write(y, bar0_base[y] + 64'(BAR0_SCRATCH - 4), 2, 4'hF, 4'hF);
      send(y, tlp);
      tlp = mem_write(y, bar0_base[y] + 64'(BAR0_DB_MASK), 2, 4'hF, 4'hF);
      tlp.payload[1] = 32'hFFFF_FFFF;
      send(y, tlp);
      send(y, mem_write(y, bar0_base[y] + 64'(BAR0_SCRATCH), 16, 4'hF, 4'hF));
      send(y, bar0_write(y, BAR0_DB_MASK, 32'h0));
      send(y, bar0_write(y, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      wait_both_idle(40000, test_name);
      cycles(500);
      for (int k = 0; k < 16; k++) begin
        send(x, bar0_read(x, BAR0_SCRATCH + 4 * k, 1));
        send(y, bar0_read(y, BAR0_SCRATCH + 4 * k, 1));
      end
      doorbell_reads(x);
      doorbell_reads(y);
      wait_both_idle(40000, test_name);
      cycles(300);
      monitor.ports[x].log_tx = 0;
      foreach (monitor.ports[x].tx_log_header[i]) begin
        bit [31:0] dw0 = monitor.ports[x].tx_log_header[i][31:0];
        if (dw0[30] && dw0[28:24] == 5'b00000)
          tb_fail($sformatf("%s sent a write in cycle %0d while it was the one-way sender",
                            port_name(x), monitor.ports[x].tx_log_start[i]));
      end
      set_mode(0, x);
      cycles(300);
      doorbell_reads(x);
      wait_both_idle(40000, test_name);
      cycles(200);
    end
    min_tx = 2 * 40;
  endtask

  // The receiver's credits withheld and its TX stalled while the sender's reads are answered:
  // the sender's completions and error requests come exactly as with an idle receiver
  task automatic dr5_burst(int x, ipn_tlp burst[$], output longint starts[$],
                           output bit [95:0] headers[$], output longint errors[$]);
    longint base;
    wait_idle_for(x, 40000, test_name);
    wait_credits_home(x, 20000, "before a burst");
    cycles(300);
    monitor.ports[x].tx_log_start.delete();
    monitor.ports[x].tx_log_header.delete();
    monitor.ports[x].err_log.delete();
    monitor.ports[x].log_tx = 1;
    @(negedge mgmt.clk);
    base = tb_cycle;
    foreach (burst[i]) send(x, burst[i]);
    wait_idle_for(x, 40000, test_name);
    cycles(600);
    monitor.ports[x].log_tx = 0;
    starts.delete();
    errors.delete();
    foreach (monitor.ports[x].tx_log_start[i]) starts.push_back(monitor.ports[x].tx_log_start[i] - base);
    headers = monitor.ports[x].tx_log_header;
    foreach (monitor.ports[x].err_log[i]) errors.push_back(monitor.ports[x].err_log[i] - base);
  endtask

  task automatic test_oneway_dr5();
    bring_up(layout);
    for (int round = 0; round < 2; round++) begin
      int x = round == 0 ? sender : 1 - sender;
      int y = 1 - x;
      ipn_tlp burst[$];
      longint starts[2][$];
      bit [95:0] headers[2][$];
      longint errors[2][$];
      set_mode(1, x);
      rx[x].paced = 0;
      for (int i = 0; i < 32; i++)
        case (i % 4)
          0, 1: burst.push_back(window_read(x));
          2: burst.push_back(bar0_read(x, quiet_bar0_offset(), i < 16 ? 1 : 2));
          default: burst.push_back(window_write(x, 64));
        endcase
      for (int phase = 0; phase < 2; phase++) begin
        if (phase == 1) begin
          for (int c = 0; c < 3; c++) sink[y].withhold[c] = 1;
          sink[y].ready_percent = 0;
          for (int i = 0; i < 60; i++) begin
            send(y, window_write(y));
            if (i % 3 == 0) send(y, window_read(y));
            if (i % 5 == 0) send(y, bar0_read(y, quiet_bar0_offset(), 1));
          end
        end
        dr5_burst(x, burst, starts[phase], headers[phase], errors[phase]);
        foreach (starts[phase][i])
          if (starts[phase][i] > 500)
            tb_fail($sformatf("%s completion %0d left %0d cycles after the burst", port_name(x), i,
                              starts[phase][i]));
      end
      if (starts[0].size() != 24)
        tb_fail($sformatf("%0d completions on %s for 24 requests", starts[0].size(), port_name(x)));
      if (starts[0] != starts[1] || headers[0] != headers[1] || errors[0] != errors[1]) begin
        tb_fail($sformatf("%s output differs with the receiver stalled: %0d and %0d TLPs, %0d and %0d error requests",
                          port_name(x), starts[0].size(), starts[1].size(), errors[0].size(),
                          errors[1].size()));
        foreach (starts[0][i])
          if (i < starts[1].size() && (starts[0][i] != starts[1][i] || headers[0][i] != headers[1][i]))
            $display("  TLP %0d: cycle %0d header %h, then cycle %0d header %h", i, starts[0][i],
                     headers[0][i], starts[1][i], headers[1][i]);
      end
      for (int c = 0; c < 3; c++) sink[y].withhold[c] = 0;
      sink[y].ready_percent = 100;
      rx[x].paced = 1;
      wait_both_idle(40000, test_name);
      set_mode(0, x);
      wait_credits_home(x, 20000, "after one-way mode");
    end
    min_tx = 2 * 2 * 24;
    min_err = 2 * 2 * 16;
  endtask

  // Pacer rate against PACER_CREDITS and PACER_INTERVAL, interval 0 and 1 included: a burst
  // beyond the sender's credits, then an idle sender whose owed credits must come home at the
  // programmed rate. The cap changes once while the pacer runs.
  task automatic test_oneway_pacer();
    int headers[7] = '{4, 1, 2, 8, 16, 3, 5};
    int data[7] = '{64, 16, 8, 128, 4, 48, 80};
    int interval[7] = '{256, 0, 1, 64, 7, 100, 33};
    watchdog_cycles = 500000;
    bring_up(layout);
    for (int round = 0; round < 7; round++) begin
      int x = round % 2 == 0 ? sender : 1 - sender;
      int y = 1 - x;
      int period = interval[round] == 0 ? 1 : interval[round];
      int cap_h = headers[round];
      int cap_d = data[round];
      int ticks;
      longint releases_before;
      set_pacer(headers[round], data[round], interval[round]);
      set_mode(1, x);
      releases_before = monitor.ports[x].release_cycles;
      for (int i = 0; i < 90; i++) begin
        send(x, window_write(x));
        if (i % 9 == 0) send(x, window_read(x));
        if (i % 11 == 0) send(x, bar0_read(x, quiet_bar0_offset(), 1));
        if (i % 5 == 0) send(y, window_write(y));
      end
      if (round == 3) begin
        cycles(300);
        cap_h = 2;
        cap_d = 24;
        axil.write_reg(REG_PACER_CREDITS, cap_h | (cap_d << 12));
      end
      wait_idle_for(x, 40000, test_name);
      ticks = (64 + cap_h - 1) / cap_h;
      if ((1024 + cap_d - 1) / cap_d > ticks) ticks = (1024 + cap_d - 1) / cap_d;
      wait_credits_home(x, (ticks + 4) * period + 1000,
                        $sformatf("pacer %0d headers and %0d data every %0d cycles", cap_h, cap_d,
                                  interval[round]));
      if (monitor.ports[x].release_cycles == releases_before)
        tb_fail($sformatf("no posted credits released to %s in one-way mode", port_name(x)));
      set_mode(0, x);
    end
    min_tx = 7 * 80;
  endtask

  // Overflow drops of the sender's writes and rings count on the receiver only: OVERFLOW_DROP,
  // DROP_COUNT and IRQ_STATUS bit 5, while the sender's counters and error requests do not move.
  // Each ring sets its own bit, so the receiver's DB_STATUS tells which rings were dropped.
  task automatic test_oneway_overflow();
    bring_up(layout);
    for (int round = 0; round < 2; round++) begin
      int x = round == 0 ? sender : 1 - sender;
      int y = 1 - x;
      int first[COUNTER_COUNT];
      int last[COUNTER_COUNT];
      int drops_before;
      int dropped;
      int irq;
      longint errors_before;
      longint sent;
      set_pacer(32, 512, 4);
      set_mode(1, x);
      wait_credits_home(x, 20000, "first the overflow");
      for (int i = 0; i < COUNTER_COUNT; i++) read_counter(x, i, first[i]);
      read_counter(y, CNT_OVERFLOW_DROP, drops_before);
      axil.write_reg(REG_IRQ_STATUS, 1 << 5);
      axil.read(REG_IRQ_STATUS, irq);
      if (irq[5]) tb_fail("IRQ_STATUS bit 5 set before any overflow drop");
      errors_before = monitor.ports[x].err_reqs;
      sink[y].withhold[CLASS_P] = 1;
      sent = rx[x].sent_tlps;
      for (int i = 0; i < 240; i++) begin
        send(x, window_write(x, 256));
        if (i % 15 == 7) send(x, bar0_write(x, BAR0_DB_RING, 32'h1 << (16 * round + i / 15)));
      end
      wait_idle_for(x, 20000, test_name);
      sent = rx[x].sent_tlps - sent;
      cycles(200);
      axil.read(REG_IRQ_STATUS, irq);
      if (!irq[5]) tb_fail("IRQ_STATUS bit 5 clear after overflow drops");
      settle_drops(y, dropped);
      for (int i = 0; i < COUNTER_COUNT; i++) read_counter(x, i, last[i]);
      if (dropped - drops_before <= 0) tb_fail("no overflow drop with the receiver withheld");
      if (last[CNT_FWD_POSTED] - first[CNT_FWD_POSTED] + dropped - drops_before > sent ||
          last[CNT_FWD_POSTED] - first[CNT_FWD_POSTED] + dropped - drops_before < sent - 16)
        tb_fail($sformatf("%0d writes forwarded and %0d writes or rings dropped of %0d and 16 rings",
                          last[CNT_FWD_POSTED] - first[CNT_FWD_POSTED], dropped - drops_before,
                          sent - 16));
      for (int i = 0; i < COUNTER_COUNT; i++)
        if (i != CNT_RX_TLP && i != CNT_FWD_POSTED && i != CNT_ERR_SENT && last[i] != first[i])
          tb_fail($sformatf("sender counter %0d moved from %0d to %0d", i, first[i], last[i]));
      if (monitor.ports[x].err_reqs != errors_before)
        tb_fail($sformatf("%0d error requests on the sender for overflow drops",
                          monitor.ports[x].err_reqs - errors_before));
      axil.write_reg(REG_IRQ_STATUS, 1 << 5);
      axil.read(REG_IRQ_STATUS, irq);
      set_mode(0, x);
      wait_credits_home(x, 20000, "last one-way mode");
    end
    min_tx = 2 * 40;
  endtask

  // The mode switched on, off and between directions under full traffic both ways
  task automatic test_oneway_toggle();
    int modes[12] = '{1, 3, 0, 3, 1, 0, 1, 3, 1, 0, 3, 0};
    int status;
    watchdog_cycles = 600000;
    traffic_done = 0;
    generators = 2;
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      sink[p].ready_percent = $urandom_range(100, 60);
      set_mrrs(p, $urandom_range(2));
    end
    fork
      for (int p = 0; p < 2; p++)
        fork
          automatic int port = p;
          begin
            while (!traffic_done) begin
              case ($urandom_range(9))
                0: random_read(port, 128, 16);
                1: send(port, bar0_read(port, quiet_bar0_offset(), 1));
                2: send(port, window_read(port));
                default: send(port, window_write(port));
              endcase
              while (rx[port].pending.size() > 8) @(negedge mgmt.clk);
            end
            generators--;
          end
        join_none
      begin
        for (int i = 0; i < 12; i++) begin
          cycles($urandom_range(1500, 300));
          if (i % 4 == 2)
            set_pacer($urandom_range(16, 2), $urandom_range(256, 16), $urandom_range(128, 0));
          axil.write_reg(REG_MODE, modes[i]);
          commit(status);
          if (status[1]) tb_fail("one-way commit refused");
        end
        traffic_done = 1;
      end
    join
    while (generators != 0) @(negedge mgmt.clk);
    wait_both_idle(40000, test_name);
    wait_reads(30000);
    for (int p = 0; p < 2; p++) wait_credits_home(p, 30000, "after the last commit");
    min_tx = 1000;
  endtask

  // A receiver overflow in two-way mode, then the overflowing port made the sender of one-way
  // mode. The overflow's credits are owed and leave in order behind the port's queued
  // writes. Unless drained, the receiver withholds its posted credits until after the flip,
  // so they are still owed then and the pacer releases them. Drained, the queue empties in
  // two-way mode first, which releases them before the flip. The model judges every release.
  task automatic test_oneway_after_overflow(bit drained);
    int x = sender;
    int y = 1 - sender;
    int overflows;
    watchdog_cycles = 400000;
    bring_up(layout);
    for (int round = 0; round < 2; round++) begin
      ipn_tlp sent[$];
      axil.write_reg(REG_COUNTERS + 'h80 * x + 4 * CNT_OVERFLOW, 0);
      overrun(x, 120, sent);
      cycles(100);
      read_counter(x, CNT_OVERFLOW, overflows);
      if (overflows == 0) tb_fail($sformatf("round %0d: no receiver overflow", round));
      expect_contained($sformatf("overflow of round %0d", round), 17);
      leave_containment();
      if (drained) begin
        sink[y].withhold[CLASS_P] = 0;
        wait_quiet_from_now(400);
        if (!credits_home(x))
          tb_fail($sformatf("round %0d: %s holds %0d PH and %0d PD credits after the queue drained, expected %0d and %0d",
                            round, port_name(x), credits_held(x, 0), credits_held(x, 1),
                            vif[x].init_ph, vif[x].init_pd));
      end
      set_pacer(2 + 2 * round, 32 + 32 * round, 48 << round);
      set_mode(1, x);
      cycles(300);
      sink[y].withhold[CLASS_P] = 0;
      posted_stream(x, 20);
      posted_stream(y, 10);
      wait_both_idle(40000, test_name);
      wait_credits_home(x, 40000, $sformatf("one-way mode of round %0d", round));
      set_mode(0, x);
      posted_stream(x, 20);
      posted_stream(y, 20);
      wait_both_idle(40000, test_name);
      cycles(300);
    end
    min_tx = 2 * 60;
    min_err = 2;
  endtask

  // Case model_oneway_weak_drain: entry into one-way mode, host sending, while the data of a
  // host read has arrived but cannot be returned because host TX is not ready
  task automatic test_model_oneway_weak_drain();
    int status;
    longint flip_seen;
    bring_up(layout);
    set_mrrs(1, 0);
    for (int round = 0; round < 2; round++) begin
      longint answered = memory[1].completions;
      send(0, window_write(0));
      read(0, 64'h30000 + 64'(256 * round), 64, 4'hF, 4'hF);
      while (memory[1].completions < answered + 2) @(negedge mgmt.clk);
      sink[0].ready_percent = 0;
      cycles(100);
      axil.write_reg(REG_MODE, 1);
      fork
        commit(status);
        begin
          cycles(1500);
          sink[0].ready_percent = 100;
        end
      join
      flip_seen = tb_cycle;
      if (monitor.ports[0].reader_last_cycle < 0 || monitor.ports[0].reader_last_cycle >= flip_seen)
        tb_fail($sformatf("one-way entry finished at cycle %0d, host got its read data at %0d",
                          flip_seen, monitor.ports[0].reader_last_cycle));
      while (reads_open(0) != 0) @(negedge mgmt.clk);
      cycles(200);
      axil.write_reg(REG_MODE, 0);
      commit(status);
      cycles(500);
    end
    if (monitor.ports[0].reader_failed != 0)
      tb_fail($sformatf("host requester got %0d failed reads", monitor.ports[0].reader_failed));
    min_tx = 2 * 4;
  endtask

  // One-way mode switched on while reads of the side about to become the receiver are open. Its
  // pieces are issued on the sender, whose completer holds them. The entry waits until both
  // trackers are empty, and every read ends with its data.
  task automatic test_oneway_entry_reads_open();
    watchdog_cycles = 300000;
    bring_up(layout);
    for (int round = 0; round < 2; round++) begin
      int x = round == 0 ? sender : 1 - sender;
      int y = 1 - x;
      int unsigned hits = ipn_cov_pkg::oneway_entry_reads_open;
      longint failed = monitor.ports[y].reader_failed;
      longint live_at;
      longint released_at;
      memory[x].hold = 1;
      for (int i = 0; i < 8; i++) random_read(y, 64, 64);
      wait_rx_idle(y);
      cycles(300);
      if (reads_open(y) == 0) tb_fail("no read of the receiver open at the entry");
      mode_releasing(x, 600, 2'b01 << x, live_at, released_at);
      if (live_at <= released_at)
        tb_fail($sformatf("one-way entry finished in cycle %0d, before the answers in %0d", live_at,
                          released_at));
      if (reads_open(y) != 0 || monitor.ports[y].reader_failed != failed)
        tb_fail($sformatf("%s requester: %0d reads open and %0d failed after the flip",
                          port_name(y), reads_open(y), monitor.ports[y].reader_failed - failed));
      if (ipn_cov_pkg::oneway_entry_reads_open == hits)
        tb_fail($sformatf("round %0d: oneway_entry_reads_open not hit", round));
      posted_stream(x, 10);
      wait_both_idle(40000, test_name);
      set_mode(0, x);
    end
    $display("COVER oneway_entry_reads_open %0d", ipn_cov_pkg::oneway_entry_reads_open);
    min_tx = 2 * 16;
  endtask

  // Register writes around a port reset

  // The partner of dest keeps its posted credits, and one-DW writes of the other port use up
  // exactly what is left of them, so none stays queued
  task automatic exhaust_partner(int dest);
    int writer = 1 - dest;
    int room;
    int waited = 0;
    sink[dest].withhold[CLASS_P] = 1;
    room = (sink[dest].limit[CRED_PH] - sink[dest].consumed[CRED_PH]) & 'hFFF;
    for (int i = 0; i < room; i++) send(writer, window_write(writer, 4, 1));
    wait_rx_idle(writer);
    while (credit_fits(sink[dest].limit[CRED_PH], sink[dest].consumed[CRED_PH], 1, 12) &&
           waited < 4000) begin
      @(negedge mgmt.clk);
      waited++;
    end
    if (credit_fits(sink[dest].limit[CRED_PH], sink[dest].consumed[CRED_PH], 1, 12))
      tb_fail($sformatf("%s partner still grants posted credits", port_name(dest)));
    cycles(50);
  endtask

  function automatic void expect_scratch(ipn_tlp tlp, int port, bit [31:0] value, string what);
    bit [31:0] data;
    if (answered(tlp, port, data) < 0)
      tb_fail($sformatf("%s: the read from %s was never answered", what, port_name(port)));
    else if (data != value)
      tb_fail($sformatf("%s: %s read %08h, expected %08h", what, port_name(port), data, value));
  endfunction

  // The sender X writes SCRATCH0 while its 64-byte write waits for Y's partner, then X's port
  // is reset. Y's own write waits for X's partner, and X's register write waits behind X's
  // data, so a commit into one-way mode from X stays between its filter and its flip until the
  // reset discards them.
  task automatic entry_reset_round(bit entering);
    int x = sender;
    int y = 1 - sender;
    bit [31:0] old = 32'h0D1D_0040 + 32'(entering);
    bit [31:0] value = 32'hF1A6_0040 + 32'(entering);
    string what = $sformatf("SCRATCH0 of %s, reset of %s %s", port_name(x), port_name(x),
                            entering ? "while the entry filters" : "without a commit");
    ipn_tlp block;
    ipn_tlp held;
    ipn_tlp reads[2];
    int forwarded_before;
    int forwarded_after;
    int discards_before;
    int discards_after;
    int expected;
    int status;

    send(x, bar0_write(x, BAR0_SCRATCH, old));
    wait_all_idle();
    cycles(100);

    exhaust_partner(x);
    exhaust_partner(y);
    log_words(1);
    held = block_write(y);
    send(y, held);
    block = block_write(x);
    send(x, block);
    wait_all_idle();
    cycles(50);
    read_counter(y, CNT_FWD_POSTED, forwarded_before);
    forwarded_after = forwarded_before;

    if (entering) begin
      int drops_before;
      int dropped;
      axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b1}));
      read_counter(y, CNT_DROP_POSTED, drops_before);
      commit_start();

      // Until the entry filters Y, its writes queue behind the held one
      dropped = drops_before;
      for (int i = 0; i < 20 && dropped == drops_before; i++) begin
        send(y, window_write(y, 4, 1));
        wait_rx_idle(y);
        cycles(100);
        read_counter(y, CNT_DROP_POSTED, dropped);
      end
      if (dropped == drops_before)
        tb_fail($sformatf("%s: the entry never filtered %s", what, port_name(y)));
      read_counter(y, CNT_FWD_POSTED, forwarded_after);
    end

    send(x, bar0_write(x, BAR0_SCRATCH, value));
    wait_rx_idle(x);
    cycles(100);
    if (entering) begin
      axil.read(REG_COMMIT_STATUS, status);
      if (!status[0])
        tb_fail($sformatf("%s: the commit went live before the reset", what));
    end
    read_counter(x, CNT_RESET_DISCARD, discards_before);
    port_reset(x, 4);
    cycles(50);
    sink[x].withhold[CLASS_P] = 0;
    sink[y].withhold[CLASS_P] = 0;
    if (entering) begin
      commit_wait(status);
      if (status[1]) tb_fail($sformatf("%s: the commit was refused", what));
    end
    cycles(300);

    for (int p = 0; p < 2; p++) begin
      reads[p] = probe(p, BAR0_SCRATCH);
      send(p, reads[p]);
    end
    wait_all_idle();
    cycles(300);
    for (int p = 0; p < 2; p++) expect_scratch(reads[p], p, old, what);
    if (write_left(y, direct_target(x, block.addr)) >= 0)
      tb_fail($sformatf("%s: the 64-byte write of %s left %s", what, port_name(x), port_name(y)));
    if (write_left(x, direct_target(y, held.addr)) >= 0)
      tb_fail($sformatf("%s: the held write of %s left %s", what, port_name(y), port_name(x)));

    // The reset discards X's block, Y's held write and Y's writes forwarded before the filter
    read_counter(x, CNT_RESET_DISCARD, discards_after);
    expected = 2 + (forwarded_after - forwarded_before);
    if (discards_after - discards_before != expected)
      tb_fail($sformatf("%s: RESET_DISCARD of %s rose by %0d, expected %0d", what, port_name(x),
                        discards_after - discards_before, expected));
    log_words(0);
  endtask

  // Case scratch_oneway_entry_reset: a register write of the sender decided while the entry
  // filters waits behind the sender's data like one without a commit, so a reset of the sender
  // discards it with that data in both rounds.
  task automatic test_scratch_oneway_entry_reset();
    bring_up(layout);
    entry_reset_round(0);
    entry_reset_round(1);
    min_tx = 2 * 66;
  endtask

  // Cases scratch_oneway_behind_data and scratch_oneway_behind_data_reset. The sender X writes
  // SCRATCH10 behind its own 64-byte write, which Y's partner holds, while a commit into
  // one-way mode from X filters Y. Y's 64-byte write toward X holds the flip as well. The
  // register write must wait for X's data, and the flip must wait for the register write. A
  // reset of X discards the data and the register write together.
  task automatic scratch_behind_data(bit reset);
    localparam int SCRATCH10 = BAR0_SCRATCH + 'h28;
    int x = sender;
    int y = 1 - sender;
    bit [31:0] old = 32'h0DD0_0000;
    bit [31:0] value = 32'hF1A6_0020;
    string what = $sformatf("SCRATCH10 of %s behind its data%s", port_name(x),
                            reset ? $sformatf(", reset of %s", port_name(x)) : "");
    ipn_tlp block;
    ipn_tlp held;
    ipn_tlp early;
    ipn_tlp reads[2];
    bit [31:0] data;
    longint answer_at;
    longint block_at;
    int drops_before;
    int drops_after;
    int discards_before;
    int discards_after;
    int status;

    bring_up(layout);
    send(x, bar0_write(x, SCRATCH10, old));
    wait_all_idle();
    cycles(100);

    // Each side's 64-byte write waits for the other side's partner
    exhaust_partner(x);
    held = block_write(y);
    send(y, held);
    exhaust_partner(y);
    block = block_write(x);
    send(x, block);
    wait_all_idle();
    cycles(50);
    log_words(1);

    axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b1}));
    commit_start();
    cycles(800);
    axil.read(REG_COMMIT_STATUS, status);
    if (!status[0]) tb_fail($sformatf("%s: the commit went live with both writes held", what));
    read_counter(y, CNT_DROP_POSTED, drops_before);
    send(y, window_write(y, 4, 1));
    wait_rx_idle(y);
    cycles(100);
    read_counter(y, CNT_DROP_POSTED, drops_after);
    if (drops_after != drops_before + 1)
      tb_fail($sformatf("%s: DROP_POSTED of %s rose by %0d, expected 1 while the entry filters",
                        what, port_name(y), drops_after - drops_before));

    read_counter(x, CNT_RESET_DISCARD, discards_before);
    send(x, bar0_write(x, SCRATCH10, value));
    wait_rx_idle(x);
    if (reset) begin
      cycles(60);
      port_reset(x, 4);
      cycles(50);
      sink[x].withhold[CLASS_P] = 0;
      sink[y].withhold[CLASS_P] = 0;
    end else begin
      // X's own read executes only once the register write has taken effect
      early = probe(x, SCRATCH10);
      send(x, early);
      cycles(60);
      sink[x].withhold[CLASS_P] = 0;
      cycles(400);
      axil.read(REG_COMMIT_STATUS, status);
      if (!status[0])
        tb_fail($sformatf("%s: the commit went live while the register write waited", what));
      sink[y].withhold[CLASS_P] = 0;
    end
    commit_wait(status);
    if (status[1]) tb_fail($sformatf("%s: the commit was refused", what));
    cycles(300);

    for (int p = 0; p < 2; p++) begin
      reads[p] = probe(p, SCRATCH10);
      send(p, reads[p]);
    end
    wait_all_idle();
    cycles(300);
    for (int p = 0; p < 2; p++) expect_scratch(reads[p], p, reset ? old : value, what);

    block_at = write_started(y, direct_target(x, block.addr));
    if (reset) begin
      if (block_at >= 0)
        tb_fail($sformatf("%s: the 64-byte write of %s left %s", what, port_name(x), port_name(y)));
      if (write_left(x, direct_target(y, held.addr)) >= 0)
        tb_fail($sformatf("%s: the held write of %s left %s", what, port_name(y), port_name(x)));
      read_counter(x, CNT_RESET_DISCARD, discards_after);
      if (discards_after - discards_before != 2)
        tb_fail($sformatf("%s: RESET_DISCARD of %s rose by %0d, expected 2", what, port_name(x),
                          discards_after - discards_before));
    end else begin
      answer_at = answered(early, x, data);
      if (block_at < 0)
        tb_fail($sformatf("%s: the 64-byte write of %s never left %s", what, port_name(x),
                          port_name(y)));
      else if (answer_at >= 0 && answer_at <= block_at)
        tb_fail($sformatf("%s: read answered in cycle %0d, before the 64-byte write left in %0d",
                          what, answer_at, block_at));
      expect_scratch(early, x, value, $sformatf("%s, read sent behind the write", what));
      if (write_left(x, direct_target(y, held.addr)) < 0)
        tb_fail($sformatf("%s: the held write of %s never left %s", what, port_name(y),
                          port_name(x)));
    end
    log_words(0);
    min_tx = 60;
  endtask

  // Case oneway_exit_scratch: the sender X keeps writing SCRATCH5 with rising values between
  // writes of up to 256 bytes while a commit leaves one-way mode. X's queue is full of one-DW
  // writes that Y's partner holds, so the writes before the flip find no room, and Y's partner
  // lets go a few cycles after the COMMIT write so that the flip falls among X's writes. The
  // seed moves the COMMIT write and the release. X's reads in between return at least the
  // last value written before them and never go back, and both ports read the last value at
  // the end.
  task automatic test_oneway_exit_scratch();
    localparam int SCRATCH5 = BAR0_SCRATCH + 'h14;
    localparam int WRITES = 48;
    int x = sender;
    int y = 1 - sender;
    int commit_at = 8 + $urandom_range(7);
    int release_delay = $urandom_range(40);
    bit [31:0] base = 32'h5CA0_0000;
    longint starts[int];
    longint flip_at = -1;
    longint near;
    ipn_tlp probes[$];
    int probe_after[$];
    ipn_tlp watches[$];
    ipn_tlp reads[2];
    bit [31:0] data;
    bit [31:0] last_seen = base;
    int status;

    bring_up(layout);
    set_pacer(64, 1024, 16);
    send(x, bar0_write(x, SCRATCH5, base));
    wait_all_idle();
    cycles(100);
    set_mode(1, x);
    exhaust_partner(y);
    for (int i = 0; i < 64; i++) send(x, window_write(x, 4, 1));
    wait_rx_idle(x);
    cycles(300);
    log_words(1);
    $display("oneway_exit_scratch: COMMIT before write %0d, %s's partner lets go %0d cycles later",
             commit_at, port_name(y), release_delay);

    for (int k = 1; k <= WRITES; k++) begin
      if (k == commit_at)
        fork
          begin
            axil.write_reg(REG_MODE, 0);
            commit_start();
            fork
              begin
                cycles(release_delay);
                sink[y].withhold[CLASS_P] = 0;
              end
            join_none
            while (mgmt.irq !== 1'b1) @(negedge mgmt.clk);
            flip_at = tb_cycle;
          end
        join_none
      send(x, window_write(x, 256, 64));
      send(x, bar0_write(x, SCRATCH5, base + 32'(k)));
      wait_rx_idle(x);
      starts[k] = rx[x].last_start_cycle;
      if (k % 4 == 0) begin
        probes.push_back(probe(x, SCRATCH5));
        probe_after.push_back(k);
        send(x, probes[$]);
      end
      if (k % 4 == 2) begin
        watches.push_back(probe(y, SCRATCH5));
        send(y, watches[$]);
      end
    end
    commit_wait(status);
    if (status[1]) tb_fail("oneway_exit_scratch: the commit was refused");
    drain();

    for (int p = 0; p < 2; p++) begin
      reads[p] = probe(p, SCRATCH5);
      send(p, reads[p]);
    end
    wait_all_idle();
    cycles(300);
    for (int p = 0; p < 2; p++)
      expect_scratch(reads[p], p, base + 32'(WRITES), "oneway_exit_scratch, last value");
    foreach (probes[i]) begin
      if (answered(probes[i], x, data) < 0) begin
        tb_fail($sformatf("oneway_exit_scratch: the read after write %0d was never answered",
                          probe_after[i]));
        continue;
      end
      if (data < base + 32'(probe_after[i]) || data > base + 32'(WRITES) || data < last_seen)
        tb_fail($sformatf("oneway_exit_scratch: the read after write %0d returned %08h after %08h",
                          probe_after[i], data, last_seen));
      if (data > last_seen) last_seen = data;
    end

    // Y sees X's writes in order too
    last_seen = base;
    foreach (watches[i]) begin
      if (answered(watches[i], y, data) < 0) begin
        tb_fail($sformatf("oneway_exit_scratch: read %0d of %s was never answered", i,
                          port_name(y)));
        continue;
      end
      if (data < last_seen || data > base + 32'(WRITES))
        tb_fail($sformatf("oneway_exit_scratch: read %0d of %s returned %08h after %08h", i,
                          port_name(y), data, last_seen));
      if (data > last_seen) last_seen = data;
    end

    // The writes whose start beat came within the decision time before the flip
    near = 0;
    foreach (starts[k])
      if (flip_at >= 0 && starts[k] < flip_at && starts[k] >= flip_at - 8) begin
        near++;
        $display("oneway_exit_scratch: write %0d started %0d cycles before the flip in cycle %0d",
                 k, flip_at - starts[k], flip_at);
      end
    if (flip_at < 0) tb_fail("oneway_exit_scratch: irq never showed the flip");
    $display("COVER oneway_exit_scratch_near_flip %0d", near);
    log_words(0);
    min_tx = 64;
  endtask


  // Entries that the new sender's register writes must not hold

  // Shared with the traffic processes of these tests
  int stream_writes;
  longint stream_until;
  int mask_writes;
  ipn_tlp mask_check;
  bit [63:0] mask_ahead;

  // The sender's DB_MASK set to a value and read back, with the bridge idle before and after.
  // The TX word log is on from here.
  task automatic mask_baseline(int x, bit [31:0] value);
    ipn_tlp check;
    log_words(1);
    send(x, bar0_write(x, BAR0_DB_MASK, value));
    check = probe(x, BAR0_DB_MASK);
    send(x, check);
    wait_all_idle();
    cycles(200);
    expect_scratch(check, x, value, $sformatf("DB_MASK of %s before the entry", port_name(x)));
  endtask

  // MODE and COMMIT for an entry from x. The COMMIT write is offered right after a falling
  // edge with no write response pending, so it is accepted in the cycle returned. With every
  // above zero, x writes its DB_MASK in every that many cycles for length cycles from that
  // cycle on.
  task automatic entry_start(int x, int every, int length, output longint accepted,
                             output int commits_before);
    int status;
    axil.read(REG_COMMIT_STATUS, status);
    commits_before = (status >> 16) & 'hFFFF;
    axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b1}));
    axil.write_reg(REG_IRQ_STATUS, 1);
    @(negedge mgmt.clk);
    accepted = tb_cycle;
    if (every > 0) begin
      longint first = accepted;
      generators = 1;
      fork
        begin
          for (longint at = first; at < first + length; at += every) begin
            while (tb_cycle < at) @(negedge mgmt.clk);
            send(x, bar0_write(x, BAR0_DB_MASK, 32'hFFFF_FFFF));
            mask_writes++;
          end
          generators--;
        end
      join_none
    end
    axil.write_reg(REG_COMMIT, 1);
  endtask

  // The flip is the first cycle with irq high (only the commit-done interrupt is enabled). The
  // sender's cycles with RX ready low up to then are counted.
  task automatic entry_finish(int x, longint accepted, int commits_before, int limit,
                              output longint flip, output int held);
    int status;
    int waited = 0;
    held = 0;
    while (mgmt.irq !== 1'b1 && waited < limit) begin
      if (vif[x].rst_n && mgmt.rst_n && vif[x].rx_ready !== 1'b1) held++;
      @(negedge mgmt.clk);
      waited++;
    end
    flip = mgmt.irq === 1'b1 ? tb_cycle : -1;
    if (flip < 0) begin
      tb_fail($sformatf("entry from %s: not live %0d cycles after the COMMIT write of cycle %0d",
                        port_name(x), waited, accepted));
    end else begin
      $display("PERF oneway_entry sender=%s accepted=%0d flip=%0d cycles=%0d rx_held=%0d",
               port_name(x), accepted, flip, flip - accepted, held);
      if (flip - accepted > 2000)
        tb_fail($sformatf("entry from %s went live %0d cycles after its COMMIT write, expected 2000 at most",
                          port_name(x), flip - accepted));
      if (vif[x].rx_ready !== 1'b1)
        tb_fail($sformatf("%s RX ready low in the flip cycle", port_name(x)));
    end
    commit_wait(status);
    if (status[1] || ((status >> 16) & 'hFFFF) != ((commits_before + 1) & 'hFFFF))
      tb_fail($sformatf("entry from %s: COMMIT_STATUS reads %08h after the flip, %0d commits before",
                        port_name(x), status, commits_before));
  endtask

  // X's window writes whose start beat came before the flip must lead Y's posted writes, in
  // their order
  function automatic void expect_sent_before(int x, longint flip);
    int y = 1 - x;
    bit [63:0] expected[$];
    bit [63:0] seen[$];
    foreach (monitor.ports[x].rx_log_head[i]) begin
      bit [127:0] head = monitor.ports[x].rx_log_head[i];
      bit [31:0] dw0 = head[31:0];
      bit [63:0] addr = dw0[29] ? {head[95:64], head[127:96]} : {32'h0, head[95:64]};
      if (monitor.ports[x].rx_log_start[i] >= flip) break;
      if (dw0[31:30] == 2'b01 && dw0[28:24] == 5'b00000 && bar_decode(x, addr) == 3'b010)
        expected.push_back(direct_target(x, addr));
    end
    foreach (monitor.ports[y].word_head[i]) begin
      bit [127:0] head = monitor.ports[y].word_head[i];
      bit [31:0] dw0 = head[31:0];
      if (dw0[31:30] == 2'b01 && dw0[28:24] == 5'b00000)
        seen.push_back(dw0[29] ? {head[95:64], head[127:96]} : {32'h0, head[95:64]});
    end
    $display("%s sent %0d window writes before the flip, %s sent %0d writes", port_name(x),
             expected.size(), port_name(y), seen.size());
    if (expected.size() == 0) tb_fail($sformatf("%s sent no write before the flip", port_name(x)));
    if (seen.size() < expected.size())
      tb_fail($sformatf("%0d of the %0d writes %s sent before the flip left %s", seen.size(),
                        expected.size(), port_name(x), port_name(y)));
    foreach (expected[i]) begin
      if (i >= seen.size()) break;
      if (seen[i] != expected[i]) begin
        tb_fail($sformatf("write %0d on %s went to %h, expected %h", i, port_name(y), seen[i],
                          expected[i]));
        break;
      end
    end
  endfunction

  // Case oneway_entry_traffic: the new sender X sends 256-byte writes toward Y through its direct
  // window as fast as its credits allow, so its queue fills, and writes its own DB_MASK every 200
  // cycles, so a register write always waits behind its data. Both TX streams are ready in 9 of
  // 10 cycles and no read is open. A commit into one-way mode from X 1,500 cycles in must go live
  // within 2,000 cycles of its COMMIT write, and X goes on for 4,500 cycles after that write.
  task automatic test_oneway_entry_traffic();
    localparam int BEFORE = 1500;
    localparam int AFTER = 4500;
    localparam int MASK_PERIOD = 200;
    int x = sender;
    int y = 1 - sender;
    int commits_before;
    int held;
    longint accepted;
    longint flip;
    longint answer_at;
    longint ahead_at;
    bit [31:0] data;
    ipn_tlp check;

    bring_up(layout);
    mask_baseline(x, 32'h0);
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 90;
    rx[x].paced = 0;
    monitor.ports[x].log_rx = 1;
    monitor.ports[x].rx_log_start.delete();
    monitor.ports[x].rx_log_head.delete();
    stream_writes = 0;
    stream_until = -1;
    mask_writes = 0;
    generators = 1;

    fork
      begin
        longint next_mask = tb_cycle + MASK_PERIOD;
        ipn_tlp last_write;
        while (stream_until < 0 || tb_cycle < stream_until) begin
          if (tb_cycle >= next_mask) begin
            send(x, bar0_write(x, BAR0_DB_MASK, 32'hFFFF_FFFF));
            mask_writes++;
            next_mask += MASK_PERIOD;

            // A read right behind the fourth mask write, with the queue nearly full
            if (mask_writes == 4) begin
              mask_check = probe(x, BAR0_DB_MASK);
              send(x, mask_check);
              mask_ahead = direct_target(x, last_write.addr);
            end
          end
          if (rx[x].pending.size() == 0) begin
            last_write = mem_write(x, bar2_base[x] + 64'(256 * (stream_writes % 4096)), 64, 4'hF,
                                   4'hF);
            send(x, last_write);
            stream_writes++;
          end
          @(negedge mgmt.clk);
        end
        generators--;
      end
    join_none

    cycles(BEFORE);
    entry_start(x, 0, 0, accepted, commits_before);
    stream_until = accepted + AFTER;
    entry_finish(x, accepted, commits_before, AFTER + 3000, flip, held);
    if (flip >= 0 && held == 0)
      tb_fail($sformatf("entry from %s never held its RX stream, with its register writes queued",
                        port_name(x)));
    while (generators != 0) @(negedge mgmt.clk);
    wait_idle_for(x, 40000, test_name);
    cycles(400);
    check = probe(x, BAR0_DB_MASK);
    send(x, check);
    wait_all_idle();
    cycles(300);
    expect_scratch(check, x, 32'hFFFF_FFFF, "DB_MASK after the flip");
    $display("oneway_entry_traffic: %0d window writes and %0d mask writes", stream_writes,
             mask_writes);

    // The read behind the fourth mask write returns it, and only after the data ahead of it
    expect_scratch(mask_check, x, 32'hFFFF_FFFF, "DB_MASK read behind the fourth mask write");
    answer_at = answered(mask_check, x, data);
    ahead_at = write_started(y, mask_ahead);
    if (ahead_at < 0)
      tb_fail("the write ahead of the fourth mask write never left");
    else if (answer_at >= 0 && answer_at <= ahead_at)
      tb_fail($sformatf("DB_MASK read answered in cycle %0d, before the write ahead of the mask write started in %0d",
                        answer_at, ahead_at));

    expect_sent_before(x, flip >= 0 ? flip : tb_cycle);
    monitor.ports[x].log_rx = 0;
    log_words(0);
    rx[x].paced = 1;
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 100;
    set_mode(0, x);
    wait_credits_home(x, 20000, "after one-way mode");
    min_tx = 200;
  endtask

  // Case oneway_entry_mask_stream: from the COMMIT write of an entry into one-way mode from X on,
  // X writes its DB_MASK in every +mask_every= cycle (4 by default) for 3,500 cycles, with no other
  // traffic. The commit must go live within 2,000 cycles, and the value must read back.
  task automatic test_oneway_entry_mask_stream();
    localparam int STREAM = 3500;
    int x = sender;
    int every = 4;
    int commits_before;
    int held;
    longint accepted;
    longint flip;
    ipn_tlp check;
    void'($value$plusargs("mask_every=%d", every));
    if (every < 1) every = 1;
    bring_up(layout);
    mask_baseline(x, 32'h0);
    mask_writes = 0;

    // After the flip the pacer lets one write in 4 cycles through. Writes in every cycle then
    // wait at the controller, which keeps the writes the register model must track within its
    // 1,024 entries.
    set_pacer(1, 1, 4);
    entry_start(x, every, STREAM, accepted, commits_before);
    entry_finish(x, accepted, commits_before, STREAM + 3000, flip, held);
    $display("COVER oneway_entry_mask_stream every=%0d rx_held=%0d", every, held);
    while (generators != 0) @(negedge mgmt.clk);
    wait_idle_for(x, 40000, test_name);
    cycles(300);
    check = probe(x, BAR0_DB_MASK);
    send(x, check);
    wait_all_idle();
    cycles(300);
    expect_scratch(check, x, 32'hFFFF_FFFF, "DB_MASK after the stream");
    $display("oneway_entry_mask_stream: %0d mask writes, one every %0d cycles", mask_writes, every);
    log_words(0);
    set_mode(0, x);
    wait_credits_home(x, 20000, "after one-way mode");
    min_rx = mask_writes;
  endtask
endclass
