// Own-register writes of one port at a reset of the other port or of its own
class ipn_tests_registers extends ipn_tests_doorbell;

  // The port whose register writes wait behind its data, 1 with +writer=1
  int writer;

  static function bit owns(string name);
    return name inside {"reg_reset_filed", "reg_reset_status_clear", "reg_reset_order",
                        "reg_reset_scratch", "reg_reset_bound", "reg_reset_own",
                        "reg_reset_scratch_kept", "reg_reset_scratch_edge",
                        "reg_reset_scratch_order", "reg_reset_scratch_random",
                        "reg_reset_first_write", "reg_reset_write_behind"};
  endfunction

  virtual task automatic run_test(string name);
    void'($value$plusargs("writer=%d", writer));
    case (name)
      "reg_reset_filed": test_reg_reset_filed();
      "reg_reset_status_clear": test_reg_reset_status_clear();
      "reg_reset_order": test_reg_reset_order();
      "reg_reset_scratch": test_reg_reset_scratch();
      "reg_reset_bound": test_reg_reset_bound();
      "reg_reset_own": test_reg_reset_own();
      "reg_reset_scratch_kept": test_reg_reset_scratch_kept();
      "reg_reset_scratch_edge": test_reg_reset_scratch_edge();
      "reg_reset_scratch_order": test_reg_reset_scratch_order();
      "reg_reset_scratch_random": test_reg_reset_scratch_random();
      "reg_reset_first_write": test_reg_reset_first_write();
      "reg_reset_write_behind": test_reg_reset_write_behind();
      default: super.run_test(name);
    endcase
  endtask

  localparam int ENTRY5_DATA = BAR0_MSIX_TABLE + 16 * 5 + 8;

  function automatic int entry_word(int vector, int word);
    return BAR0_MSIX_TABLE + 16 * vector + 4 * word;
  endfunction

  // Resets

  task automatic reset_begin(int port, output longint first);
    @(negedge mgmt.clk);
    first = tb_cycle;
    vif[port].rst_n <= 1'b0;
  endtask

  task automatic reset_end(int port);
    @(negedge mgmt.clk);
    vif[port].rst_n <= 1'b1;
  endtask

  task automatic reset_for(int port, int count, output longint first);
    reset_begin(port, first);
    cycles(count - 1);
    reset_end(port);
  endtask

  // Sends the TLP from a port whose driver is idle and returns the cycle of its start beat
  task automatic send_now(int port, ipn_tlp tlp, output longint start);
    longint count;
    wait_rx_idle(port);
    count = rx[port].sent_tlps;
    send(port, tlp);
    #2;
    while (rx[port].sent_tlps == count) begin
      @(negedge mgmt.clk);
      #2;
    end
    start = rx[port].last_start_cycle;
  endtask

  // First cycle of the last reset_with_writes and the start beats of its writes, and the other
  // port's polls. These are members, because Verilator gives processes forked inside a loop their
  // own copy of the task's variables.
  longint reset_first;
  longint write_starts[$];
  ipn_tlp poll_probes[$];
  longint poll_starts[$];

  // Holds the port in reset for length cycles and has the writer send each write with its start
  // beat at its offset from the reset's first cycle, which may be negative. A write whose start
  // beat comes in another cycle fails the test. The writer's link pacing is off meanwhile,
  // because a long write just before could leave no budget for a write due at once.
  task automatic reset_with_writes(int port, int length, ipn_tlp writes[$], int offsets[$]);
    int earliest = 0;
    int last = length;
    bit paced = rx[writer].paced;
    reset_first = -1;
    write_starts.delete();
    foreach (offsets[i]) begin
      write_starts.push_back(-1);
      if (offsets[i] < earliest) earliest = offsets[i];
      if (offsets[i] > last) last = offsets[i];
    end
    wait_rx_idle(writer);
    rx[writer].paced = 0;
    @(negedge mgmt.clk);
    reset_first = tb_cycle - earliest;
    while (tb_cycle <= reset_first + last) begin
      longint now = tb_cycle;
      if (now == reset_first) vif[port].rst_n <= 1'b0;
      if (now == reset_first + length) vif[port].rst_n <= 1'b1;
      foreach (offsets[i])
        if (now == reset_first + offsets[i]) begin
          longint count = rx[writer].sent_tlps;
          send(writer, writes[i]);
          #2;
          if (rx[writer].sent_tlps != count) write_starts[i] = rx[writer].last_start_cycle;
          else
            tb_fail($sformatf("the write due %0d cycles from the reset in cycle %0d did not start then",
                              offsets[i], reset_first));
        end
      @(negedge mgmt.clk);
    end
    rx[writer].paced = paced;
  endtask

  // Register reads and their expected values

  ipn_tlp asked[$];
  int asked_port[$];
  bit [31:0] asked_value[$];

  function automatic void ask(int port, int offset, bit [31:0] value);
    ipn_tlp read = probe(port, offset);
    send(port, read);
    asked.push_back(read);
    asked_port.push_back(port);
    asked_value.push_back(value);
  endfunction

  // The read must be answered with value, later than cycle after
  function automatic void check_answer(ipn_tlp read, int port, bit [31:0] value, longint after,
                                       string what);
    bit [31:0] data;
    int offset = int'(read.addr - bar0_base[port]);
    longint cycle = answered(read, port, data);
    if (cycle < 0)
      tb_fail($sformatf("%s: the read of %04h from %s was never answered", what, offset,
                        port_name(port)));
    else if (data != value)
      tb_fail($sformatf("%s: the read of %04h from %s returned %08h, expected %08h", what, offset,
                        port_name(port), data, value));
    else if (cycle <= after)
      tb_fail($sformatf("%s: the read of %04h from %s was answered in cycle %0d, not after cycle %0d",
                        what, offset, port_name(port), cycle, after));
  endfunction

  // Waits for every asked read and checks its value
  task automatic check_asked(string what);
    wait_both_idle(4000, what);
    cycles(300);
    foreach (asked[i]) check_answer(asked[i], asked_port[i], asked_value[i], -1, what);
    asked.delete();
    asked_port.delete();
    asked_value.delete();
  endtask

  // Writes one register of the writer and waits until a read returns it
  task automatic set_register(int offset, bit [31:0] value, string what);
    send(writer, bar0_write(writer, offset, value));
    ask(writer, offset, value);
    check_asked($sformatf("%s, set-up", what));
  endtask

  // One-DW writes of the writer take every posted credit the other port's partner has left. Each
  // round waits until its writes have all left, so none stays queued ahead of the 64-byte write.
  task automatic take_partner_credits();
    int dest = 1 - writer;
    sink[dest].withhold[CLASS_P] = 1;
    for (int round = 0; round < 8; round++) begin
      int start = sink[dest].consumed[CRED_PH];
      int room = (sink[dest].limit[CRED_PH] - start) & 'hFFF;
      int waited = 0;
      if (!credit_fits(sink[dest].limit[CRED_PH], start, 1, 12)) break;
      for (int i = 0; i < room; i++) send(writer, window_write(writer, 4, 1));
      while (((sink[dest].consumed[CRED_PH] - start) & 'hFFF) < room && waited < 2000) begin
        @(negedge mgmt.clk);
        waited++;
      end
    end
    if (credit_fits(sink[dest].limit[CRED_PH], sink[dest].consumed[CRED_PH], 1, 12))
      tb_fail($sformatf("%s partner still grants posted credits", port_name(dest)));
  endtask

  // Starts the word log and sends the writer's 64-byte write, which waits for credits
  task automatic hold_data(output ipn_tlp block);
    log_words(1);
    take_partner_credits();
    block = block_write(writer);
    send(writer, block);
  endtask

  // The 64-byte write must still wait before the reset, or the writes behind it are not queued
  function automatic void expect_block_waiting(ipn_tlp block, string what);
    if (write_left(1 - writer, direct_target(writer, block.addr)) >= 0)
      tb_fail($sformatf("%s: the 64-byte write left %s before the reset", what,
                        port_name(1 - writer)));
  endfunction

  // Starts of the port's MSI-X writes for a vector, with their first four DWs, from the word log
  function automatic void msix_of(int port, int vector, ref longint starts[$],
                                  ref bit [127:0] heads[$]);
    ipn_port_monitor out = monitor.ports[port];
    bit [63:0] target = msix_address(port, vector);
    starts.delete();
    heads.delete();
    foreach (out.word_head[i]) begin
      bit [127:0] head = out.word_head[i];
      bit [31:0] dw0 = head[31:0];
      bit [63:0] addr = dw0[29] ? {head[95:64], head[127:98], 2'b00} :
                                  {32'h0, head[95:66], 2'b00};
      if (dw0[31:30] == 2'b01 && dw0[28:24] == 5'b00000 && dw0[9:0] == 1 && addr == target) begin
        starts.push_back(out.word_start[i]);
        heads.push_back(head);
      end
    end
  endfunction

  // The writer sets entry 5's data and DB_MASK, then writes both again behind its 64-byte write
  // toward the other port, whose partner keeps its credits. The other port's reset discards the
  // 64 bytes, and both writes take effect.
  // Entry 5's data and DB_MASK written behind the writer's held data, then a 4-cycle reset
  // of the port given
  task automatic filed_writes(int reset_port, string what, output ipn_tlp block);
    longint first;
    doorbell_bring_up();
    log_words(1);
    set_register(ENTRY5_DATA, 32'hDA7A_0000, what);
    set_register(BAR0_DB_MASK, 32'hFFFF_FFFF, what);

    hold_data(block);
    send(writer, bar0_write(writer, ENTRY5_DATA, 32'hDA7A_1100));
    send(writer, bar0_write(writer, BAR0_DB_MASK, 32'hFFFF_00FF));
    wait_idle_for(writer, 2000, what);
    cycles(60);
    expect_block_waiting(block, what);
    reset_for(reset_port, 4, first);
    sink[1 - writer].withhold[CLASS_P] = 0;
  endtask

  task automatic test_reg_reset_filed();
    int other = 1 - writer;
    string what = $sformatf("entry 5 data and DB_MASK of %s at the reset of %s",
                            port_name(writer), port_name(other));
    ipn_tlp block;
    filed_writes(other, what, block);

    ask(writer, ENTRY5_DATA, 32'hDA7A_1100);
    ask(writer, BAR0_DB_MASK, 32'hFFFF_00FF);
    check_asked(what);
    void'(block_left(writer, block, 0, what));
    log_words(0);
    min_tx = 32 + 4;
  endtask

  // Doorbell bits rung while masked, then a status clear of some of them and an unmask of all,
  // both behind the writer's data. At the other port's reset the clear lands first, so only
  // the bits still set raise an event when the unmask lands.
  task automatic test_reg_reset_status_clear();
    int other = 1 - writer;
    bit [31:0] rung = 32'h0000_0FF0;
    bit [31:0] cleared = 32'h0000_00F0;
    string what = $sformatf("DB_STATUS clear of %s at the reset of %s", port_name(writer),
                            port_name(other));
    ipn_tlp block;
    longint first;
    longint starts[$];
    bit [127:0] heads[$];
    doorbell_bring_up();
    log_words(1);
    set_register(BAR0_DB_MASK, 32'hFFFF_FFFF, what);
    send_settled(other, bar0_write(other, BAR0_DB_RING, rung), 300);
    ask(writer, BAR0_DB_STATUS, rung);
    check_asked($sformatf("%s, set-up", what));

    hold_data(block);
    send(writer, bar0_write(writer, BAR0_DB_STATUS, cleared));
    send(writer, bar0_write(writer, BAR0_DB_MASK, 32'h0));
    wait_idle_for(writer, 2000, what);
    cycles(60);
    expect_block_waiting(block, what);
    reset_for(other, 4, first);
    sink[other].withhold[CLASS_P] = 0;

    ask(writer, BAR0_DB_STATUS, rung & ~cleared);
    ask(writer, BAR0_DB_MASK, 32'h0);
    ask(writer, BAR0_MSIX_PBA, 32'h0);
    check_asked(what);
    void'(block_left(writer, block, 0, what));

    // One message for each bit left set, none for a cleared bit
    for (int vector = 0; vector < 32; vector++) begin
      if (!rung[vector]) continue;
      msix_of(writer, vector, starts, heads);
      if (cleared[vector] && starts.size() != 0)
        tb_fail($sformatf("%s: MSI-X write of cleared vector %0d in cycle %0d", what, vector,
                          starts[0]));
      else if (!cleared[vector] && starts.size() != 1)
        tb_fail($sformatf("%s: %0d MSI-X writes of vector %0d, expected one", what,
                          starts.size(), vector));
      else if (!cleared[vector] && starts[0] < first)
        tb_fail($sformatf("%s: MSI-X write of vector %0d in cycle %0d, before the reset in cycle %0d",
                          what, vector, starts[0], first));
    end
    log_words(0);
    min_tx = 32 + 5;
  endtask

  // Four writes each to one MSI-X data word and to DB_MASK, behind the writer's data. Reads of
  // both that arrive before the other port's reset, or during it, return the last values.
  task automatic test_reg_reset_order();
    int other = 1 - writer;
    int data_word = entry_word(9, 2);
    doorbell_bring_up();
    for (int round = 0; round < 2; round++) begin
      bit during = round == 1;
      string what = $sformatf("order of %s's writes, read %s the reset of %s", port_name(writer),
                              during ? "during" : "before", port_name(other));
      bit [31:0] data_last;
      bit [31:0] mask_last;
      ipn_tlp block;
      ipn_tlp reads[2];
      longint first;
      hold_data(block);
      for (int i = 0; i < 4; i++) begin
        data_last = {16'hDA7A, 4'(round), 4'(i), 8'h09};
        mask_last = {8'(16 * round + i), 8'hC3, 16'h5A5A};
        send(writer, bar0_write(writer, data_word, data_last));
        send(writer, bar0_write(writer, BAR0_DB_MASK, mask_last));
      end
      reads[0] = probe(writer, data_word);
      reads[1] = probe(writer, BAR0_DB_MASK);
      if (!during) begin
        foreach (reads[i]) send(writer, reads[i]);
      end
      wait_idle_for(writer, 2000, what);
      cycles(60);
      expect_block_waiting(block, what);
      foreach (reads[i]) if (!during) expect_waiting(reads[i], writer, what);

      reset_begin(other, first);
      if (during) begin
        cycles(2);
        foreach (reads[i]) send(writer, reads[i]);
        wait_rx_idle(writer);
        if (rx[writer].last_start_cycle >= first + 30)
          tb_fail($sformatf("%s: the last read started in cycle %0d, after the reset", what,
                            rx[writer].last_start_cycle));
      end
      while (tb_cycle < first + 29) @(negedge mgmt.clk);
      reset_end(other);
      sink[other].withhold[CLASS_P] = 0;
      wait_both_idle(4000, what);
      cycles(300);

      check_answer(reads[0], writer, data_last, first, what);
      check_answer(reads[1], writer, mask_last, first, what);
      void'(block_left(writer, block, 0, what));
    end
    log_words(0);
    min_tx = 2 * (32 + 2);
  endtask

  // A scratchpad write behind the writer's data is discarded by the other port's reset. One that
  // arrives 60 cycles into a reset of the other port takes effect, and so does an MSI-X table
  // write behind it.
  task automatic test_reg_reset_scratch();
    int other = 1 - writer;
    int pad = BAR0_SCRATCH + 4 * (4 + writer);
    int data_word = entry_word(14, 2);
    bit [31:0] old = 32'h0D1D_0000 + 32'(writer);
    bit [31:0] message = 32'hC0DE_0E00 + 32'(writer);
    string what = $sformatf("scratchpad write of %s behind data at the reset of %s",
                            port_name(writer), port_name(other));
    ipn_tlp block;
    longint first;
    doorbell_bring_up();
    log_words(1);
    set_register(pad, old, what);

    // Queued behind data
    hold_data(block);
    send(writer, bar0_write(writer, pad, 32'h5C1A_7C00));
    wait_idle_for(writer, 2000, what);
    cycles(60);
    expect_block_waiting(block, what);
    reset_for(other, 4, first);
    sink[other].withhold[CLASS_P] = 0;
    cycles(300);
    ask(writer, pad, old);
    ask(other, pad, old);
    check_asked(what);
    void'(block_left(writer, block, 0, what));

    // Arriving in the reset
    what = $sformatf("scratchpad and MSI-X writes of %s in the reset of %s", port_name(writer),
                     port_name(other));
    reset_begin(other, first);
    cycles(60);
    send(writer, bar0_write(writer, pad, 32'h5C1A_7C01));
    send(writer, bar0_write(writer, data_word, message));
    wait_rx_idle(writer);
    if (rx[writer].last_start_cycle >= first + 300)
      tb_fail($sformatf("%s: the writes started in cycle %0d, after the reset", what,
                        rx[writer].last_start_cycle));
    while (tb_cycle < first + 299) @(negedge mgmt.clk);
    reset_end(other);
    cycles(300);
    ask(writer, pad, 32'h5C1A_7C01);
    ask(other, pad, 32'h5C1A_7C01);
    ask(writer, data_word, message);
    check_asked(what);
    log_words(0);
    min_tx = 32 + 5 + 1;
  endtask

  // 60 register writes behind the writer's data: 56 to the data words of entries 27 down to 0,
  // twice over, and 4 to DB_MASK. After the other port's reset every word holds its last value.
  // A ring from the other port whose start beat comes more than 72 cycles after the reset's
  // first cycle must send its message with the last value of entry 0, which was written last.
  task automatic test_reg_reset_bound();
    int other = 1 - writer;
    string what = $sformatf("60 register writes of %s at the reset of %s", port_name(writer),
                            port_name(other));
    bit [31:0] final_data[28];
    bit [31:0] final_mask;
    int written = 0;
    ipn_tlp block;
    ipn_tlp early;
    longint first;
    longint ring_start;
    longint starts[$];
    bit [127:0] heads[$];
    bit [31:0] data;
    longint cycle;
    doorbell_bring_up();

    hold_data(block);
    for (int i = 0; i < 60; i++) begin
      if (i % 15 == 7) begin
        final_mask = {8'h00, 8'(i), 16'hF0F0};
        send(writer, bar0_write(writer, BAR0_DB_MASK, final_mask));
      end else begin
        int vector = 27 - written % 28;
        final_data[vector] = {8'hB0, 8'(writer), 8'(written), 8'(vector)};
        send(writer, bar0_write(writer, entry_word(vector, 2), final_data[vector]));
        written++;
      end
    end
    early = probe(writer, entry_word(0, 2));
    send(writer, early);
    wait_idle_for(writer, 4000, what);
    cycles(60);
    expect_block_waiting(block, what);
    expect_waiting(early, writer, what);

    reset_for(other, 4, first);
    sink[other].withhold[CLASS_P] = 0;
    while (tb_cycle < first + 73) @(negedge mgmt.clk);
    send(other, bar0_write(other, BAR0_DB_RING, 32'h1));
    wait_rx_idle(other);
    ring_start = rx[other].last_start_cycle;
    if (ring_start <= first + 72)
      tb_fail($sformatf("%s: the ring started in cycle %0d, within 72 cycles of the reset in cycle %0d",
                        what, ring_start, first));
    wait_both_idle(4000, what);
    cycles(300);

    msix_of(writer, 0, starts, heads);
    if (starts.size() != 1)
      tb_fail($sformatf("%s: %0d MSI-X writes of vector 0, expected one", what, starts.size()));
    else if (heads[0][127:96] != final_data[0])
      tb_fail($sformatf("%s: the MSI-X write in cycle %0d carries %08h, expected %08h as the ring started %0d cycles after the reset",
                        what, starts[0], heads[0][127:96], final_data[0], ring_start - first));

    // The read that waited gives an upper bound on when the last write landed
    cycle = answered(early, writer, data);
    check_answer(early, writer, final_data[0], first, what);
    if (cycle >= 0)
      $display("%s: the read queued behind them was answered %0d cycles after the reset began",
               what, cycle - first);

    for (int vector = 0; vector < 28; vector++)
      ask(writer, entry_word(vector, 2), final_data[vector]);
    ask(writer, BAR0_DB_MASK, final_mask);
    check_asked(what);
    void'(block_left(writer, block, 0, what));
    log_words(0);
    min_tx = 32 + 1 + 29;
  endtask

  // As the filed case, but the writer's own port resets. Its queued writes are discarded, and
  // the entry and the mask read their reset values right after the reset and later.
  task automatic test_reg_reset_own();
    string what = $sformatf("entry 5 data and DB_MASK of %s at its own reset",
                            port_name(writer));
    ipn_tlp block;
    filed_writes(writer, what, block);

    for (int round = 0; round < 2; round++) begin
      for (int word = 0; word < 4; word++) ask(writer, entry_word(5, word), word == 3 ? 1 : 0);
      ask(writer, BAR0_DB_MASK, 32'hFFFF_FFFF);
      check_asked($sformatf("%s, %s", what, round == 0 ? "at once" : "later"));
      cycles(400);
    end
    void'(block_left(writer, block, 0, what));
    log_words(0);
    min_tx = 32 + 10;
  endtask

  // Scratchpad writes around a reset of the other port

  localparam int SCRATCH6 = BAR0_SCRATCH + 4 * 6;

  // The writer sets SCRATCH6, and the other port is reset for 120 cycles. The writer's new value
  // arrives 10 or 60 cycles into the reset, and both ports read it afterwards.
  task automatic test_reg_reset_scratch_kept();
    int other = 1 - writer;
    int delays[2] = '{10, 60};
    doorbell_bring_up();
    log_words(1);
    foreach (delays[k]) begin
      string what = $sformatf("SCRATCH6 of %s %0d cycles into a 120-cycle reset of %s",
                              port_name(writer), delays[k], port_name(other));
      ipn_tlp writes[$];
      int offsets[$];
      set_register(SCRATCH6, 32'h01D0_000A, what);
      writes.push_back(bar0_write(writer, SCRATCH6, 32'h5C4A_7C0A));
      offsets.push_back(delays[k]);
      reset_with_writes(other, 120, writes, offsets);
      ask(writer, SCRATCH6, 32'h5C4A_7C0A);
      check_asked(what);
      ask(other, SCRATCH6, 32'h5C4A_7C0A);
      check_asked(what);
    end
    log_words(0);
    min_tx = 2 * 3;
  endtask

  // A scratchpad write whose start beat comes one cycle before an 8-cycle reset of the other
  // port, or in its first cycle, is discarded, and one in its second or third cycle is kept. Then
  // a scratchpad write waits behind the writer's data when a 30-cycle reset starts and is
  // discarded, while one in the reset's second cycle is kept.
  task automatic test_reg_reset_scratch_edge();
    int other = 1 - writer;
    int pad = BAR0_SCRATCH + 4 * 9;
    int queued_pad = BAR0_SCRATCH + 4 * 10;
    string what;
    ipn_tlp block;
    ipn_tlp writes[$];
    int offsets[$];
    doorbell_bring_up();
    log_words(1);
    for (int offset = -1; offset <= 2; offset++) begin
      bit [31:0] old = 32'h01D0_0900 + 32'(offset + 1);
      bit [31:0] value = 32'h5C4A_7C00 + 32'(offset + 1);
      bit [31:0] expected = offset >= 1 ? value : old;
      what = $sformatf("scratchpad write of %s %0d cycles from the first cycle of a reset of %s",
                       port_name(writer), offset, port_name(other));
      set_register(pad, old, what);
      writes.delete();
      offsets.delete();
      writes.push_back(bar0_write(writer, pad, value));
      offsets.push_back(offset);
      reset_with_writes(other, 8, writes, offsets);
      cycles(100);
      ask(writer, pad, expected);
      ask(other, pad, expected);
      check_asked(what);
    end

    what = $sformatf("scratchpad writes of %s behind data and in a reset of %s", port_name(writer),
                     port_name(other));
    set_register(pad, 32'h01D0_0910, what);
    set_register(queued_pad, 32'h01D0_0A10, what);
    hold_data(block);
    send(writer, bar0_write(writer, queued_pad, 32'h5C4A_7CA0));
    wait_idle_for(writer, 2000, what);
    cycles(60);
    expect_block_waiting(block, what);
    writes.delete();
    offsets.delete();
    writes.push_back(bar0_write(writer, pad, 32'h5C4A_7C91));
    offsets.push_back(1);
    reset_with_writes(other, 30, writes, offsets);
    sink[other].withhold[CLASS_P] = 0;
    cycles(100);
    for (int p = 0; p < 2; p++) begin
      ask(p, queued_pad, 32'h01D0_0A10);
      ask(p, pad, 32'h5C4A_7C91);
    end
    check_asked(what);
    void'(block_left(writer, block, 0, what));
    log_words(0);
    min_tx = 4 * 3 + 4;
  endtask

  // Starts of the probes' completions on a port's TX, with the first DW of their data
  function automatic void probe_answers(int port, ipn_tlp probes[$], ref longint starts[$],
                                        ref bit [31:0] values[$]);
    starts.delete();
    values.delete();
    foreach (probes[i]) begin
      bit [31:0] data;
      starts.push_back(answered(probes[i], port, data));
      values.push_back(data);
    end
  endfunction

  // The other port reads SCRATCH6 every 3 cycles, from first to last cycles after the first cycle
  // of the reset that reset_with_writes holds or held
  task automatic poll_scratch(int first, int last);
    int other = 1 - writer;
    poll_probes.delete();
    poll_starts.delete();
    while (reset_first < 0) @(negedge mgmt.clk);
    while (tb_cycle < reset_first + first) @(negedge mgmt.clk);
    while (tb_cycle < reset_first + last) begin
      ipn_tlp tlp = probe(other, SCRATCH6);
      longint start;
      send_now(other, tlp, start);
      poll_probes.push_back(tlp);
      poll_starts.push_back(start);
      @(negedge mgmt.clk);
      cycles(2);
    end
  endtask

  // The writer's register writes wait behind its data when the other port resets for 4 cycles:
  // entry 4's data word, an unmask of doorbell bit 4 (set, so an MSI-X write follows) and 40
  // writes of entry 20's data word. In the reset it writes SCRATCH6 twice with entry 10's data
  // word between, and after it unmasks bit 10 as well. Every write takes effect in arrival order:
  // the message of vector 4 carries the new entry 4 and leaves before that of vector 10, which
  // carries the new entry 10, and the other port's reads of SCRATCH6 go from old to first to second
  // value and return the second once the message of vector 10 has started.
  task automatic test_reg_reset_scratch_order();
    int other = 1 - writer;
    int v = 4;
    int w = 10;
    bit [31:0] both = (32'h1 << v) | (32'h1 << w);
    bit [31:0] old = 32'h01D0_0006;
    bit [31:0] values[3];
    bit [31:0] data_v = 32'hD1D1_0004;
    bit [31:0] data_w = 32'hD2D2_000A;
    bit [31:0] filler;
    string what = $sformatf("order of %s's register writes across a reset of %s",
                            port_name(writer), port_name(other));
    ipn_tlp block;
    ipn_tlp writes[$];
    int offsets[$];
    longint answers[$];
    bit [31:0] seen[$];
    longint starts_v[$];
    longint starts_w[$];
    bit [127:0] heads_v[$];
    bit [127:0] heads_w[$];
    int stage = 0;
    longint first_new = -1;
    longint first_new_answer = -1;
    values[0] = old;
    values[1] = 32'h5C4A_7C01;
    values[2] = 32'h5C4A_7C02;
    doorbell_bring_up();
    log_words(1);
    set_register(BAR0_DB_MASK, 32'hFFFF_FFFF, what);
    set_register(SCRATCH6, old, what);
    send_settled(other, bar0_write(other, BAR0_DB_RING, both), 300);
    ask(writer, BAR0_DB_STATUS, both);
    check_asked($sformatf("%s, set-up", what));

    hold_data(block);
    send(writer, bar0_write(writer, entry_word(v, 2), data_v));
    send(writer, bar0_write(writer, BAR0_DB_MASK, ~(32'h1 << v)));
    for (int i = 0; i < 40; i++) begin
      filler = {16'hF11E, 8'(writer), 8'(i)};
      send(writer, bar0_write(writer, entry_word(20, 2), filler));
    end
    wait_idle_for(writer, 2000, what);
    cycles(60);
    expect_block_waiting(block, what);

    writes.push_back(bar0_write(writer, SCRATCH6, values[1]));
    writes.push_back(bar0_write(writer, entry_word(w, 2), data_w));
    writes.push_back(bar0_write(writer, SCRATCH6, values[2]));
    writes.push_back(bar0_write(writer, BAR0_DB_MASK, ~both));
    offsets = '{1, 2, 3, 7};
    reset_with_writes(other, 4, writes, offsets);
    sink[other].withhold[CLASS_P] = 0;
    poll_scratch(8, 200);
    wait_both_idle(4000, what);
    cycles(300);

    ask(writer, entry_word(v, 2), data_v);
    ask(writer, entry_word(w, 2), data_w);
    ask(writer, entry_word(20, 2), filler);
    ask(writer, BAR0_DB_MASK, ~both);
    ask(writer, SCRATCH6, values[2]);
    ask(other, SCRATCH6, values[2]);
    check_asked(what);
    void'(block_left(writer, block, 0, what));

    msix_of(writer, v, starts_v, heads_v);
    msix_of(writer, w, starts_w, heads_w);
    if (starts_v.size() != 1 || starts_w.size() != 1)
      tb_fail($sformatf("%s: %0d MSI-X writes of vector %0d and %0d of vector %0d, expected one each",
                        what, starts_v.size(), v, starts_w.size(), w));
    else begin
      if (heads_v[0][127:96] != data_v)
        tb_fail($sformatf("%s: the MSI-X write of vector %0d carries %08h, expected %08h", what, v,
                          heads_v[0][127:96], data_v));
      if (heads_w[0][127:96] != data_w)
        tb_fail($sformatf("%s: the MSI-X write of vector %0d carries %08h, expected %08h", what, w,
                          heads_w[0][127:96], data_w));
      if (starts_v[0] >= starts_w[0])
        tb_fail($sformatf("%s: the MSI-X write of vector %0d in cycle %0d, not before that of vector %0d in cycle %0d",
                          what, v, starts_v[0], w, starts_w[0]));
    end

    // The reads of one port execute in order, so the values they see only move forward
    probe_answers(other, poll_probes, answers, seen);
    foreach (poll_probes[i]) begin
      int found = -1;
      if (seen[i] == values[2] && first_new < 0) begin
        first_new = poll_starts[i];
        first_new_answer = answers[i];
      end
      for (int k = 0; k < 3; k++) if (seen[i] == values[k]) found = k;
      if (answers[i] < 0) begin
        tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d was never answered", what,
                          poll_starts[i]));
        continue;
      end
      if (found < 0 || found < stage)
        tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d returned %08h after value %0d",
                          what, poll_starts[i], seen[i], stage));
      else stage = found;
      if (starts_w.size() == 1 && poll_starts[i] >= starts_w[0] && seen[i] != values[2])
        tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d returned %08h after the MSI-X write of vector %0d in cycle %0d",
                          what, poll_starts[i], seen[i], w, starts_w[0]));
    end
    $display("%s: reset in cycle %0d, MSI-X writes in cycles %0d and %0d, %0d reads from cycle %0d, the second value first read from cycle %0d and answered in cycle %0d",
             what, reset_first, starts_v.size() ? starts_v[0] : -1,
             starts_w.size() ? starts_w[0] : -1, poll_probes.size(),
             poll_starts.size() ? poll_starts[0] : -1, first_new, first_new_answer);
    log_words(0);
    min_tx = 2 + 6 + 32;
  endtask

  // Posted writes toward a port after its reset

  // A 64-byte write of the writer to an address of its own, and where it leaves the other port
  function automatic ipn_tlp marked_write(int index, output bit [63:0] target);
    bit [63:0] addr = bar2_base[writer] + 64'h4_0000 + 64'(256 * index);
    target = direct_target(writer, addr);
    return mem_write(writer, addr, 16, 4'hF, 4'hF);
  endfunction

  // First beat of the posted write to target on the port's TX from cycle after on, -1 if none
  function automatic longint write_started_after(int port, bit [63:0] target, longint after);
    ipn_port_monitor out = monitor.ports[port];
    foreach (out.word_head[i]) begin
      bit [127:0] head = out.word_head[i];
      bit [31:0] dw0 = head[31:0];
      bit [63:0] addr = dw0[29] ? {head[95:64], head[127:96]} : {32'h0, head[95:64]};
      if (out.word_start[i] >= after && dw0[31:30] == 2'b01 && dw0[28:24] == 5'b00000 &&
          (addr & ~64'h3) == target)
        return out.word_start[i];
    end
    return -1;
  endfunction

  // The other port's partner keeps its posted credits while the writer fills its queue toward
  // it: 63 64-byte writes with a DB_MASK write among them, or one held 64-byte write and 63
  // register writes. Then the other port is reset, and its partner starts again from its
  // initial credits. A new 64-byte write of the writer, delay cycles after the reset, has nothing
  // of its port ahead of it, so its header must leave within 32 cycles of its start beat.
  task automatic first_write(int registers, int length, int delay, ref int index, ref int worst);
    int other = 1 - writer;
    string what = $sformatf("first write of %s %0d cycles after a %0d-cycle reset of %s, queue of %s",
                            port_name(writer), delay, length, port_name(other),
                            registers ? "register writes" : "64-byte writes");
    bit [63:0] target;
    ipn_tlp block;
    longint first;
    longint start;
    longint header;
    log_words(1);
    take_partner_credits();
    for (int i = 0; i < 64; i++) begin
      if (i == 31 && !registers) send(writer, bar0_write(writer, BAR0_DB_MASK, 32'hFFFF_FFFF));
      else if (!registers || i == 0) send(writer, marked_write(index++, target));
      else if (i % 2) send(writer, bar0_write(writer, BAR0_DB_MASK, 32'hFFFF_FFFF));
      else send(writer, bar0_write(writer, entry_word(16 + i % 16, 2), {16'hF1A5, 8'(i), 8'(index)}));
    end
    wait_idle_for(writer, 4000, what);
    cycles(60);
    reset_for(other, length, first);
    sink[other].withhold[CLASS_P] = 0;
    while (tb_cycle < first + length + delay) @(negedge mgmt.clk);
    if (vif[other].tx_valid)
      tb_fail($sformatf("%s: %s's TX is busy before the write", what, port_name(other)));
    block = marked_write(index++, target);
    send_now(writer, block, start);
    wait_both_idle(4000, what);
    cycles(200);
    header = write_started_after(other, target, start);
    if (header < 0) begin
      tb_fail($sformatf("%s: the write from cycle %0d never left %s", what, start, port_name(other)));
    end else begin
      $display("FIRST_WRITE %s: start beat %0d cycles after the reset's first cycle, header %0d cycles later",
               what, start - first, header - start);
      if (header - start > worst) worst = int'(header - start);
      if (header - start > 32)
        tb_fail($sformatf("%s: the header left %0d cycles after the start beat in cycle %0d, more than 32",
                          what, header - start, start));
    end
  endtask

  task automatic test_reg_reset_first_write();
    int index = 0;
    int worst = 0;
    doorbell_bring_up();
    first_write(0, 4, 10, index, worst);
    first_write(1, 4, 10, index, worst);
    for (int registers = 0; registers < 2; registers++) begin
      first_write(registers, 1, 10, index, worst);
      first_write(registers, 120, 10, index, worst);
    end
    for (int delay = 0; delay <= 80; delay += 8) begin
      first_write(0, 4, delay, index, worst);
      first_write(1, 1, delay, index, worst);
    end
    $display("FIRST_WRITE worst %0d cycles from start beat to header, target 32", worst);
    log_words(0);
    min_tx = 28;
  endtask

  // A register write of the writer waits for the flushed register writes ahead of it, and a
  // forwarded write behind it waits for it. The writer's queue holds one held 64-byte write and
  // 61 register writes when the other port resets for 4 cycles. A SCRATCH6 write follows in the
  // reset's third cycle (first round) or 2 cycles after it (second round), and a 64-byte write 16
  // cycles after the reset's first cycle. The other port polls SCRATCH6. With N flushed entries,
  // every read whose start beat comes more than N + 8 cycles after the reset's first cycle, or at
  // or after the start beat of the 64-byte write on the other port's TX, must return the new value.
  task automatic test_reg_reset_write_behind();
    int other = 1 - writer;
    int index = 0;
    int flushed = 62;
    doorbell_bring_up();
    log_words(1);
    for (int round = 0; round < 2; round++) begin
      int offset = round == 0 ? 2 : 6;
      bit [31:0] old = 32'h01D0_0B00 + 32'(round);
      bit [31:0] value = 32'h5C4A_7CB0 + 32'(round);
      string what = $sformatf("SCRATCH6 of %s %0d cycles from the first cycle of a reset of %s, with a write behind it",
                              port_name(writer), offset, port_name(other));
      bit [63:0] target;
      ipn_tlp block;
      ipn_tlp writes[$];
      int offsets[$];
      longint answers[$];
      bit [31:0] seen[$];
      longint first;
      longint header;
      longint last_old = -1;
      set_register(SCRATCH6, old, what);
      log_words(1);
      take_partner_credits();
      send(writer, marked_write(index++, target));
      for (int i = 1; i < flushed; i++) begin
        if (i % 2) send(writer, bar0_write(writer, BAR0_DB_MASK, 32'hFFFF_FFFF));
        else send(writer, bar0_write(writer, entry_word(16 + i % 16, 2), {16'hF1A6, 8'(i), 8'(round)}));
      end
      wait_idle_for(writer, 4000, what);
      cycles(60);

      writes.push_back(bar0_write(writer, SCRATCH6, value));
      writes.push_back(marked_write(index++, target));
      offsets = '{offset, 16};
      reset_first = -1;
      fork
        reset_with_writes(other, 4, writes, offsets);
        begin
          while (reset_first < 0) @(negedge mgmt.clk);
          while (tb_cycle < reset_first + 4) @(negedge mgmt.clk);
          sink[other].withhold[CLASS_P] = 0;
        end
        poll_scratch(5, 130);
      join
      first = reset_first;
      wait_both_idle(4000, what);
      cycles(300);
      ask(writer, SCRATCH6, value);
      ask(other, SCRATCH6, value);
      check_asked(what);

      header = write_started_after(other, target, write_starts[1]);
      if (header < 0)
        tb_fail($sformatf("%s: the 64-byte write from cycle %0d never left %s", what, write_starts[1],
                          port_name(other)));
      probe_answers(other, poll_probes, answers, seen);
      foreach (poll_probes[i]) begin
        if (answers[i] < 0) begin
          tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d was never answered", what,
                            poll_starts[i]));
          continue;
        end
        if (seen[i] != value && seen[i] != old)
          tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d returned %08h", what,
                            poll_starts[i], seen[i]));
        if (seen[i] != old) continue;
        last_old = poll_starts[i];
        if (poll_starts[i] > first + flushed + 8)
          tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d returned the old value, %0d cycles after the reset's first cycle with %0d entries flushed",
                            what, poll_starts[i], poll_starts[i] - first, flushed));
        if (header >= 0 && poll_starts[i] >= header)
          tb_fail($sformatf("%s: the read of SCRATCH6 from cycle %0d returned the old value after the 64-byte write started in cycle %0d",
                            what, poll_starts[i], header));
      end
      $display("%s: reset in cycle %0d, last old value read from cycle %0d, 64-byte write from cycle %0d left in cycle %0d",
               what, first, last_old, write_starts[1], header);
    end
    log_words(0);
    min_tx = 2 * 40;
  endtask

  // Random resets under traffic

  bit traffic_paused[2];

  // Window writes and reads, and BAR0 register writes and reads, from one port until the round
  // ends. A class stops while the port has few credits of it left, so that the writes of a reset
  // find posted credits, and so that the driver's queue drains when the port's data is held. The
  // MSI-X table writes go to two words only, because the model keeps every write of a word that
  // a read may still see, and a reset leaves many of them open.
  task automatic scratch_traffic(int p);
    while (!traffic_done) begin
      int roll = $urandom_range(99);
      int pad = BAR0_SCRATCH + 4 * $urandom_range(11);
      bit [3:0] first_be = 4'($urandom_range(15, 1));
      bit posted = roll < 35 || (roll >= 45 && roll < 72);
      int np_left = (rx[p].limit_nph - rx[p].consumed_nph) & 'hFFF;
      if (traffic_paused[p] || rx[p].pending.size() > 8 ||
          (posted && (credits_held(p, 0) < 12 || credits_held(p, 1) < 200)) ||
          (!posted && np_left < 12)) begin
        @(negedge mgmt.clk);
        continue;
      end
      if (roll < 35) send(p, window_write(p));
      else if (roll < 45) send(p, window_read(p));
      else if (roll < 60) send(p, bar0_write(p, pad, $urandom(), first_be));
      else if (roll < 65) send(p, bar0_write(p, BAR0_DB_MASK, $urandom(), first_be));
      else if (roll < 72)
        send(p, bar0_write(p, entry_word(16 + $urandom_range(1), 2), $urandom(), first_be));
      else if (roll < 92) send(p, bar0_read(p, BAR0_SCRATCH + 4 * $urandom_range(15), 1));
      else send(p, bar0_read(p, BAR0_DB_STATUS, 2));
      cycles($urandom_range(6));
    end
  endtask

  // Random offsets from a reset's first cycle, ascending: mostly 1 to 22, some later, some in the
  // first cycle itself
  function automatic void pick_offsets(int length, ref int offsets[$]);
    int count = $urandom_range(3, 1);
    offsets.delete();
    for (int k = 0; k < count; k++) begin
      int roll = $urandom_range(99);
      int offset;
      if (roll < 65) offset = $urandom_range(22, 1);
      else if (roll < 90) offset = $urandom_range(length + 40, 23);
      else offset = 0;
      offsets.push_back(offset);
    end
    offsets.sort();
    for (int k = offsets.size() - 1; k > 0; k--) if (offsets[k] == offsets[k-1]) offsets.delete(k);
  endfunction

  // Rounds of traffic both ways in which one port is reset for 1 to 120 cycles, sometimes with
  // the other port's data held toward it, while the other port writes SCRATCH12 to SCRATCH15 at
  // random offsets from the reset's first cycle. The model checks every read. After each round
  // both ports read the four pads, which must hold the last write that started after the first
  // cycle of its reset. A round with a further reset of either port, which may discard those
  // writes, accepts any value written in it.
  task automatic test_reg_reset_scratch_random();
    int rounds = 24;
    bit [31:0] pad_value[4];
    int kept = 0;
    int discarded = 0;
    int further = 0;
    void'($value$plusargs("rounds=%d", rounds));
    watchdog_cycles = 400000;
    doorbell_bring_up();
    log_words(1);
    for (int k = 0; k < 4; k++) begin
      pad_value[k] = 32'h01D0_0C00 + 32'(k);
      send(k / 2, bar0_write(k / 2, BAR0_SCRATCH + 4 * (12 + k), pad_value[k]));
    end
    wait_both_idle(4000, "set-up");
    cycles(100);

    for (int round = 0; round < rounds; round++) begin
      int victim = $urandom_range(1);
      int roll = $urandom_range(99);
      int length = roll < 15 ? 1 : (roll < 45 ? $urandom_range(8, 2) :
                                    (roll < 75 ? $urandom_range(40, 9) : $urandom_range(120, 41)));
      bit again = $urandom_range(5) == 0;
      bit [31:0] allowed[4][$];
      ipn_tlp writes[$];
      int offsets[$];
      string what;
      writer = 1 - victim;
      what = $sformatf("round %0d, reset of %s for %0d cycles", round, port_name(victim), length);

      traffic_done = 0;
      traffic_paused = '{0, 0};
      if ($urandom_range(1)) sink[victim].withhold[CLASS_P] = 1;
      if ($urandom_range(3) == 0) sink[victim].ready_percent = 30;
      fork
        scratch_traffic(PORT_HOST);
        scratch_traffic(PORT_SECURE);
      join_none
      cycles($urandom_range(1500, 200));

      pick_offsets(length, offsets);
      foreach (offsets[k]) begin
        int pad = 2 * writer + k % 2;
        bit [31:0] value = {8'h5C, 8'(round), 8'(offsets[k]), 8'(16 * writer + k)};
        writes.push_back(bar0_write(writer, BAR0_SCRATCH + 4 * (12 + pad), value));
      end
      // The writer's partner drops the requests it has not started and holds back its
      // completions, so that the writes go out on time
      traffic_paused[writer] = 1;
      memory[writer].hold = 1;
      begin
        ipn_tlp kept_tlps[$];
        foreach (rx[writer].pending[i])
          if (rx[writer].pending[i].typ == 5'b01010) kept_tlps.push_back(rx[writer].pending[i]);
        rx[writer].pending = kept_tlps;
      end
      reset_with_writes(victim, length, writes, offsets);
      memory[writer].hold = 0;
      traffic_paused[writer] = 0;
      for (int k = 0; k < 4; k++) allowed[k].push_back(pad_value[k]);
      foreach (offsets[k]) begin
        int pad = 2 * writer + k % 2;
        if (offsets[k] > 0) begin
          pad_value[pad] = writes[k].payload[0];
          kept++;
        end else begin
          discarded++;
        end
        allowed[pad].push_back(writes[k].payload[0]);
      end
      $display("ROUND %0d: reset of %s for %0d cycles from cycle %0d, scratchpad writes of %s at offsets %p%s",
               round, port_name(victim), length, reset_first, port_name(writer), offsets,
               again ? ", then a further reset" : "");

      if (again) begin
        int port = $urandom_range(1);
        further++;
        cycles($urandom_range(30));
        port_reset(port, $urandom_range(10, 1));
      end
      cycles($urandom_range(1000, 300));
      traffic_done = 1;
      for (int p = 0; p < 2; p++) begin
        sink[p].withhold = '{0, 0, 0};
        sink[p].ready_percent = 100;
      end
      wait_both_idle(40000, what);
      wait_reads(20000);
      cycles(300);

      for (int k = 0; k < 4; k++) begin
        int pad = BAR0_SCRATCH + 4 * (12 + k);
        for (int p = 0; p < 2; p++) begin
          ipn_tlp read = probe(p, pad);
          bit [31:0] data;
          longint start;
          send_now(p, read, start);
          wait_both_idle(4000, what);
          cycles(100);
          if (answered(read, p, data) < 0)
            tb_fail($sformatf("%s: the read of SCRATCH%0d from %s was never answered", what,
                              12 + k, port_name(p)));
          else if (!again && data != pad_value[k])
            tb_fail($sformatf("%s: SCRATCH%0d reads %08h from %s, expected %08h", what, 12 + k,
                              data, port_name(p), pad_value[k]));
          else if (again && !(data inside {allowed[k]}))
            tb_fail($sformatf("%s: SCRATCH%0d reads %08h from %s, which no write of the round explains",
                              what, 12 + k, data, port_name(p)));
          else pad_value[k] = data;
        end
      end
    end
    $display("RANDOM scratchpad writes in a reset of the other port: %0d kept, %0d discarded in the reset's first cycle, %0d rounds with a further reset",
             kept, discarded, further);
    min_tx = rounds * 8;
  endtask

endclass
