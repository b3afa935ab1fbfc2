// Resets in mid-traffic
class ipn_tests_reset extends ipn_env;

  static function bit owns(string name);
    return name inside {"reset_global", "reset_host", "reset_secure", "dr2", "read_reset_host",
                        "read_reset_secure", "commit_reset_port", "commit_reset_global",
                        "doorbell_reset_host", "doorbell_reset_secure", "audit_reset_host",
                        "audit_reset_secure", "audit_reset_global", "oneway_reset_global",
                        "oneway_reset_host", "oneway_reset_secure", "reset_discard_sweep",
                        "reset_discard_pieces",
                        "axil_reset_ready",
                        "reset_one_cycle_global", "reset_one_cycle_host",
                        "reset_one_cycle_secure", "reset_one_cycle_commit",
                        "reset_one_cycle_random"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "reset_global": test_reset_global();
      "reset_host": test_reset_port(PORT_HOST);
      "reset_secure": test_reset_port(PORT_SECURE);
      "dr2": test_dr2();
      "read_reset_host": test_read_reset(PORT_HOST);
      "read_reset_secure": test_read_reset(PORT_SECURE);
      "commit_reset_port": test_commit_reset_port();
      "commit_reset_global": test_commit_reset_global();
      "doorbell_reset_host": test_doorbell_reset(PORT_HOST);
      "doorbell_reset_secure": test_doorbell_reset(PORT_SECURE);
      "audit_reset_host": test_audit_reset(PORT_HOST);
      "audit_reset_secure": test_audit_reset(PORT_SECURE);
      "audit_reset_global": test_audit_reset(2);
      "oneway_reset_global": test_oneway_reset(2);
      "oneway_reset_host": test_oneway_reset(PORT_HOST);
      "oneway_reset_secure": test_oneway_reset(PORT_SECURE);
      "reset_discard_sweep": test_reset_discard_sweep();
      "reset_discard_pieces": test_reset_discard_pieces();
      "axil_reset_ready": test_axil_reset_ready();
      "reset_one_cycle_global": test_reset_one_cycle(2);
      "reset_one_cycle_host": test_reset_one_cycle(PORT_HOST);
      "reset_one_cycle_secure": test_reset_one_cycle(PORT_SECURE);
      "reset_one_cycle_commit": test_reset_one_cycle_commit();
      "reset_one_cycle_random": test_reset_one_cycle_random();
      default: super.run_test(name);
    endcase
  endtask

  // Global reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_global();
    int data;
    bring_up(layout);
    for (int round = 0; round < 3; round++) begin
      posted_both(200);
      cycles($urandom_range(400, 50));
      @(negedge mgmt.clk);
      mgmt.rst_n <= 1'b0;
      cycles($urandom_range(30, 8));
      for (int p = 0; p < 2; p++) begin
        rx[p].pending.delete();
        send(p, bar0_read(p, 'hC, 1));
        send(p, window_write(p));
      end
      mgmt.rst_n <= 1'b1;
      axil.read(REG_ID, data);
      axil.read(REG_COMMIT_STATUS, data);
      wait_all_idle();
      set_layout(layout);
      commit_windows();
    end
    posted_both(200);
    min_tx = 400;
    min_rx = 400;
  endtask

  // One port reset in mid-traffic, then traffic through it in the first cycle after
  task automatic test_reset_port(int port);
    int other = 1 - port;
    bring_up(layout);
    for (int round = 0; round < 4; round++) begin
      posted_both(150);
      for (int i = 0; i < 10; i++) send(port, bar0_read(port, quiet_bar0_offset(), 1));
      cycles($urandom_range(500, 20));
      @(negedge mgmt.clk);
      vif[port].rst_n <= 1'b0;
      if (round % 2) sink[other].ready_percent = 20;
      cycles($urandom_range(40, 1));
      rx[port].pending.delete();
      send(port, bar0_read(port, 'hC, 1));
      send(port, window_write(port));
      send(other, window_write(other));
      vif[port].rst_n <= 1'b1;
      sink[other].ready_percent = 100;
      posted_stream(port, 50);
      posted_stream(other, 50);
      wait_all_idle();
      cycles(300);
    end
    min_tx = 800;
    min_rx = 1000;
  endtask

  // Port reset with full queues, then a full credit burst right after it
  task automatic test_dr2();
    bring_up(layout);
    for (int round = 0; round < 4; round++) begin
      int port = round % 2;
      int other = 1 - port;
      bit reset_ingress = round < 2;
      int victim = reset_ingress ? port : other;
      sink[other].withhold[CLASS_P] = 1;
      for (int i = 0; i < 64; i++) send(port, window_write(port, 256, 64));
      posted_stream(other, 30);
      wait_rx_idle(port);
      cycles(100);
      @(negedge mgmt.clk);
      vif[victim].rst_n <= 1'b0;
      cycles($urandom_range(20, 2));
      rx[victim].pending.delete();
      for (int i = 0; i < 64; i++) send(port, window_write(port, 256, 64));
      vif[victim].rst_n <= 1'b1;
      cycles(50);
      sink[other].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(500);
    end
    min_tx = 4 * 64;
    min_rx = 4 * 128;
  endtask

  // Port reset with reads outstanding both ways in mid-traffic, then an access in the first
  // cycle after it
  task automatic test_read_reset(int port);
    int other = 1 - port;
    bring_up(layout);
    set_timeout(50, 20);
    for (int p = 0; p < 2; p++) set_mrrs(p, 1);
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < 2; p++) memory[p].delay_max = 40 + 100 * (round % 2);
      fork
        for (int i = 0; i < 40; i++) begin
          random_read(0, 256, 64);
          if (i % 4 == 0) send(0, window_write(0));
        end
        for (int i = 0; i < 40; i++) begin
          random_read(1, 256, 64);
          if (i % 4 == 0) send(1, window_write(1));
        end
      join
      cycles($urandom_range(200, 10));
      @(negedge mgmt.clk);
      vif[port].rst_n <= 1'b0;
      cycles($urandom_range(30, 2));
      rx[port].pending.delete();
      forget_reads(port);
      send(port, reader_read(port, 64'h200, 4, 4'hF, 4'hF));
      reads_sent[port]++;
      send(port, bar0_read(port, 'hC, 1));
      send(other, reader_read(other, 64'h400, 2, 4'hF, 4'hF));
      reads_sent[other]++;
      vif[port].rst_n <= 1'b1;
      cycles(1);
      wait_all_idle();
      wait_reads(20000);
      cycles(1200);
    end
    min_tx = 200;
  endtask

  // Port reset in the middle of a commit that waits for reads toward the reset port and
  // from it, then traffic in the first cycle after the reset
  task automatic test_commit_reset_port();
    int status;
    bring_up(layout);
    for (int round = 0; round < 4; round++) begin
      int requester = round % 2;
      int completer = 1 - requester;
      int reset_port = round < 2 ? completer : requester;
      memory[completer].hold = 1;
      for (int i = 0; i < 6; i++) random_read(requester, 256);
      posted_stream(requester, 30);
      cycles(200);
      move_target(requester);
      program_window(requester);
      commit_start();
      reset_point(40, 300);
      vif[reset_port].rst_n <= 1'b0;
      cycles($urandom_range(30, 4));
      rx[reset_port].pending.delete();
      send(reset_port, bar0_read(reset_port, 'hC, 1));
      send(reset_port, window_write(reset_port));
      send(1 - reset_port, window_write(1 - reset_port));
      vif[reset_port].rst_n <= 1'b1;
      if (reset_port == requester) forget_reads(requester);
      cycles(20);
      memory[completer].hold = 0;
      commit_wait(status);
      if (status[1]) tb_fail("commit refused");
      posted_stream(0, 40);
      posted_stream(1, 40);
      wait_all_idle();
      wait_reads(30000);
      cycles(200);
    end
    min_tx = 300;
  endtask

  // Global reset in the middle of a commit, then an access in the first cycle after it
  task automatic test_commit_reset_global();
    int data;
    bring_up(layout);
    for (int round = 0; round < 3; round++) begin
      memory[1].hold = 1;
      for (int i = 0; i < 4; i++) random_read(0, 256);
      posted_both(80);
      move_target(0);
      program_window(0);
      commit_start();
      reset_point(20, 200);
      mgmt.rst_n <= 1'b0;
      cycles($urandom_range(20, 4));
      for (int p = 0; p < 2; p++) begin
        rx[p].pending.delete();
        send(p, bar0_read(p, 'hC, 1));
        send(p, window_write(p));
        send(p, window_read(p));
      end
      memory[1].hold = 0;
      forget_reads(0);
      mgmt.rst_n <= 1'b1;
      axil.read(REG_COMMIT_STATUS, data);
      axil.read(REG_ID, data);
      wait_all_idle();
      set_layout(layout);
      for (int p = 0; p < 2; p++) program_window(p);
      axil.write_reg(REG_IRQ_ENABLE, 1);
      commit_expect(0);
      posted_both(60);
      wait_all_idle();
      wait_reads(30000);
    end
    min_tx = 200;
  endtask

  // Port reset in mid-traffic with doorbells set and vectors owed, and an access in the first
  // cycle after it
  task automatic test_doorbell_reset(int port);
    int other = 1 - port;
    doorbell_bring_up();
    for (int round = 0; round < 4; round++) begin
      msix_config(port, 1, 1, 1);
      send(port, bar0_write(port, BAR0_DB_MASK, 32'h0));
      wait_all_idle();
      cycles(40);
      fork
        posted_stream(other, 40);
        posted_stream(port, 40);
        for (int n = 0; n < 32; n++) send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << n));
      join
      cycles($urandom_range(300, 20));
      @(negedge mgmt.clk);
      vif[port].rst_n <= 1'b0;
      cycles($urandom_range(30, 1));
      rx[port].pending.delete();
      send(port, bar0_read(port, BAR0_DB_STATUS, 2));
      send(port, bar0_read(port, BAR0_MSIX_PBA, 1));
      send(port, bar0_read(port, BAR0_MSIX_TABLE + 16 * round, 2));
      send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << round));
      vif[port].rst_n <= 1'b1;
      msix_config(port, 1, 0, 1);
      wait_all_idle();
      cycles(200);
      doorbell_reads(port);
      msix_program(port);
      send(port, bar0_write(port, BAR0_DB_MASK, 32'h0));
      wait_all_idle();
      cycles(100);
      for (int n = 0; n < 32; n += 5) send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << n));
      wait_all_idle();
      cycles(300);
      doorbell_reads(port);
      send(port, bar0_write(port, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      wait_all_idle();
      cycles(100);
    end
    min_tx = 4 * 40;
    min_rx = 4 * 100;
  endtask

  // One reset while both ports fill the log, and an access in the first cycle after it. A port
  // reset keeps the log, so the other port's records are all there and the reset port's form an
  // ordered subsequence. Discard records add up to the port's RESET_DISCARD.
  task automatic test_audit_reset(int which);
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    audit_flush();
    for (int round = 0; round < 3; round++) begin
      ipn_tlp sent[2][$];
      audit_record_t records[$];
      int held;
      int dropped;
      int port = which == 2 ? 0 : which;
      int other = 1 - port;
      for (int i = 0; i < 100; i++)
        for (int p = 0; p < 2; p++) sent[p].push_back(audit_malformed(p));
      sink[port].withhold[CLASS_P] = 1;
      posted_stream(other, 40, 64);
      wait_all_idle();
      cycles(20);
      fork
        for (int i = 0; i < 100; i++)
          for (int p = 0; p < 2; p++) send(p, sent[p][i]);
        begin
          cycles($urandom_range(90, 30));
          @(negedge mgmt.clk);
          if (which == 2) mgmt.rst_n <= 1'b0;
          else vif[port].rst_n <= 1'b0;
          cycles($urandom_range(20, 1));
          rx[port].pending.delete();
          if (which == 2) rx[other].pending.delete();
          if (which == 2) begin
            mgmt.rst_n <= 1'b1;
          end else begin
            send(port, bar0_read(port, 'hC, 1));
            vif[port].rst_n <= 1'b1;
          end
        end
      join
      sink[port].withhold[CLASS_P] = 0;
      audit_status(held, dropped);
      if (which == 2) begin
        // Everything is gone, the windows included
        if (held != 0 || dropped != 0)
          tb_fail($sformatf("after the global reset the log holds %0d with %0d drops", held,
                            dropped));
        wait_all_idle();
        cycles(50);
        bring_up(layout);
        axil.write_reg(REG_CONTAIN_MASK, 0);
        audit_flush();
        continue;
      end
      wait_all_idle();
      cycles(200);
      audit_collect(records, $sformatf("round %0d of the reset of port %s", round,
                                       port_name(port)));
    end
    min_tx = 20;
  endtask

  // One reset while the mode is live in mid-traffic, and an access in the first cycle after
  // it ends. which is a port, or 2 for the global reset.
  task automatic test_oneway_reset(int which);
    int data;
    int x = sender;
    int y = 1 - sender;
    // With +reset_state the entry commit runs on under the traffic, and the reset meets it
    bit in_commit = $test$plusargs("reset_state");
    watchdog_cycles = 400000;
    bring_up(layout);
    for (int round = 0; round < 3; round++) begin
      int lost[2] = '{0, 0};
      set_pacer(4 + 4 * round, 64 + 64 * round, 64 << round);
      if (in_commit) begin
        axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b1}));
        commit_start();
      end else begin
        set_mode(1, x);
      end
      posted_stream(x, 120);
      posted_stream(y, 80);
      for (int i = 0; i < 12; i++) begin
        send(x, window_read(x));
        send(y, window_read(y));
        send(x, bar0_read(x, quiet_bar0_offset(), 1));
        send(y, bar0_write(y, BAR0_SCRATCH + 4 * (i % 16), $urandom()));
      end
      reset_point(60, 600);
      if (which == 2) mgmt.rst_n <= 1'b0;
      else vif[which].rst_n <= 1'b0;
      if (round == 1) sink[y].ready_percent = 20;
      cycles($urandom_range(30, 2));
      for (int p = 0; p < 2; p++)
        if (which == 2 || which == p) begin
          lost[p] = rx[p].pending.size();
          rx[p].pending.delete();
          send(p, bar0_read(p, BAR0_DROP_COUNT, 1));
          send(p, window_write(p));
        end
      if (which != 2) send(1 - which, window_write(1 - which));
      if (which == 2) begin
        axil.idle();
        mgmt.rst_n <= 1'b1;
        axil.read(REG_ID, data);
        axil.read(REG_COMMIT_STATUS, data);
        forget_reads(0);
        forget_reads(1);
      end else begin
        vif[which].rst_n <= 1'b1;
        forget_reads(which);
      end
      sink[y].ready_percent = 100;
      if (which == 2) begin
        wait_both_idle(40000, test_name);
        set_layout(layout);
        commit_windows();
        set_pacer(4, 64, 64);
        set_mode(1, x);
        // The global reset empties the queues of both controllers, while the paced sender
        // still holds most of its stream, so the TLPs it took are made up with writes
        posted_stream(x, lost[x]);
        posted_stream(y, lost[y]);
      end
      posted_stream(x, 60);
      posted_stream(y, 30);
      for (int i = 0; i < 4; i++) send(x, window_read(x));
      wait_both_idle(40000, test_name);
      wait_credits_home(x, 30000, $sformatf("after the reset of round %0d", round));
      set_mode(0, x);
      posted_stream(x, 20);
      posted_stream(y, 20);
      // A port reset empties its own controller's queue as well. The TLPs it took are made
      // up here, with the mode off, so that no later reset meets them.
      if (which != 2) for (int p = 0; p < 2; p++) posted_stream(p, lost[p]);
      wait_both_idle(40000, test_name);
      cycles(300);
    end
    min_tx = 3 * 60;
    min_rx = 3 * 300;
  endtask

  // What the reset_discard tests see of H's RX, S's TX and S's reset. These are members,
  // because a forked process would get its own copy of a task's variables.
  bit [63:0] watch_base;
  int watch_span;
  int watch_count;
  bit watch_armed;
  longint watch_cycle;
  int host_writes_in;
  longint host_write_end;
  int cpl_starts;
  bit [15:0] started_before;
  bit [15:0] started_after;
  bit [15:0] first_piece_out;
  int on_offer;
  bit reset_seen;
  longint reset_cycle;
  string edge_text;
  string last_text;

  function automatic bit [63:0] translated(int port, bit [63:0] addr);
    bit [63:0] mask = (64'd1 << win_exp[port]) - 1;
    return (win_target[port] & ~mask) | (addr & mask);
  endfunction

  function automatic void watch_arm(bit [63:0] base, int span, int count);
    watch_base = base;
    watch_span = span;
    watch_count = count;
    host_writes_in = 0;
    cpl_starts = 0;
    started_before = '0;
    started_after = '0;
    first_piece_out = '0;
    on_offer = -1;
    reset_seen = 0;
    watch_armed = 1;
  endfunction

  static function automatic bit is_write(bit [31:0] dw0);
    return dw0[31:30] == 2'b01 && dw0[28:24] == 5'b00000;
  endfunction

  static function automatic bit [63:0] start_address(bit [511:0] data);
    return data[29] ? {data[95:64], data[127:98], 2'b00} : {32'h0, data[95:66], 2'b00};
  endfunction

  // Index of the watched write that a start beat belongs to, or -1
  function automatic int write_of(bit [511:0] data);
    bit [63:0] addr = start_address(data);
    if (!is_write(data[31:0]) || addr < watch_base ||
        addr >= watch_base + 64'(watch_span * watch_count))
      return -1;
    return int'((addr - watch_base) / 64'(watch_span));
  endfunction

  // A write whose start beat is on offer in the reset's first cycle counts as started, whatever
  // ready does then, and so does one on offer (valid high, ready low) in the cycle before.
  task automatic watch_ports();
    bit host_write = 0;
    int sending = -1;
    bit sending_first = 0;
    forever begin
      @(posedge mgmt.clk);
      watch_cycle++;
      if (!watch_armed) continue;

      if (vif[0].rx_valid && vif[0].rx_ready) begin
        if (vif[0].rx_sop) host_write = is_write(vif[0].rx_data[31:0]);
        if (vif[0].rx_eop && host_write) begin
          host_writes_in++;
          host_write_end = watch_cycle;
        end
      end

      if (!vif[1].rst_n) begin
        if (!reset_seen) begin
          edge_text = $sformatf("in the cycle before the reset: %s, in its first cycle: valid %b sop %b ready %b write %0d",
                                last_text, vif[1].tx_valid, vif[1].tx_sop, vif[1].tx_ready,
                                write_of(vif[1].tx_data));
          reset_seen = 1;
          reset_cycle = watch_cycle;
          if (on_offer >= 0) started_before[on_offer] = 1;
          if (vif[1].tx_valid && vif[1].tx_sop && write_of(vif[1].tx_data) >= 0)
            started_before[write_of(vif[1].tx_data)] = 1;
        end
        sending = -1;
        continue;
      end
      on_offer = -1;
      last_text = $sformatf("valid %b sop %b ready %b write %0d", vif[1].tx_valid, vif[1].tx_sop,
                            vif[1].tx_ready, write_of(vif[1].tx_data));
      if (vif[1].tx_valid && vif[1].tx_sop) begin
        int write = write_of(vif[1].tx_data);
        if (!vif[1].tx_ready) begin
          on_offer = write;
        end else begin
          if (write >= 0 && reset_seen) started_after[write] = 1;
          else if (write >= 0) started_before[write] = 1;
          if (vif[1].tx_data[28:24] == 5'b01010) cpl_starts++;
          sending = write;
          sending_first = write >= 0 &&
              start_address(vif[1].tx_data) == watch_base + 64'(watch_span * write);
        end
      end
      if (vif[1].tx_valid && vif[1].tx_ready && vif[1].tx_eop) begin
        if (sending >= 0 && sending_first) first_piece_out[sending] = 1;
        sending = -1;
      end
    end
  endtask

  // Waits until the watch has seen goal completions started on S's TX (0) or writes received
  // on H (1)
  task automatic wait_watch(int which, int goal, string what);
    int waited = 0;
    while ((which == 0 ? cpl_starts : host_writes_in) < goal && waited < 5000) begin
      @(negedge mgmt.clk);
      waited++;
    end
    if (waited == 5000) tb_fail($sformatf("%s: fewer than %0d after 5000 cycles", what, goal));
  endtask

  function automatic string write_bits(bit [15:0] mask, int writes);
    string text = "";
    for (int i = writes - 1; i >= 0; i--) text = {text, mask[i] ? "1" : "0"};
    return text;
  endfunction

  // RESET_DISCARD of S against what S's TX showed. A write that rule 6 dropped because S was
  // already in reset when it was decided counts in H's DROP_POSTED instead.
  task automatic discard_verdict(string what, int writes, int discard_before, int forwarded_before,
                                 int dropped_before);
    int discard_after;
    int forwarded_after;
    int dropped_after;
    int counted;
    int forwarded;
    int dropped;
    int started = $countones(started_before);
    int recorded = 0;
    audit_record_t records[$];
    read_counter(PORT_SECURE, CNT_RESET_DISCARD, discard_after);
    read_counter(PORT_HOST, CNT_FWD_POSTED, forwarded_after);
    read_counter(PORT_HOST, CNT_DROP_POSTED, dropped_after);
    audit_collect(records, what);
    foreach (records[i]) begin
      bit [31:0] fields = records[i].word[4];
      if (fields[3:0] == 15 && fields[8:4] == 0 && fields[9] && fields[11])
        recorded += int'(records[i].word[0][7:0]);
    end
    counted = discard_after - discard_before;
    forwarded = forwarded_after - forwarded_before;
    dropped = dropped_after - dropped_before;
    $display("DISCARD %s: reset %0d cycles after the last write's end beat on H, writes started on S %s, dropped by rule 6 %0d, RESET_DISCARD +%0d, discard records %0d",
             what, reset_cycle - host_write_end, write_bits(started_before, writes), dropped,
             counted, recorded);
    if (forwarded + dropped != writes)
      tb_fail($sformatf("%s: H's FWD_POSTED +%0d and DROP_POSTED +%0d, expected %0d in all", what,
                        forwarded, dropped, writes));
    if (started_after != 0)
      tb_fail($sformatf("%s: writes %s started on S's TX after the reset", what,
                        write_bits(started_after, writes)));
    if (counted != writes - started - dropped)
      tb_fail($sformatf("%s: RESET_DISCARD of S rose by %0d, expected %0d (%0d writes, %0d started, %0d dropped). S's TX %s",
                        what, counted, writes - started - dropped, writes, started, dropped,
                        edge_text));
    if (recorded != counted)
      tb_fail($sformatf("%s: discard records add up to %0d, RESET_DISCARD rose by %0d", what,
                        recorded, counted));
  endtask

  // S reads 12 times 256 bytes from H, whose partner answers each piece 20 cycles after it, so
  // S's TX carries completions back to back. Six 64-byte writes from H then meet them there, and
  // S resets for 2 cycles, k cycles after the last write's end beat. +k=N runs one value.
  task automatic test_reset_discard_sweep();
    int h = PORT_HOST;
    int s = PORT_SECURE;
    int first_k = 0;
    int last_k = 23;
    bit [63:0] offset = 64'h8000;
    if ($value$plusargs("k=%d", first_k)) last_k = first_k;
    bring_up(layout);
    rx[h].paced = 0;
    memory[h].split_mode = 3;
    memory[h].fixed_delay = 20;
    memory[h].gap_max = 0;
    memory[h].interleave = 0;
    set_mps(s, 1);
    cycles(20);
    audit_flush();
    fork
      watch_ports();
    join_none
    for (int k = first_k; k <= last_k; k++) begin
      int discard_before;
      int forwarded_before;
      int dropped_before;
      read_counter(s, CNT_RESET_DISCARD, discard_before);
      read_counter(h, CNT_FWD_POSTED, forwarded_before);
      read_counter(h, CNT_DROP_POSTED, dropped_before);
      watch_arm(translated(h, bar2_base[h] + offset), 64, 6);
      for (int i = 0; i < 12; i++) read(s, 64'h10000 + 64'(256 * i), 64, 4'hF, 4'hF);
      wait_watch(0, 1, "completions on S's TX");
      for (int i = 0; i < 6; i++)
        send(h, mem_write(h, bar2_base[h] + offset + 64'(64 * i), 16, 4'hF, 4'hF));
      wait_watch(1, 6, "writes received on H");
      cycles(k);
      vif[s].rst_n <= 1'b0;
      cycles(2);
      vif[s].rst_n <= 1'b1;
      forget_reads(s);
      wait_all_idle();
      wait_reads(20000);
      cycles(300);
      discard_verdict($sformatf("k=%0d", k), 6, discard_before, forwarded_before, dropped_before);
    end
    min_tx = 12;
  endtask

  // Four 256-byte writes from H leave S in two pieces each (MPS 128) on a TX stream ready in
  // 40% of the cycles. S resets in the cycle after the first piece of write j has left, so
  // write j is partly sent and is not counted, and each write after it is.
  task automatic test_reset_discard_pieces();
    int h = PORT_HOST;
    int s = PORT_SECURE;
    bit [63:0] offset = 64'h20000;
    bring_up(layout);
    set_mps(s, 0);
    cycles(20);
    audit_flush();
    fork
      watch_ports();
    join_none
    for (int j = 0; j < 4; j++) begin
      int discard_before;
      int forwarded_before;
      int dropped_before;
      int waited;
      read_counter(s, CNT_RESET_DISCARD, discard_before);
      read_counter(h, CNT_FWD_POSTED, forwarded_before);
      read_counter(h, CNT_DROP_POSTED, dropped_before);
      watch_arm(translated(h, bar2_base[h] + offset), 256, 4);

      // Every write is in and decided before S's TX takes anything
      sink[s].ready_percent = 0;
      for (int i = 0; i < 4; i++)
        send(h, mem_write(h, bar2_base[h] + offset + 64'(256 * i), 64, 4'hF, 4'hF));
      wait_watch(1, 4, "writes received on H");
      cycles(16);
      sink[s].ready_percent = 40;

      waited = 0;
      while (!first_piece_out[j] && waited < 5000) begin
        @(negedge mgmt.clk);
        waited++;
      end
      if (!first_piece_out[j]) tb_fail($sformatf("the first piece of write %0d never left S", j));
      vif[s].rst_n <= 1'b0;
      cycles(2);
      vif[s].rst_n <= 1'b1;
      wait_all_idle();
      cycles(300);
      if (started_before[3:0] != 4'((2 << j) - 1))
        tb_fail($sformatf("write %0d: writes %s had started at the reset, expected the first %0d",
                          j, write_bits(started_before, 4), j + 1));
      discard_verdict($sformatf("write %0d", j), 4, discard_before, forwarded_before,
                      dropped_before);
    end
    sink[s].ready_percent = 100;
    min_tx = 8;
  endtask

  // The management port with a write and a read offered in every cycle of a global reset: it
  // takes neither until the first cycle after the reset, and answers both
  task automatic test_axil_reset_ready();
    bring_up(layout);
    for (int round = 0; round < 4; round++) begin
      int length = 2 + round;
      int value = 1000 + 37 * round;
      int resp;
      int data;
      bit write_taken = 0;
      bit read_taken = 0;
      int waited = 0;

      @(negedge mgmt.clk);
      mgmt.rst_n <= 1'b0;
      mgmt.awaddr <= 16'(REG_CPL_TIMEOUT);
      mgmt.wdata <= value;
      mgmt.wstrb <= 4'hF;
      mgmt.araddr <= 16'(REG_CPL_TIMEOUT);
      mgmt.awvalid <= 1'b1;
      mgmt.wvalid <= 1'b1;
      mgmt.arvalid <= 1'b1;
      repeat (length) begin
        @(posedge mgmt.clk);
        if (mgmt.awready || mgmt.wready || mgmt.arready)
          tb_fail($sformatf("ready in reset: awready %0d wready %0d arready %0d", mgmt.awready,
                            mgmt.wready, mgmt.arready));
      end
      @(negedge mgmt.clk);
      mgmt.rst_n <= 1'b1;

      // Both must be taken in the first cycle after the reset
      @(posedge mgmt.clk);
      if (!(mgmt.awready && mgmt.wready) || !mgmt.arready)
        tb_fail($sformatf("first cycle after a reset of %0d cycles: awready %0d wready %0d arready %0d",
                          length, mgmt.awready, mgmt.wready, mgmt.arready));
      write_taken = mgmt.awready && mgmt.wready;
      read_taken = mgmt.arready;
      while (!(write_taken && read_taken) && waited < 20) begin
        @(negedge mgmt.clk);
        if (write_taken) begin
          mgmt.awvalid <= 1'b0;
          mgmt.wvalid <= 1'b0;
        end
        if (read_taken) mgmt.arvalid <= 1'b0;
        @(posedge mgmt.clk);
        write_taken |= mgmt.awvalid && mgmt.awready && mgmt.wready;
        read_taken |= mgmt.arvalid && mgmt.arready;
        waited++;
      end
      @(negedge mgmt.clk);
      axil.idle();

      // The B and R beats
      waited = 0;
      while (monitor.write_responses.num() == 0 || monitor.read_responses.num() == 0) begin
        if (waited++ == 40) break;
        @(negedge mgmt.clk);
      end
      if (monitor.write_responses.try_get(resp) == 0) tb_fail("no write response after the reset");
      else if (resp != 0) tb_fail($sformatf("write after the reset answered %0d", resp));
      if (monitor.read_responses.try_get(data) == 0) tb_fail("no read response after the reset");
      else if (data != 10000)
        tb_fail($sformatf("CPL_TIMEOUT read with its write reads %0d, expected the reset value",
                          data));
      axil.read(REG_CPL_TIMEOUT, data);
      if (data != value) tb_fail($sformatf("CPL_TIMEOUT reads %0d, expected %0d", data, value));
      cycles(20);
    end
    set_layout(layout);
    commit_windows();
    posted_both(40);
    min_tx = 80;
  endtask

  // Each reset low for exactly one cycle in mid-traffic, with a commit running, and an access on
  // each port and the management port in the first cycle after it. which is a port, or 2 for the
  // global reset.
  task automatic test_reset_one_cycle(int which);
    int data;
    int status;
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int side = round % 2;
      int quiet = which == 2 ? -1 : 1 - which;
      ipn_tlp waiting[$];

      // Queues toward one port back up in some rounds
      if (round % 3 == 1) sink[side].withhold[CLASS_P] = 1;
      if (round % 3 == 2) sink[1 - side].ready_percent = 30;
      fork
        posted_stream(0, 60);
        posted_stream(1, 60);
        for (int i = 0; i < 8; i++) random_read(0, 64);
        for (int i = 0; i < 8; i++) random_read(1, 64);
      join
      move_target(side);
      program_window(side);
      commit_start();
      cycles($urandom_range(150, 20));

      // The other port's partner stops for a moment, so that its next TLP starts in the first
      // cycle after the reset as well
      if (quiet >= 0) begin
        waiting = rx[quiet].pending;
        rx[quiet].pending.delete();
        while (rx[quiet].current != null) @(negedge mgmt.clk);
      end
      @(negedge mgmt.clk);
      if (which == 2) mgmt.rst_n <= 1'b0;
      else vif[which].rst_n <= 1'b0;
      cycles(1);
      for (int p = 0; p < 2; p++) begin
        if (p != quiet) rx[p].pending.delete();
        send(p, bar0_read(p, 'hC, 1));
        send(p, window_write(p));
      end
      if (quiet >= 0) foreach (waiting[i]) send(quiet, waiting[i]);
      if (which == 2) mgmt.rst_n <= 1'b1;
      else vif[which].rst_n <= 1'b1;
      axil.read(REG_COMMIT_STATUS, data);
      cycles(40);
      for (int p = 0; p < 2; p++) begin
        sink[p].withhold[CLASS_P] = 0;
        sink[p].ready_percent = 100;
      end

      if (which == 2) begin
        forget_reads(0);
        forget_reads(1);
        if (data != 0) tb_fail($sformatf("COMMIT_STATUS reads %08h after the reset", data));
        wait_all_idle();
        set_layout(layout);
        for (int p = 0; p < 2; p++) program_window(p);
        axil.write_reg(REG_IRQ_ENABLE, 1);
        commit_expect(0);
      end else begin
        forget_reads(which);
        commit_wait(status);
        if (status[1]) tb_fail("commit refused");
      end
      posted_stream(0, 30);
      posted_stream(1, 30);
      wait_all_idle();
      wait_reads(30000);
      cycles(200);
    end
    min_tx = 6 * 60;
    min_rx = 6 * 60;
  endtask

  // One commit, no traffic, a one-cycle global reset: the live epoch and the commit count are
  // back to zero, and traffic passes once the windows are committed again
  task automatic test_reset_one_cycle_commit();
    int data;
    bring_up(layout);
    wait_all_idle();
    axil.read(REG_COMMIT_STATUS, data);
    if (data != 'h0001_0004)
      tb_fail($sformatf("COMMIT_STATUS reads %08h after bring-up, expected 00010004", data));
    cycles(50);
    @(negedge mgmt.clk);
    mgmt.rst_n <= 1'b0;
    cycles(1);
    mgmt.rst_n <= 1'b1;
    axil.read(REG_COMMIT_STATUS, data);
    if (data != 0) tb_fail($sformatf("COMMIT_STATUS reads %08h after the reset, expected 0", data));
    cycles(20);
    axil.read(REG_COMMIT_STATUS, data);
    if (data != 0) tb_fail($sformatf("COMMIT_STATUS reads %08h 20 cycles later, expected 0", data));
    set_layout(layout);
    for (int p = 0; p < 2; p++) program_window(p);
    axil.write_reg(REG_IRQ_ENABLE, 1);
    commit_expect(0);
    axil.read(REG_COMMIT_STATUS, data);
    if (data != 'h0001_0004)
      tb_fail($sformatf("COMMIT_STATUS reads %08h after the new commit, expected 00010004", data));
    posted_both(100);
    for (int i = 0; i < 8; i++) begin
      random_read(0, 64);
      random_read(1, 64);
    end
    wait_all_idle();
    wait_reads(20000);
    expect_no_failed_reads("after the reset");
    min_tx = 200;
  endtask

  // State of the random reset test, shared by its processes
  longint random_end;
  bit windows_lost;
  int global_resets;
  int resets_done[3];
  int one_cycle_resets[3];
  int mgmt_taken;
  int mgmt_answered;
  int mgmt_lost;

  // Offers one management access until it is taken, through any reset, and waits for its
  // response. A global reset between the two loses the response, and answered is then 0.
  // Called and left on a falling edge.
  task automatic mgmt_access(bit write, int addr, int value, output int data,
                             output bit answered);
    int scrap;
    int waited = 0;
    data = 0;
    answered = 0;
    if (write) begin
      mgmt.awaddr <= 16'(addr);
      mgmt.awprot <= 3'($urandom_range(7));
      mgmt.wdata <= value;
      mgmt.wstrb <= 4'hF;
      mgmt.awvalid <= 1'b1;
      mgmt.wvalid <= 1'b1;
      do @(posedge mgmt.clk); while (!(mgmt.rst_n && mgmt.awready && mgmt.wready));
    end else begin
      mgmt.araddr <= 16'(addr);
      mgmt.arprot <= 3'($urandom_range(7));
      mgmt.arvalid <= 1'b1;
      do @(posedge mgmt.clk); while (!(mgmt.rst_n && mgmt.arready));
    end
    mgmt_taken++;
    @(negedge mgmt.clk);
    mgmt.awvalid <= 1'b0;
    mgmt.wvalid <= 1'b0;
    mgmt.arvalid <= 1'b0;

    forever begin
      @(posedge mgmt.clk);
      if (!mgmt.rst_n) begin
        mgmt_lost++;
        break;
      end
      if (write ? mgmt.bvalid && mgmt.bready : mgmt.rvalid && mgmt.rready) begin
        data = mgmt.rdata;
        answered = 1;
        mgmt_answered++;
        break;
      end
      waited++;
      if (waited == 16) begin
        tb_fail($sformatf("management %s of %04h taken but not answered after 16 cycles",
                          write ? "write" : "read", addr));
        break;
      end
    end
    @(negedge mgmt.clk);

    // The monitor has passed the response on as well, and nobody else waits for it
    while (monitor.write_responses.try_get(scrap)) ;
    while (monitor.read_responses.try_get(scrap)) ;
  endtask

  // Waits until no commit runs. Returns 0 if a global reset came meanwhile.
  task automatic mgmt_commit_idle(int start, output bit ok);
    int data;
    bit answered;
    int polls = 0;
    do begin
      mgmt_access(0, REG_COMMIT_STATUS, 0, data, answered);
      polls++;
    end while (global_resets == start && (!answered || data[0]) && polls < 5000);
    if (polls == 5000) tb_fail("commit still busy after 5000 polls");
    ok = global_resets == start;
  endtask

  // Opens both windows again after a global reset. Another global reset meanwhile starts it
  // over, after any commit that a write taken past that reset may have started.
  task automatic recommit_windows();
    int data;
    bit answered;
    bit ok;
    int start;
    int writes[$];
    while (windows_lost) begin
      windows_lost = 0;
      start = global_resets;
      mgmt_commit_idle(start, ok);
      if (!ok) continue;
      writes.delete();
      for (int side = 0; side < 2; side++) begin
        writes.push_back(shadow_base(side) + 'h08);
        writes.push_back(int'(win_target[side][31:0]));
        writes.push_back(shadow_base(side) + 'h0C);
        writes.push_back(int'(win_target[side][63:32]));
        writes.push_back(shadow_base(side));
        writes.push_back((win_enable[side] ? 1 : 0) | (win_posted[side] ? 2 : 0) |
                         (win_np[side] ? 4 : 0) | (win_exp[side] << 8));
      end
      writes.push_back(REG_IRQ_ENABLE);
      writes.push_back(1);
      writes.push_back(REG_IRQ_STATUS);
      writes.push_back(1);
      writes.push_back(REG_COMMIT);
      writes.push_back(1);
      for (int i = 0; i < writes.size() && global_resets == start; i += 2)
        mgmt_access(1, writes[i], writes[i+1], data, answered);
      if (global_resets != start) continue;
      mgmt_commit_idle(start, ok);
      if (!ok) continue;
      mgmt_access(0, REG_COMMIT_STATUS, 0, data, answered);
      if (answered && global_resets == start && data[1])
        tb_fail($sformatf("the commit after a global reset was refused, COMMIT_STATUS %08h", data));
    end
  endtask

  // Reads of registers whose value the model knows or bounds, counter clears and writes of
  // registers that change nothing the traffic relies on
  task automatic random_mgmt_access();
    int data;
    bit answered;
    int roll = $urandom_range(99);
    int counter = REG_COUNTERS + 'h80 * $urandom_range(1) + 4 * $urandom_range(COUNTER_COUNT - 1);
    int plain[14] = '{REG_ID, REG_BUILD, REG_COMMIT_STATUS, REG_LOCK, REG_CPL_TIMEOUT,
                      REG_TICK_DIV, REG_PACER_CREDITS, REG_PACER_INTERVAL, REG_CONTAIN_STATUS,
                      REG_CONTAIN_MASK, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LOG_STATUS,
                      REG_TIME_US};
    if (roll < 45) mgmt_access(0, counter, 0, data, answered);
    else if (roll < 75) mgmt_access(0, plain[$urandom_range(13)], 0, data, answered);
    else if (roll < 85)
      mgmt_access(0, REG_SHADOW + 'h400 * $urandom_range(1) + 4 * $urandom_range(31), 0, data,
                  answered);
    else if (roll < 92) mgmt_access(1, counter, $urandom(), data, answered);
    else if (roll < 96) mgmt_access(1, REG_PACER_INTERVAL, $urandom_range(1000), data, answered);
    else mgmt_access(1, REG_CPL_TIMEOUT, $urandom_range(50000, 2000), data, answered);
  endtask

  task automatic random_mgmt();
    while (!traffic_done || windows_lost) begin
      if (windows_lost) recommit_windows();
      else random_mgmt_access();
      cycles($urandom_range(24));
    end
  endtask

  // One input (a port, or 2 for rst_n) low at random times until the end of the random phase.
  // The first reset lasts one cycle, and later ones one cycle or 2 to 4 cycles.
  task automatic reset_input(int which, int gap_min, int gap_max);
    bit first = 1;
    forever begin
      int length = first || $urandom_range(1) ? 1 : $urandom_range(4, 2);
      cycles($urandom_range(gap_max, gap_min));
      if (tb_cycle + length >= random_end) break;
      if (which == 2) begin
        mgmt.rst_n <= 1'b0;
        windows_lost = 1;
        global_resets++;
      end else begin
        vif[which].rst_n <= 1'b0;
      end
      cycles(length);
      if (which == 2) mgmt.rst_n <= 1'b1;
      else vif[which].rst_n <= 1'b1;
      resets_done[which]++;
      if (length == 1) one_cycle_resets[which]++;
      first = 0;
    end
  endtask

  // Window writes and reads and BAR0 register accesses from one port, with short gaps and
  // now and then a pause
  task automatic random_requests(int p);
    while (!traffic_done) begin
      int roll = $urandom_range(99);
      int scratch = $urandom_range(15);
      int entry = BAR0_MSIX_TABLE + 16 * $urandom_range(31);
      bit [3:0] first_be = 4'($urandom_range(15, 1));
      while (rx[p].pending.size() > 16 && !traffic_done) @(negedge mgmt.clk);
      if (roll < 30) begin
        send(p, window_write(p));
      end else if (roll < 42) begin
        send(p, window_read(p));
      end else if (roll < 55) begin
        if (scratch % 2 == 0 && $urandom_range(1))
          send(p, bar0_write2(p, BAR0_SCRATCH + 4 * scratch, $urandom(), $urandom(), first_be,
                              4'($urandom_range(15, 1))));
        else send(p, bar0_write(p, BAR0_SCRATCH + 4 * scratch, $urandom(), first_be));
      end else if (roll < 61) begin
        send(p, bar0_write(p, BAR0_DB_MASK, $urandom(), first_be));
      end else if (roll < 70) begin
        send(p, bar0_write(p, entry + 4 * $urandom_range(3), $urandom(), first_be));
      end else if (roll < 88) begin
        if (scratch % 2 == 0 && $urandom_range(1))
          send(p, bar0_read(p, BAR0_SCRATCH + 4 * scratch, 2));
        else send(p, bar0_read(p, BAR0_SCRATCH + 4 * scratch, 1));
      end else if (roll < 93) begin
        send(p, bar0_read(p, BAR0_DB_STATUS, 2));
      end else if (roll < 97) begin
        send(p, bar0_read(p, entry + 8 * $urandom_range(1), 2));
      end else begin
        send(p, bar0_read(p, BAR0_MSIX_PBA, 2));
      end
      if ($urandom_range(49) == 0) cycles($urandom_range(300, 50));
      else cycles($urandom_range(12));
    end
  endtask

  // The partner of one port withholds posted or non-posted credits, or takes TX beats slowly,
  // for a while
  task automatic random_stalls(int p);
    while (!traffic_done) begin
      cycles($urandom_range(1500, 100));
      case ($urandom_range(3))
        0: sink[p].withhold[CLASS_P] = 1;
        1: sink[p].withhold[CLASS_NP] = 1;
        2: sink[p].withhold = '{1, 1, 0};
        default: sink[p].ready_percent = $urandom_range(60, 10);
      endcase
      cycles($urandom_range(1200, 50));
      sink[p].withhold = '{0, 0, 0};
      sink[p].ready_percent = 100;
    end
  endtask

  // The first DW of the completion that port p sent for a request, or -1 cycles if none was
  // sent. The requester ID and tag pick the completion.
  function automatic longint answer_of(int p, ipn_tlp request, output bit [31:0] data);
    ipn_port_monitor out = monitor.ports[p];
    data = 0;
    foreach (out.word_head[i]) begin
      bit [127:0] head = out.word_head[i];
      if (head[31:24] == 8'h4A && head[95:80] == request.rid &&
          header_tag(head[31:0], head[95:64]) == request.tag && head[47:45] == 3'd0) begin
        data = head[127:96];
        return out.word_start[i];
      end
    end
    return -1;
  endfunction

  // Host, secure and global resets of one to four cycles at random times under traffic from
  // both ports, credit stalls and management accesses, which go on through the resets. The
  // windows are committed again after each global reset.
  task automatic test_reset_one_cycle_random();
    int span = 40000;
    ipn_tlp probes[2][2];
    ipn_tlp writes[2];
    bit [31:0] values[2];
    void'($value$plusargs("cycles=%d", span));
    bring_up(layout);
    wait_all_idle();
    random_end = tb_cycle + span;
    watchdog_cycles = random_end + 150000;
    traffic_done = 0;
    fork
      begin
        fork
          reset_input(PORT_HOST, 200, 2500);
          reset_input(PORT_SECURE, 200, 2500);
          reset_input(2, 2000, 9000);
        join
        traffic_done = 1;
      end
      random_requests(PORT_HOST);
      random_requests(PORT_SECURE);
      random_stalls(PORT_HOST);
      random_stalls(PORT_SECURE);
      random_mgmt();
    join
    $display("RESETS host %0d (%0d of one cycle), secure %0d (%0d), global %0d (%0d); management accesses taken %0d, answered %0d, lost to a global reset %0d",
             resets_done[0], one_cycle_resets[0], resets_done[1], one_cycle_resets[1],
             resets_done[2], one_cycle_resets[2], mgmt_taken, mgmt_answered, mgmt_lost);

    // Every reset input was low for one cycle at least once
    for (int which = 0; which < 3; which++)
      if (one_cycle_resets[which] == 0)
        tb_fail($sformatf("no one-cycle reset of %s in %0d cycles",
                          which == 2 ? "rst_n" : port_name(which), span));

    // Every access taken was answered, unless a global reset came first
    if (mgmt_taken != mgmt_answered + mgmt_lost || mgmt_lost > global_resets)
      tb_fail($sformatf("management accesses: %0d taken, %0d answered, %0d lost to %0d global resets",
                        mgmt_taken, mgmt_answered, mgmt_lost, global_resets));

    // Both ports still pass traffic, and a value written by each after the last reset reads back
    // from both
    wait_both_idle(40000, "after the last reset");
    wait_reads(20000);
    cycles(200);
    log_words(1);
    for (int p = 0; p < 2; p++) begin
      values[p] = {8'hA5, 8'(p), 16'($urandom())};
      send(p, bar0_write(p, BAR0_SCRATCH + 4 * (14 + p), values[p]));
      writes[p] = window_write(p);
      send(p, writes[p]);
    end
    wait_both_idle(20000, "final writes");
    cycles(100);
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) begin
        probes[p][q] = bar0_read(p, BAR0_SCRATCH + 4 * (14 + q), 1);
        probes[p][q].rid = 16'hC0D0 + 16'(p);
        probes[p][q].tag = 10'(q);
        send(p, probes[p][q]);
      end
    wait_both_idle(20000, "final reads");
    cycles(300);
    for (int p = 0; p < 2; p++)
      for (int q = 0; q < 2; q++) begin
        bit [31:0] data;
        if (answer_of(p, probes[p][q], data) < 0)
          tb_fail($sformatf("the final read of SCRATCH%0d from %s was never answered", 14 + q,
                            port_name(p)));
        else if (data != values[q])
          tb_fail($sformatf("the final read of SCRATCH%0d from %s returned %08h, expected %08h",
                            14 + q, port_name(p), data, values[q]));
      end
    for (int p = 0; p < 2; p++)
      if (write_left(1 - p, translated(p, writes[p].addr)) < 0)
        tb_fail($sformatf("the final window write from %s never left %s", port_name(p),
                          port_name(1 - p)));
    log_words(0);
    min_tx = 400;
    min_rx = 800;
  endtask
endclass
