// Own-register writes of one port at a reset of the other port or of its own
class ipn_tests_registers extends ipn_tests_doorbell;

  // The port whose register writes wait behind its data, 1 with +writer=1
  int writer;

  static function bit owns(string name);
    return name inside {"reg_reset_filed", "reg_reset_status_clear", "reg_reset_order",
                        "reg_reset_scratch", "reg_reset_bound", "reg_reset_own"};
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
endclass
