// Audit log and containment
class ipn_tests_audit extends ipn_env;

  static function bit owns(string name);
    return name inside {"overflow", "containment", "dr10", "audit_pop", "audit_errors",
                        "contain_causes", "audit_timeout_overflow", "contain_more_causes",
                        "np_overflow"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "overflow": test_overflow();
      "containment": test_containment();
      "dr10": test_dr10();
      "audit_pop": test_audit_pop();
      "audit_errors": test_audit_errors();
      "contain_causes": test_contain_causes();
      "audit_timeout_overflow": test_audit_timeout_overflow();
      "contain_more_causes": test_contain_more_causes();
      "np_overflow": test_np_overflow();
      default: super.run_test(name);
    endcase
  endtask

  // A partner that overruns its posted credits, then containment and a BAR0 read on
  // the other port
  task automatic test_overflow();
    int data;
    bring_up(layout);
    sink[1].withhold[CLASS_P] = 1;
    rx[0].ignore_credits = 1;
    for (int i = 0; i < 110; i++) send(0, window_write(0, 256, 64));
    wait_rx_idle(0);
    rx[0].ignore_credits = 0;
    cycles(50);
    for (int i = 0; i < 8; i++) send(1, window_write(1));
    wait_rx_idle(1);
    cycles(100);
    sink[1].withhold[CLASS_P] = 0;
    cycles(2000);
    send(1, bar0_read(1, 'hC, 1));
    send(1, bar0_read(1, 'h10, 2));
    wait_all_idle();
    cycles(300);
    axil.read(REG_CONTAIN_STATUS, data);
    leave_containment();
    rx[0].restart_credits();
    cycles(10);
    posted_both(40);
    min_tx = 64 + 2 + 40;
    min_err = 1;
  endtask

  // Overflow records of each port since the last collection, against its OVERFLOW counter,
  // which is cleared for the next round
  task automatic check_overflow_records(string what, bit [1:0] ports, output int overflows[2]);
    audit_record_t records[$];
    int recorded[2] = '{0, 0};
    audit_collect(records, what);
    foreach (records[i])
      if (records[i].word[4][3:0] == 12) recorded[records[i].word[4][9]]++;
    for (int p = 0; p < 2; p++) begin
      read_counter(p, CNT_OVERFLOW, overflows[p]);
      if (ports[p] && overflows[p] == 0)
        tb_fail($sformatf("%s: no request of %s went beyond the credits", what, port_name(p)));
      if (recorded[p] != overflows[p])
        tb_fail($sformatf("%s: %0d overflow records of %s for %0d overflows", what, recorded[p],
                          port_name(p), overflows[p]));
      axil.write_reg(REG_COUNTERS + 'h80 * p + 4 * CNT_OVERFLOW, 0);
    end
  endtask

  // A partner that overruns its non-posted credits. In two-way mode both TX streams stall, so
  // X's reads and BAR0 reads keep every credit. Then a commit enters one-way mode and holds both sides'
  // requests to the windows while the receiver's reads are open, and both partners overrun
  // their credits while the requests wait. Every request beyond the credits is reported and counted as a receiver
  // overflow and gets no completion, and the model checks every other outcome.
  task automatic test_np_overflow();
    int x = sender;
    int y = 1 - sender;
    int overflows[2];
    longint live_at;
    longint released_at;
    longint overrun_at;
    watchdog_cycles = 300000;
    bring_up(layout);
    audit_flush();
    for (int p = 0; p < 2; p++) axil.write_reg(REG_COUNTERS + 'h80 * p + 4 * CNT_OVERFLOW, 0);

    // Two-way
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 0;
    rx[x].ignore_credits = 1;
    for (int i = 0; i < 44; i++) send(x, (i % 4 == 3) ? bar0_read(x, 'hC, 1) : window_read(x));
    wait_rx_idle(x);
    rx[x].ignore_credits = 0;
    cycles(100);
    check_overflow_records("two-way", 2'b01 << x, overflows);
    $display("np_overflow: %0d of 44 requests beyond the credits in two-way mode", overflows[x]);
    expect_contained("two-way", 17);
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 100;
    wait_quiet_from_now(300);
    leave_containment();
    posted_both(20);
    wait_all_idle();

    // Entry into one-way mode, held open by reads of Y that X's completer holds
    memory[x].hold = 1;
    for (int i = 0; i < 4; i++) random_read(y, 64, 64);
    wait_rx_idle(y);
    cycles(300);
    fork
      mode_releasing(x, 1500, 2'b01 << x, live_at, released_at);
      begin
        // past the onset of the hold
        cycles(500);
        overrun_at = tb_cycle;
        for (int p = 0; p < 2; p++) rx[p].ignore_credits = 1;
        for (int i = 0; i < 40; i++) for (int p = 0; p < 2; p++) send(p, window_read(p));
        for (int p = 0; p < 2; p++) wait_rx_idle(p);
        for (int p = 0; p < 2; p++) rx[p].ignore_credits = 0;
      end
    join
    // The overflows enter containment, which ends the open reads and lets the entry finish
    if (live_at <= overrun_at)
      tb_fail($sformatf("one-way entry finished in cycle %0d, before the overrun in %0d", live_at,
                        overrun_at));
    wait_all_idle();
    cycles(300);
    check_overflow_records("one-way entry", 2'b11, overflows);
    for (int p = 0; p < 2; p++)
      $display("np_overflow: %0d of 40 requests of %s beyond the credits at the entry",
               overflows[p], port_name(p));
    expect_contained("one-way entry", 17);
    leave_containment();
    wait_reads(20000);
    set_mode(0, x);
    posted_both(20);
    min_tx = 32 + 40;
    min_err = 3;
  endtask

  // Containment entered by a malformed TLP, requests refused, then left
  task automatic test_containment();
    ipn_tlp tlp;
    bring_up(layout);
    for (int round = 0; round < 3; round++) begin
      int port = round % 2;
      posted_both(60);
      wait_all_idle();
      tlp = mem_write(port, bar2_base[port] + 64'h100, 4, 4'hF, 4'hF);
      tlp.extra_dws = 2;
      send(port, tlp);
      for (int i = 0; i < 40; i++)
        for (int p = 0; p < 2; p++) begin
          send(p, window_write(p));
          if (i % 4 == 0) send(p, window_read(p));
          if (i % 8 == 0) send(p, bar0_read(p, 'hC, 1));
        end
      wait_all_idle();
      cycles(200);
      leave_containment();
    end
    posted_both(60);
    min_tx = 6 * 60;
    min_err = 3;
  endtask

  // Both ports send malformed TLPs every cycle for longer than the log holds (DR10)
  task automatic test_dr10();
    ipn_tlp sent[2][$];
    int kept[2];
    int held;
    int dropped;
    int total;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    audit_flush();
    for (int i = 0; i < 300; i++)
      for (int p = 0; p < 2; p++) sent[p].push_back(audit_malformed(p));
    @(negedge mgmt.clk);
    for (int i = 0; i < 300; i++)
      for (int p = 0; p < 2; p++) send(p, sent[p][i]);
    wait_all_idle();
    cycles(100);
    total = sent[0].size() + sent[1].size();
    audit_status(held, dropped);
    if (held != 256 || dropped != total - 256)
      tb_fail($sformatf("after %0d TLPs the log holds %0d with %0d drops, not %0d and %0d",
                        total, held, dropped, 256, total - 256));

    // The oldest records of each port, in arrival order, as the model has them
    kept = '{0, 0};
    for (int i = 0; i < held; i++) begin
      audit_record_t seen;
      audit_take($sformatf("record %0d", i), seen);
      kept[seen.word[4][9]]++;
    end
    if (kept[0] < 100 || kept[1] < 100)
      tb_fail($sformatf("log kept %0d records of port H and %0d of port S", kept[0], kept[1]));
    audit_status(held, dropped);
    if (held != 0 || dropped != total - 256)
      tb_fail($sformatf("after popping LOG_STATUS holds %0d with %0d drops", held, dropped));
    posted_both(60);
    min_tx = 100;
    min_reads = 256 * 8;
  endtask

  // Pops of an empty log, then the log read and popped while both ports fill it
  task automatic test_audit_pop();
    audit_record_t records[$];
    int held;
    int dropped;
    int time_us;
    int popped;
    audit_record_t seen;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    audit_flush();
    for (int i = 0; i < 4; i++) begin
      axil.write_reg(REG_LOG_POP, $urandom());
      audit_status(held, dropped);
      if (held != 0 || dropped != 0) tb_fail($sformatf("empty log popped: %0d held", held));
      audit_read(seen, time_us);
      foreach (seen.word[w])
        if (seen.word[w] != 0) tb_fail($sformatf("LOG_DATA%0d of an empty log reads nonzero", w));
      if (time_us != 0) tb_fail("LOG_DATA5 of an empty log reads nonzero");
    end

    // One record after the empty pops
    send(0, audit_malformed(0));
    wait_all_idle();
    cycles(60);
    audit_status(held, dropped);
    if (held != 1) tb_fail($sformatf("one record expected, %0d held", held));
    audit_collect(records);

    // Reader and writers at once: every record is read once, in order per port, or counted
    popped = 0;
    fork
      for (int i = 0; i < 400; i++) begin
        for (int p = 0; p < 2; p++) send(p, audit_malformed(p));
        if (i % 100 == 99) cycles(30);
      end
      begin
        cycles(5);
        for (int k = 0; k < 400; k++) begin
          audit_status(held, dropped);
          if (held == 0) begin
            cycles(3);
            continue;
          end
          audit_take("record read under traffic", seen);
          popped++;
        end
      end
    join
    wait_all_idle();
    cycles(60);
    records.delete();
    audit_collect(records);
    popped += records.size();
    audit_status(held, dropped);
    if (popped + dropped != 800)
      tb_fail($sformatf("%0d records popped and %0d dropped of 800", popped, dropped));
    min_tx = 0;
    min_reads = 100;
  endtask

  // Sends one TLP into an empty log and compares the one record it must write (none for a
  // negative reason). The epoch of an unexpected completion belongs to a piece, and there is
  // none here, so that bit is left out for reason 13.
  task automatic audit_one(string what, int port, ipn_tlp tlp);
    audit_record_t records[$];
    send(port, tlp);
    wait_all_idle();
    cycles(80);
    audit_collect(records, $sformatf("%s on port %s", what, port_name(port)));
  endtask

  // Every error type's request and record from each port
  task automatic test_audit_errors();
    ipn_tlp tlp;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    audit_flush();
    for (int round = 0; round < 2; round++)
      for (int p = 0; p < 2; p++) begin
        bit [63:0] addr = bar2_base[p] + window_offset(p);
        bit [63:0] beyond = bar2_base[p] + (64'd1 << win_exp[p]) + 64'h40;
        addr[11:0] = 12'h200;
        audit_one("malformed write", p, audit_malformed(p));
        tlp = window_read(p);
        tlp.extra_dws = 1;
        audit_one("malformed read", p, tlp);
        tlp = window_write(p);
        tlp.ep = 1;
        audit_one("poisoned write", p, tlp);
        tlp = window_write(p);
        tlp.poison_sideband = 1;
        audit_one("write poisoned by the sideband", p, tlp);
        tlp = request(p, mem_fmt(addr, 1), TYPE_FETCH_ADD, addr, 1, 4'hF, 4'h0);
        tlp.ep = 1;
        audit_one("poisoned AtomicOp", p, tlp);
        audit_one("IO read", p, request(p, FMT_3DW, TYPE_IO, 64'h1000, 1, 4'hF, 4'h0));
        audit_one("configuration write", p,
                  request(p, FMT_3DW_DATA, TYPE_CFG0, 64'h0100_0040, 1, 4'hF, 4'h0));
        tlp = request(p, FMT_4DW, TYPE_MSG_LOCAL, 64'h0, 0, 4'h0, 4'h0);
        tlp.msg_code = 8'h14;
        audit_one("message", p, tlp);
        tlp = request(p, FMT_4DW_DATA, TYPE_MSG_ROUTED, addr, 2, 4'h0, 4'h0);
        tlp.msg_code = 8'h7F;
        audit_one("Vendor Defined Type 1", p, tlp);
        tlp = window_write(p);
        tlp.at = 2'b01;
        audit_one("write with AT set", p, tlp);
        audit_one("BAR0 read of 3 DWs", p, bar0_read(p, 'h10, 3));
        tlp = mem_write(p, bar0_base[p] + 64'h14, 2, 4'hF, 4'hF);
        audit_one("BAR0 write at an odd DW", p, tlp);
        audit_one("read beyond the window", p, mem_read(p, beyond, 1, 4'hF, 4'h0));
        audit_one("write beyond the window", p, mem_write(p, beyond, 2, 4'hF, 4'h3));
        audit_one("unexpected completion", p,
                  memory[p].completion(16'h0123, 10'(round), 0, 8, 0, 64'h1000, 2, 3'h0, 3'h0));

        // Destination without Bus Master Enable
        cfg_bme[1 - p] = 0;
        drive_cfg(1 - p);
        cycles(20);
        audit_one("write toward a port without Bus Master Enable", p, window_write(p));
        audit_one("read toward a port without Bus Master Enable", p, window_read(p));
        cfg_bme[1 - p] = 1;
        drive_cfg(1 - p);
        cycles(20);

        // Containment entered by a malformed TLP, then requests refused by rule 7
        begin
          axil.write_reg(REG_CONTAIN_MASK, 1 << 18);
          audit_one("malformed TLP that enters containment", p, audit_malformed(p));
          audit_one("read in containment", p, window_read(p));
          audit_one("write in containment", p, window_write(p));
          audit_one("BAR0 read in containment", p, bar0_read(p, 'hC, 1));
          leave_containment();
          axil.write_reg(REG_CONTAIN_MASK, 0);
          cycles(20);
        end
      end
    min_err = 2 * 2 * 15;
    min_tx = 2 * 2 * 6;
  endtask

  // Containment entered by each enabled cause with writes queued and reads live both ways,
  // requests refused while in it, and left under traffic
  task automatic test_contain_causes();
    ipn_tlp cause;
    audit_record_t records[$];
    int types[4] = '{18, 20, 12, 16};
    bring_up(layout);
    audit_flush();
    for (int round = 0; round < 8; round++) begin
      int p = round % 2;
      int err_type = types[round / 2];
      axil.write_reg(REG_CONTAIN_MASK, 1 << err_type);
      audit_collect(records);
      for (int q = 0; q < 2; q++) begin
        sink[q].withhold[CLASS_P] = 1;
        memory[q].delay_min = 300;
        memory[q].delay_max = 600;
      end
      traffic_both(20, 8, 256, 64);
      wait_all_idle();
      cycles(100);
      case (err_type)
        18: cause = audit_malformed(p);
        20: cause = mem_read(p, bar2_base[p] + (64'd1 << win_exp[p]), 1, 4'hF, 4'h0);
        12: begin
          cause = window_write(p);
          cause.ep = 1;
        end
        default: cause = memory[p].completion(16'h0456, 10'(round), 0, 8, 0, 64'h1000, 2, 3'h0,
                                              3'h0);
      endcase
      send(p, cause);
      wait_all_idle();
      cycles(40);
      requests_both(6);
      wait_all_idle();
      cycles(100);
      for (int q = 0; q < 2; q++) begin
        sink[q].withhold[CLASS_P] = 0;
        memory[q].delay_min = 4;
        memory[q].delay_max = 40;
      end
      wait_all_idle();
      wait_reads(20000);
      cycles(200);
      audit_collect(records, $sformatf("containment by type %0d from port %s", err_type,
                                       port_name(p)));
      fork
        posted_stream(0, 30);
        posted_stream(1, 30);
        begin
          cycles(10);
          leave_containment();
        end
      join
      wait_all_idle();
      wait_reads(20000);
      cycles(100);
      axil.write_reg(REG_CONTAIN_MASK, 0);
    end
    min_tx = 8 * 60;
    min_err = 8;
  endtask

  // Records of Completion Timeout and Receiver Overflow, in content and order. Reads that
  // nobody answers time out one record per issued piece, in issue order, with the header of
  // the piece. Writes beyond the queue's room each write an overflow record in arrival order,
  // and the overflow adds one containment entry.
  task automatic test_audit_timeout_overflow();
    audit_record_t records[$];
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    set_timeout(50, 10);
    audit_flush();
    for (int round = 0; round < 2; round++)
      for (int y = 0; y < 2; y++) begin
        int x = 1 - y;
        longint pieces = monitor.ports[y].read_pieces;
        memory[y].silent_percent = 100;
        for (int i = 0; i < 4 + 4 * round; i++) begin
          send(x, window_read(x));
          if (round == 1) send(x, window_write(x));
        end
        wait_all_idle();
        cycles(1500);
        memory[y].silent_percent = 0;
        records.delete();
        audit_collect(records, $sformatf("timeouts on port %s", port_name(y)));
        if (monitor.ports[y].read_pieces == pieces)
          tb_fail($sformatf("no read piece issued on port %s", port_name(y)));
        wait_reads(20000);
      end

    for (int p = 0; p < 2; p++) begin
      ipn_tlp sent[$];
      int recorded = 0;
      int overflows;
      axil.write_reg(REG_COUNTERS + 'h80 * p + 4 * CNT_OVERFLOW, 0);
      overrun(p, 120, sent);
      cycles(200);
      records.delete();
      audit_collect(records, $sformatf("overflow on port %s", port_name(p)));
      read_counter(p, CNT_OVERFLOW, overflows);
      foreach (records[i]) if (records[i].word[4][3:0] == 12) recorded++;
      if (overflows == 0 || recorded != overflows)
        tb_fail($sformatf("overflow on port %s: %0d records for %0d overflows", port_name(p),
                          recorded, overflows));
      expect_contained($sformatf("overflow on port %s", port_name(p)), 17);
      sink[1 - p].withhold[CLASS_P] = 0;
      wait_quiet_from_now(300);
      leave_containment();

      // The port's reset restarts its credits. The release of the overflow's own credits
      // is judged by the oneway_after_overflow tests.
      port_reset(p, 10);
      cycles(50);
      posted_both(20);
      wait_all_idle();
      cycles(200);
      records.delete();
      audit_collect(records);
    end
    min_err = 2 * 4;
    min_tx = 2 * 40;
  endtask

  // Containment entered by Completion Timeout, Completer Abort and Receiver Overflow from each
  // port, with writes and reads through the direct windows before it. In containment every
  // new read gets CA, writes are dropped, BAR0 reads are answered and queued writes drain.
  // The lookup-table windows refuse non-posted traffic, so a read through BAR4 gets a CA
  // by rule 8.
  task automatic test_contain_more_causes();
    int types[3] = '{14, 15, 17};
    audit_record_t records[$];
    int data;
    bring_up(layout);
    set_timeout(50, 10);
    for (int side = 0; side < 2; side++) begin
      lut_place(side, 20);
      lut_np[side] = 0;
      fill_segments(side);
      program_lut(side);
    end
    commit_expect(0);
    audit_collect(records);
    for (int round = 0; round < 6; round++) begin
      int p = round % 2;
      int err_type = types[round / 2];
      string what = $sformatf("containment by type %0d from port %s", err_type, port_name(p));
      ipn_tlp sent[$];
      axil.write_reg(REG_CONTAIN_MASK, 1 << err_type);
      records.delete();
      traffic_both(20, 6, 256, 64);
      wait_all_idle();
      wait_reads(20000);
      cycles(100);
      case (err_type)
        14: begin
          memory[p].silent_percent = 100;
          send(1 - p, window_read(1 - p));
          wait_all_idle();
          cycles(1200);
          memory[p].silent_percent = 0;
        end
        15: send(p, lut_plain_read(p, $urandom_range(127), segment_offset(p) & ~64'hFFF, 1));
        default: overrun(p, 120, sent);
      endcase
      wait_all_idle();
      cycles(60);
      expect_contained(what, err_type);

      // The overrun port has spent its credits, and the queued writes drain in containment
      sink[1 - p].withhold[CLASS_P] = 0;
      requests_both(4);
      wait_all_idle();
      cycles(200);
      wait_reads(20000);
      wait_quiet_from_now(300);
      expect_contained(what, err_type);
      audit_collect(records, what);

      leave_containment();
      axil.read(REG_CONTAIN_STATUS, data);
      if (data[0] != 0 || data[12:8] != err_type)
        tb_fail($sformatf("%s: CONTAIN_STATUS reads %08h after leaving", what, data));
      if (err_type == 17) begin
        // The port's reset restarts its credits. The release of the overflow's own credits
        // is judged by the oneway_after_overflow tests.
        port_reset(p, 10);
        cycles(50);
      end
      traffic_both(20, 4, 256, 64);
      wait_all_idle();
      wait_reads(20000);
      cycles(200);
      axil.write_reg(REG_CONTAIN_MASK, 0);
    end
    min_tx = 6 * 40;
    min_err = 6;
  endtask
endclass
