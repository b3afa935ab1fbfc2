// Doorbells, scratchpads, MSI-X and BAR0
class ipn_tests_doorbell extends ipn_env;

  static function bit owns(string name);
    return name inside {"bar0", "bar0_stamp", "doorbell", "egress_all", "dr6", "scratch_race",
                        "msix_mask", "msix_table", "scratch_order", "scratch_order_reset",
                        "msix_entry_order", "msix_entry_reset", "scratch_flag_poll",
                        "msix_unmask_order", "msix_entry_flushed", "scratch_oneway_entry"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "bar0": test_bar0();
      "bar0_stamp": test_bar0_stamp();
      "doorbell": test_doorbell();
      "egress_all": test_egress_all();
      "dr6": test_dr6();
      "scratch_race": test_scratch_race();
      "msix_mask": test_msix_mask();
      "msix_table": test_msix_table();
      "scratch_order": test_scratch_order();
      "scratch_order_reset": test_scratch_order_reset();
      "msix_entry_order": test_msix_entry_order();
      "msix_entry_reset": test_msix_entry_reset();
      "scratch_flag_poll": test_scratch_flag_poll();
      "msix_unmask_order": test_msix_unmask_order();
      "msix_entry_flushed": test_msix_entry_flushed();
      "scratch_oneway_entry": test_scratch_oneway_entry();
      default: super.run_test(name);
    endcase
  endtask

  // BAR0 reads and writes of every size
  task automatic test_bar0();
    bring_up(layout);
    for (int i = 0; i < 100; i++)
      for (int p = 0; p < 2; p++) begin
        int offset = quiet_bar0_offset();
        send(p, bar0_read(p, 'hC, 1));
        send(p, bar0_read(p, offset, 1));
        send(p, bar0_read(p, offset + 4, 1));
        send(p, bar0_read(p, offset, 2));
        send(p, bar0_read(p, offset + 4, 2));
        send(p, bar0_read(p, offset, 3 + i % 4));
        send(p, mem_read(p, bar0_base[p] + 64'(offset), 1, 4'h0, 4'h0));
        send(p, mem_read(p, bar0_base[p] + 64'(offset), 2, 4'h1, 4'h8));
        send(p, mem_write(p, bar0_base[p] + 64'(offset), 1, 4'hF, 4'h0));
        send(p, mem_write(p, bar0_base[p] + 64'(offset + 4), 2, 4'hF, 4'hF));
        send(p, mem_write(p, bar0_base[p] + 64'(offset), 4, 4'hF, 4'hF));
        if (i % 10 == 0) send(p, window_write(p));
      end
    min_tx = 2 * 100 * 8;
    min_err = 2 * 100 * 3;
  endtask

  // BAR0 read completions held behind posted writes toward their port (DR6)
  task automatic test_bar0_stamp();
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int port = round % 2;
      int other = 1 - port;
      sink[port].withhold[CLASS_P] = 1;
      posted_stream(other, 8 + 4 * round, 256);
      wait_rx_idle(other);
      cycles(20);
      send(port, bar0_read(port, 'hC, 1));
      send(port, bar0_read(port, 'h8, 2));
      cycles(300);
      sink[port].withhold[CLASS_P] = 0;
      wait_all_idle();
    end
    min_tx = 6 * 8 + 12;
  endtask

  // Every doorbell bit rung from each side, masked and unmasked, with data in between
  task automatic test_doorbell();
    doorbell_bring_up();
    for (int round = 0; round < 3; round++)
      for (int ringer = 0; ringer < 2; ringer++) begin
        int target = 1 - ringer;
        bit [31:0] mask = round == 0 ? 32'h0 : (round == 1 ? 32'hAAAA_AAAA : 32'h0F0F_0F0F);
        send(target, bar0_write(target, BAR0_DB_MASK, mask));
        wait_all_idle();
        cycles(60);
        for (int n = 0; n < 32; n++) begin
          if (n % 4 == 0) send(ringer, window_write(ringer));
          send(ringer, bar0_write(ringer, BAR0_DB_RING, 32'h1 << n));
        end
        send(ringer, bar0_write2(ringer, BAR0_DB_RING, 32'hFFFF_FFFF, 32'h0));
        wait_all_idle();
        cycles(300);
        doorbell_reads(target);
        cycles(100);
        send(target, bar0_write(target, BAR0_DB_MASK, 32'h0));
        cycles(300);
        send(target, bar0_write(target, BAR0_DB_STATUS, 32'h5555_5555));
        cycles(100);
        doorbell_reads(target);
        send(target, bar0_write2(target, BAR0_DB_STATUS, 32'hFFFF_FFFF, 32'h0));
        cycles(100);
        doorbell_reads(target);
        cycles(100);
      end

    // Ring against a status clear or an unmask of the same bit, swept over the meeting cycle
    for (int delay = 0; delay < 48; delay++) begin
      int ringer = delay % 2;
      int target = 1 - ringer;
      int n = delay % 32;
      send(target, bar0_write(target, BAR0_DB_MASK, delay % 4 < 2 ? 32'h0 : 32'h1 << n));
      wait_all_idle();
      cycles(100);
      fork
        send(ringer, bar0_write(ringer, BAR0_DB_RING, 32'h1 << n));
        begin
          cycles(delay % 24);
          if (delay % 4 < 2) send(target, bar0_write(target, BAR0_DB_STATUS, 32'h1 << n));
          else send(target, bar0_write(target, BAR0_DB_MASK, 32'h0));
        end
      join
      wait_all_idle();
      cycles(200);
      doorbell_reads(target);
      send(target, bar0_write(target, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      cycles(100);
    end
    min_tx = 2 * 3 * 33;
  endtask

  // Every source of one port's egress waiting at once behind a stalled TX stream: writes
  // and reads from the other port, BAR0 reads and reads of the port itself, and rings
  // that owe it MSI-X writes
  task automatic test_egress_all();
    doorbell_bring_up();
    for (int round = 0; round < 4; round++) begin
      int egress = round % 2;
      int other = 1 - egress;
      sink[egress].ready_percent = 0;
      // A ring's MSI-X write is made when the ring leaves the posted queue, so the first
      // ring goes ahead of the writes that are to wait behind it
      send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << (8 * round + 7)));
      cycles(100);
      for (int i = 0; i < 8; i++) begin
        send(other, window_write(other));
        send(other, window_read(other));
        send(egress, window_read(egress));
        send(egress, bar0_read(egress, BAR0_DB_STATUS, 1));
        send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << (8 * round + i)));
      end
      cycles(500);
      sink[egress].ready_percent = 100;
      wait_all_idle();
      wait_reads(20000);
      cycles(200);
    end
    min_tx = 4 * 8 * 4;
  endtask

  // Producer and consumer through a scratchpad flag and a doorbell (DR6)
  task automatic test_dr6();
    doorbell_bring_up();
    for (int round = 0; round < 8; round++) begin
      int producer = round % 2;
      int consumer = 1 - producer;
      int flag = BAR0_SCRATCH + 4 * (round % 16);
      sink[consumer].withhold[CLASS_P] = 1;
      posted_stream(producer, 40 + 3 * round, 256);
      send(producer, bar0_write(producer, flag, 32'hF1A6_0000 + 32'(round)));
      send(producer, bar0_write(producer, BAR0_DB_RING, 32'h1 << (round % 32)));
      wait_rx_idle(producer);

      // The consumer polls the flag while the data is still held
      for (int poll = 0; poll < 6; poll++) begin
        send(consumer, bar0_read(consumer, flag, 1));
        cycles(30);
      end
      send(consumer, bar0_read(consumer, flag & ~7, 2));
      cycles(200);
      sink[consumer].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(300);
      send(consumer, bar0_read(consumer, flag, 1));
      doorbell_reads(consumer);
      send(consumer, bar0_write(consumer, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      wait_all_idle();
      cycles(100);
    end
    min_tx = 8 * 40 + 8 * 8;
  endtask

  // Both sides writing one scratchpad in one cycle, all byte-enable mixes
  task automatic test_scratch_race();
    doorbell_bring_up();
    for (int round = 0; round < 64; round++) begin
      int pad = BAR0_SCRATCH + 4 * (round % 16);
      bit [3:0] host_be = 4'(round % 16);
      bit [3:0] secure_be = 4'(15 - round % 16) | 4'(round / 16);
      wait_all_idle();
      cycles(50);
      send(0, bar0_write(0, pad, $urandom(), host_be));
      send(1, bar0_write(1, pad, $urandom(), secure_be));
      wait_all_idle();
      cycles(60);
      send(0, bar0_read(0, pad, 1));
      send(1, bar0_read(1, pad, 1));
      if (round % 8 == 0) begin
        send(0, bar0_read(0, pad & ~7, 2));
        send(1, bar0_write2(1, pad & ~7, $urandom(), $urandom(), 4'h3, 4'hC));
        send(0, bar0_write2(0, pad & ~7, $urandom(), $urandom(), 4'hF, 4'hF));
        cycles(80);
        send(1, bar0_read(1, pad & ~7, 2));
      end
    end
    min_tx = 2 * 64;
  endtask

  // Vectors masked then unmasked, and Function Mask, MSI-X Enable and Bus Master Enable cleared
  // with vectors owed
  task automatic test_msix_mask();
    doorbell_bring_up();
    for (int round = 0; round < 8; round++) begin
      int ringer = round % 2;
      int target = 1 - ringer;
      int cause = round / 2;
      if (cause == 0)
        for (int n = 0; n < 32; n += 3)
          send(target, bar0_write(target, BAR0_MSIX_TABLE + 16 * n + 12, 1));
      else msix_config(target, cause != 2, cause == 1, cause != 3);
      wait_all_idle();
      cycles(60);
      for (int repeat_ring = 0; repeat_ring < 3; repeat_ring++) begin
        for (int n = 0; n < 32; n++) send(ringer, bar0_write(ringer, BAR0_DB_RING, 32'h1 << n));
        wait_rx_idle(ringer);
        cycles(100);
      end
      cycles(200);
      doorbell_reads(target);
      cycles(200);
      if (cause == 0)
        for (int n = 0; n < 32; n += 3)
          send(target, bar0_write(target, BAR0_MSIX_TABLE + 16 * n + 12, 0));
      else msix_config(target, 1, 0, 1);
      cycles(400);
      doorbell_reads(target);
      send(target, bar0_write(target, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      wait_all_idle();
      cycles(100);
    end
    min_tx = 8 * 32;
  endtask

  // MSI-X table and PBA reads and writes of every allowed size and byte-enable pattern
  task automatic test_msix_table();
    doorbell_bring_up();
    for (int i = 0; i < 400; i++) begin
      int p = i % 2;
      int n = $urandom_range(31);
      int word = $urandom_range(3);
      int entry = BAR0_MSIX_TABLE + 16 * n;
      case ($urandom_range(3))
        0: send(p, bar0_write(p, entry + 4 * word, $urandom(), 4'($urandom_range(15))));
        1: send(p, bar0_write2(p, entry + 8 * (word % 2), $urandom(), $urandom(),
                               4'($urandom_range(15, 1)), 4'($urandom_range(15, 1))));
        2: send(p, bar0_read(p, entry + 4 * word, 1));
        default: send(p, bar0_read(p, entry + 8 * (word % 2), 2));
      endcase
      if (i % 16 == 0) send(p, bar0_read(p, BAR0_MSIX_PBA + 4 * (i / 16 % 2), 1));
      if (i % 50 == 0) begin
        wait_all_idle();
        cycles(60);
      end
    end
    wait_all_idle();
    cycles(100);

    // Restore the table, then ring every vector once to see the entries in use
    for (int p = 0; p < 2; p++) msix_program(p);
    wait_all_idle();
    cycles(100);
    for (int p = 0; p < 2; p++)
      for (int n = 0; n < 32; n++) send(p, bar0_write(p, BAR0_DB_RING, 32'h1 << n));
    min_tx = 250;
  endtask

  // Register writes behind posted data

  localparam int SCRATCH7 = BAR0_SCRATCH + 'h1C;

  // The port's partner keeps its posted credits, and one-DW writes from the other port take
  // whatever is left of them
  task automatic use_up_credits(int writer);
    int dest = 1 - writer;
    int rounds = 0;
    sink[dest].withhold[CLASS_P] = 1;
    while (credit_fits(sink[dest].limit[CRED_PH], sink[dest].consumed[CRED_PH], 1, 12) &&
           rounds < 8) begin
      int room = (sink[dest].limit[CRED_PH] - sink[dest].consumed[CRED_PH]) & 'hFFF;
      for (int i = 0; i < room; i++) send(writer, window_write(writer, 4, 1));
      wait_rx_idle(writer);
      cycles(100);
      rounds++;
    end
    if (credit_fits(sink[dest].limit[CRED_PH], sink[dest].consumed[CRED_PH], 1, 12))
      tb_fail($sformatf("%s partner still grants posted credits", port_name(dest)));
  endtask

  // Starts the word log and sends the writer's 64-byte write, which waits for the credits its
  // partner keeps
  task automatic hold_block(int writer, output ipn_tlp block);
    log_words(1);
    use_up_credits(writer);
    block = block_write(writer);
    send(writer, block);
  endtask

  task automatic send_settled(int port, ipn_tlp tlp, int count);
    send(port, tlp);
    wait_all_idle();
    cycles(count);
  endtask

  // A port reset clears its MSI-X table and doorbell mask, so both are set up again
  task automatic msix_restore(int port);
    msix_program(port);
    send_settled(port, bar0_write(port, BAR0_DB_MASK, 0), 100);
  endtask

  // Cycle the writer's 64-byte write left the other port, -1 if it never did. A failure is
  // raised unless that agrees with leaves.
  function automatic longint block_left(int writer, ipn_tlp block, bit leaves, string what);
    int dest = 1 - writer;
    longint left = write_left(dest, direct_target(writer, block.addr));
    if (leaves && left < 0)
      tb_fail($sformatf("%s: the 64-byte write never left %s", what, port_name(dest)));
    else if (!leaves && left >= 0)
      tb_fail($sformatf("%s: the 64-byte write left %s", what, port_name(dest)));
    return left;
  endfunction

  // The probe was answered with value, and only after the write ahead of it left
  function automatic void expect_answer(ipn_tlp tlp, int port, bit [31:0] value, longint after,
                                        string what);
    bit [31:0] data;
    longint cycle = answered(tlp, port, data);
    if (cycle < 0)
      tb_fail($sformatf("%s: the read from %s was never answered", what, port_name(port)));
    else if (data != value)
      tb_fail($sformatf("%s: the read from %s returned %08h, expected %08h", what,
                        port_name(port), data, value));
    else if (cycle <= after)
      tb_fail($sformatf("%s: the read from %s was answered in cycle %0d, before cycle %0d",
                        what, port_name(port), cycle, after));
  endfunction

  function automatic void expect_waiting(ipn_tlp tlp, int port, string what);
    bit [31:0] data;
    if (answered(tlp, port, data) >= 0)
      tb_fail($sformatf("%s: read answered with %08h while the 64-byte write still waits", what,
                        data));
  endfunction

  // The writer's read of SCRATCH7 waits until the scratchpad write queued behind its 64-byte
  // write has landed, and returns it
  task automatic test_scratch_order();
    doorbell_bring_up();
    for (int writer = 0; writer < 2; writer++) begin
      int dest = 1 - writer;
      bit [31:0] value = 32'hF1A6_0010 + 32'(writer);
      string what = $sformatf("scratchpad write of %s", port_name(writer));
      ipn_tlp block;
      ipn_tlp read;
      hold_block(writer, block);
      send(writer, bar0_write(writer, SCRATCH7, value));
      read = probe(writer, SCRATCH7);
      send(writer, read);
      wait_rx_idle(writer);
      cycles(300);
      expect_waiting(read, writer, what);

      sink[dest].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(400);
      expect_answer(read, writer, value, block_left(writer, block, 1, what), what);
    end
    log_words(0);
    min_tx = 2 * 34;
  endtask

  // A reset of either port discards the scratchpad write queued behind the 64-byte write, so
  // both sides read the old value and the 64-byte write never leaves
  task automatic test_scratch_order_reset();
    doorbell_bring_up();
    for (int round = 0; round < 4; round++) begin
      int writer = round % 2;
      int dest = 1 - writer;
      int victim = round < 2 ? writer : dest;
      bit [31:0] old = 32'h0D1D_0000 + 32'(round);
      string what = $sformatf("scratchpad write of %s, reset of %s", port_name(writer),
                              port_name(victim));
      ipn_tlp block;
      ipn_tlp reads[2];
      send_settled(writer, bar0_write(writer, SCRATCH7, old), 100);
      hold_block(writer, block);
      send(writer, bar0_write(writer, SCRATCH7, 32'hF1A6_0010));
      wait_rx_idle(writer);
      cycles(50);
      port_reset(victim, 4);
      sink[dest].withhold[CLASS_P] = 0;
      cycles(300);
      for (int p = 0; p < 2; p++) begin
        reads[p] = probe(p, SCRATCH7);
        send(p, reads[p]);
      end
      wait_all_idle();
      cycles(300);
      for (int p = 0; p < 2; p++) expect_answer(reads[p], p, old, -1, what);
      void'(block_left(writer, block, 0, what));
      msix_restore(victim);
    end
    log_words(0);
    min_tx = 4 * 32;
  endtask

  // The same for an MSI-X table entry: the writer's reads of the entry wait for its writes and
  // return them
  task automatic test_msix_entry_order();
    doorbell_bring_up();
    for (int writer = 0; writer < 2; writer++) begin
      int dest = 1 - writer;
      int entry = BAR0_MSIX_TABLE + 16 * (4 + 2 * writer);
      bit [31:0] address = 32'hFEE0_7000 + 32'(writer << 8);
      bit [31:0] message = 32'hC0DE_0000 + 32'(writer);
      string what = $sformatf("MSI-X table write of %s", port_name(writer));
      ipn_tlp block;
      ipn_tlp reads[2];
      longint left;
      hold_block(writer, block);
      send(writer, bar0_write(writer, entry, address));
      send(writer, bar0_write(writer, entry + 8, message));
      reads[0] = probe(writer, entry, 2);
      reads[1] = probe(writer, entry + 8);
      send(writer, reads[0]);
      send(writer, reads[1]);
      wait_rx_idle(writer);
      cycles(300);
      foreach (reads[i]) expect_waiting(reads[i], writer, what);

      sink[dest].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(400);
      left = block_left(writer, block, 1, what);
      expect_answer(reads[0], writer, address, left, what);
      expect_answer(reads[1], writer, message, left, what);
    end
    log_words(0);
    min_tx = 2 * 35;
  endtask

  // A reset of the other port discards the 64-byte write but not the writer's MSI-X table
  // writes queued behind it, so a read of the entry and the message of a ring after the reset
  // both carry the new entry
  task automatic test_msix_entry_reset();
    doorbell_bring_up();
    for (int writer = 0; writer < 2; writer++) begin
      int other = 1 - writer;
      int vector = 6 + 2 * writer;
      int entry = BAR0_MSIX_TABLE + 16 * vector;
      bit [31:0] old_address = 32'hFEE0_5000 + 32'(writer << 8);
      bit [31:0] old_message = 32'h01D0_0000 + 32'(writer);
      bit [31:0] new_address = 32'hFEE0_9000;
      bit [31:0] new_message = 32'hC0DE_F00D;
      string what = $sformatf("MSI-X table write of %s, reset of %s", port_name(writer),
                              port_name(other));
      ipn_tlp block;
      ipn_tlp read;
      longint rung;
      longint sent_new = -1;
      longint sent_other = -1;
      send(writer, bar0_write(writer, entry, old_address));
      send_settled(writer, bar0_write(writer, entry + 8, old_message), 100);
      hold_block(writer, block);
      send(writer, bar0_write(writer, entry, new_address));
      send(writer, bar0_write(writer, entry + 8, new_message));
      wait_rx_idle(writer);
      cycles(50);
      port_reset(other, 4);
      sink[other].withhold[CLASS_P] = 0;
      cycles(200);

      // A ring from the other side raises the writer's vector
      rung = tb_cycle;
      send_settled(other, bar0_write(other, BAR0_DB_RING, 32'h1 << vector), 300);
      read = probe(writer, entry + 8);
      send_settled(writer, read, 200);
      foreach (monitor.ports[writer].word_head[i]) begin
        bit [127:0] head = monitor.ports[writer].word_head[i];
        if (head[31:24] != 8'h40 || head[9:0] != 1) continue;
        if (head[95:64] == new_address && head[127:96] == new_message)
          sent_new = monitor.ports[writer].word_start[i];
        else if (head[95:64] inside {old_address, new_address} ||
                 head[127:96] inside {old_message, new_message})
          sent_other = monitor.ports[writer].word_start[i];
      end
      if (sent_other >= 0)
        tb_fail($sformatf("%s: MSI-X write in cycle %0d without the new entry", what, sent_other));
      if (sent_new < 0) tb_fail($sformatf("%s: no MSI-X write with the new entry", what));
      else if (sent_new <= rung)
        tb_fail($sformatf("%s: MSI-X write in cycle %0d, before the ring in cycle %0d", what,
                          sent_new, rung));
      expect_answer(read, writer, new_message, -1, what);
      void'(block_left(writer, block, 0, what));
      send(writer, bar0_write(writer, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      msix_restore(other);
    end
    log_words(0);
    min_tx = 2 * 33;
  endtask

  // Producer and consumer: data toward the consumer, whose credits come back slowly, then a
  // scratchpad flag, which the consumer polls through its own BAR0
  task automatic test_scratch_flag_poll();
    doorbell_bring_up();
    for (int round = 0; round < 4; round++) begin
      int producer = round % 2;
      int consumer = 1 - producer;
      int flag = BAR0_SCRATCH + 4 * (3 + round);
      bit [31:0] value = 32'hF1A6_F000 + 32'(round);
      string what = $sformatf("flag of %s", port_name(producer));
      ipn_port_monitor out = monitor.ports[consumer];
      ipn_tlp polls[$];
      int total = 0;
      int arrived = 0;
      longint data_done = -1;
      longint first_seen = -1;
      bit seen = 0;
      log_words(1);
      sink[consumer].slow_divider = 6;
      sink[consumer].ready_percent = 60;
      for (int i = 0; i < 48; i++) begin
        ipn_tlp tlp = window_write(producer, 256);
        total += tlp.payload.size();
        send(producer, tlp);
      end
      send(producer, bar0_write(producer, flag, value));

      while (!seen && polls.size() < 400) begin
        ipn_tlp tlp = probe(consumer, flag);
        bit [31:0] data;
        polls.push_back(tlp);
        send(consumer, tlp);
        cycles(24);
        foreach (polls[i]) if (answered(polls[i], consumer, data) >= 0 && data == value) seen = 1;
      end
      sink[consumer].slow_divider = 1;
      sink[consumer].ready_percent = 100;
      wait_all_idle();
      cycles(300);

      foreach (out.word_head[i]) begin
        bit [31:0] dw0 = out.word_head[i][31:0];
        if (dw0[31:30] != 2'b01 || dw0[28:24] != 5'b00000 || data_done >= 0) continue;
        arrived += dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
        if (arrived >= total) data_done = out.word_end[i];
      end
      foreach (polls[i]) begin
        bit [31:0] data;
        longint cycle = answered(polls[i], consumer, data);
        if (cycle >= 0 && data == value && (first_seen < 0 || cycle < first_seen))
          first_seen = cycle;
      end
      if (data_done < 0)
        tb_fail($sformatf("%s: %0d of %0d data DWs left %s", what, arrived, total,
                          port_name(consumer)));
      else if (first_seen < 0)
        tb_fail($sformatf("%s: never seen in %0d polls", what, polls.size()));
      else if (first_seen <= data_done)
        tb_fail($sformatf("%s: seen in cycle %0d, before the data had left %s in cycle %0d", what,
                          first_seen, port_name(consumer), data_done));
    end
    log_words(0);
    min_tx = 4 * 48;
  endtask

  // First beats of the port's MSI-X writes to address, as logged
  function automatic void msix_sent(int port, bit [31:0] address, ref longint starts[$],
                                    ref bit [31:0] messages[$]);
    ipn_port_monitor out = monitor.ports[port];
    starts.delete();
    messages.delete();
    foreach (out.word_head[i]) begin
      bit [127:0] head = out.word_head[i];
      if (head[31:24] == 8'h40 && head[9:0] == 1 && head[95:64] == address) begin
        starts.push_back(out.word_start[i]);
        messages.push_back(head[127:96]);
      end
    end
  endfunction

  // The writer masks vector n in its table and then unmasks doorbell bit n, which is set, both
  // behind its 64-byte write toward the other port. The unmask lands after the vector mask, so
  // the event goes to the PBA, and the message leaves only when the vector is unmasked again.
  task automatic test_msix_unmask_order();
    doorbell_bring_up();
    for (int writer = 0; writer < 2; writer++) begin
      int dest = 1 - writer;
      int vector = 10 + 2 * writer;
      int entry = BAR0_MSIX_TABLE + 16 * vector;
      bit [31:0] address = 32'(msix_address(writer, vector));
      string what = $sformatf("doorbell unmask of %s behind its vector mask", port_name(writer));
      longint starts[$];
      bit [31:0] messages[$];
      ipn_tlp block;
      ipn_tlp pba;
      longint left;
      longint unmasked;

      // Doorbell bit set while masked, so no event yet
      send_settled(writer, bar0_write(writer, BAR0_DB_MASK, 32'h1 << vector), 100);
      send_settled(dest, bar0_write(dest, BAR0_DB_RING, 32'h1 << vector), 200);

      hold_block(writer, block);
      send(writer, bar0_write(writer, entry + 12, 1));
      send(writer, bar0_write(writer, BAR0_DB_MASK, 0));
      wait_rx_idle(writer);
      cycles(300);
      msix_sent(writer, address, starts, messages);
      if (starts.size() != 0)
        tb_fail($sformatf("%s: MSI-X write in cycle %0d while both writes wait behind data", what,
                          starts[0]));

      sink[dest].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(300);
      left = block_left(writer, block, 1, what);
      pba = probe(writer, BAR0_MSIX_PBA);
      send_settled(writer, pba, 200);
      expect_answer(pba, writer, 32'h1 << vector, left, what);

      unmasked = tb_cycle;
      send_settled(writer, bar0_write(writer, entry + 12, 0), 300);
      msix_sent(writer, address, starts, messages);
      if (starts.size() != 1)
        tb_fail($sformatf("%s: %0d MSI-X writes of vector %0d, expected one after its unmask",
                          what, starts.size(), vector));
      else if (starts[0] <= unmasked)
        tb_fail($sformatf("%s: MSI-X write in cycle %0d, before the vector unmask in cycle %0d",
                          what, starts[0], unmasked));

      send_settled(writer, bar0_write(writer, BAR0_DB_STATUS, 32'hFFFF_FFFF), 100);
    end
    log_words(0);
    min_tx = 2 * 34;
  endtask

  // The writer programs an MSI-X entry while the other port is held in reset. The reset flushes
  // the writer's queue, so the writes take effect at once and a ring after the reset sends its
  // message to the new entry.
  task automatic test_msix_entry_flushed();
    doorbell_bring_up();
    for (int round = 0; round < 2; round++) begin
      int writer = 1 - round;
      int other = round;
      int vector = 12 + 2 * writer;
      int entry = BAR0_MSIX_TABLE + 16 * vector;
      bit [31:0] old_address = 32'(msix_address(writer, vector));
      bit [31:0] address = 32'hFEE0_A000 + 32'(writer << 8);
      bit [31:0] message = 32'hC0DE_0A00 + 32'(writer);
      string what = $sformatf("MSI-X entry of %s written in the reset of %s", port_name(writer),
                              port_name(other));
      longint starts[$];
      bit [31:0] messages[$];
      ipn_tlp read;

      log_words(1);
      fork
        port_reset(other, 300);
        begin
          cycles(60);
          send(writer, bar0_write(writer, entry, address));
          send(writer, bar0_write(writer, entry + 8, message));
        end
      join
      msix_restore(other);

      send_settled(other, bar0_write(other, BAR0_DB_RING, 32'h1 << vector), 300);
      read = probe(writer, entry + 8);
      send_settled(writer, read, 200);
      expect_answer(read, writer, message, -1, what);
      msix_sent(writer, old_address, starts, messages);
      if (starts.size() != 0)
        tb_fail($sformatf("%s: MSI-X write to the old entry in cycle %0d", what, starts[0]));
      msix_sent(writer, address, starts, messages);
      if (starts.size() != 1)
        tb_fail($sformatf("%s: %0d MSI-X writes to the new entry, expected one", what,
                          starts.size()));
      else if (messages[0] != message)
        tb_fail($sformatf("%s: MSI-X write carries %08h, expected %08h", what, messages[0],
                          message));

      send_settled(writer, bar0_write(writer, BAR0_DB_STATUS, 32'hFFFF_FFFF), 100);
    end
    log_words(0);
    min_tx = 2;
  endtask

  // The sender writes SCRATCH0 = 1 behind its 64-byte write, which waits for the receiver's
  // credits, and writes 2 while a commit into one-way mode runs. The writes take effect in
  // order, so the sender reads 2 after the flip.
  task automatic test_scratch_oneway_entry();
    int x = sender;
    int y = 1 - sender;
    string what = $sformatf("SCRATCH0 of %s across the entry", port_name(x));
    ipn_tlp block;
    ipn_tlp read;
    int status;
    int dropped;
    int drops_before;
    bring_up(layout);
    hold_block(x, block);
    send(x, bar0_write(x, BAR0_SCRATCH, 1));
    wait_rx_idle(x);
    cycles(50);

    axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b1}));
    read_counter(y, CNT_DROP_POSTED, drops_before);
    commit_start();

    // A write of the receiver dropped by rule 7 shows that the entry filters it
    dropped = drops_before;
    for (int i = 0; i < 20 && dropped == drops_before; i++) begin
      send(y, window_write(y, 4, 1));
      wait_rx_idle(y);
      cycles(100);
      read_counter(y, CNT_DROP_POSTED, dropped);
    end
    if (dropped == drops_before)
      tb_fail($sformatf("%s: the entry never filtered %s", what, port_name(y)));
    // Only the sender's own register write holds the flip now, so the entry holds the
    // sender's RX stream and the second write waits at its controller until the flip
    send(x, bar0_write(x, BAR0_SCRATCH, 2));
    cycles(300);
    axil.read(REG_COMMIT_STATUS, status);
    if (!status[0])
      tb_fail($sformatf("%s: the commit went live while SCRATCH0 = 1 still waited behind data",
                        what));
    if (vif[x].rx_ready !== 1'b0)
      tb_fail($sformatf("%s: %s's RX stream was not held while only its own write held the flip",
                        what, port_name(x)));
    sink[y].withhold[CLASS_P] = 0;
    commit_wait(status);
    if (status[1]) tb_fail($sformatf("%s: the commit was refused", what));
    wait_rx_idle(x);

    read = probe(x, BAR0_SCRATCH);
    send(x, read);
    wait_rx_idle(x);
    cycles(300);
    expect_answer(read, x, 2, block_left(x, block, 1, what), what);
    log_words(0);
    min_tx = 34;
  endtask
endclass
