// Proxy tag classes under Extended Tag Field Enable
class ipn_tests_ext_tag extends ipn_env;

  static function bit owns(string name);
    return name inside {"ext_tag_toggle", "ext_tag_live16", "ext_tag_containment",
                        "ext_tag_reset_y"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "ext_tag_toggle": test_ext_tag_toggle();
      "ext_tag_live16": test_ext_tag_live16();
      "ext_tag_containment": test_ext_tag_flush(0);
      "ext_tag_reset_y": test_ext_tag_flush(1);
      default: super.run_test(name);
    endcase
  endtask

  // New piece k after a flush must leave within FLUSH_FIRST + FLUSH_EACH * k cycles of it,
  // at most 1,392 for 124 pieces. The new reads are all sent at once, so a bridge short of
  // free tags would wait for the quarantine, one timeout period of 9,900 cycles.
  localparam int FLUSH_FIRST = 400;
  localparam int FLUSH_EACH = 8;
  localparam int FLUSH_TIMEOUT_US = 100;
  localparam int FLUSH_TICK_DIV = 100;

  function automatic void set_ext_tag(int port, bit on);
    cfg_ext_tag_en[port] = on;
    drive_cfg(port);
  endfunction

  // One-piece reads at MRRS 128 with every byte enabled, so that piece_cpl answers them
  task automatic piece_read(int x, int index, int limit = 250);
    int length = 1 + index % 8;
    read(x, 64'h4_0000 + 64'(128 * (index % 1024)), length, 4'hF, length == 1 ? 4'h0 : 4'hF,
         limit);
  endtask

  task automatic wait_waiting(int y, int count, string what);
    int waited = 0;
    while (memory[y].waiting < count && waited < 8000) begin
      @(negedge mgmt.clk);
      waited++;
    end
    if (memory[y].waiting < count)
      tb_fail($sformatf("%s: %0d pieces waiting on %s, expected %0d", what, memory[y].waiting,
                        port_name(y), count));
  endtask

  task automatic take_pieces(int y, int count, ref bit [127:0] headers[$]);
    for (int i = 0; i < count; i++) begin
      bit [127:0] header;
      longint issued;
      next_piece(y, header, issued);
      headers.push_back(header);
    end
  endtask

  function automatic int piece_dws(bit [127:0] header);
    return header[9:0] == 0 ? 1024 : int'(header[9:0]);
  endfunction

  function automatic int piece_tag(bit [127:0] header);
    return int'(header[47:40]);
  endfunction

  task automatic answer(int y, bit [127:0] header);
    send(y, piece_cpl(y, header, 0, piece_dws(header)));
  endtask

  // Pieces that left after the read log was last emptied, without waiting
  function automatic int pieces_out(int y);
    return monitor.ports[y].read_log.size();
  endfunction

  task automatic expect_pieces(int y, int count, string what);
    if (pieces_out(y) != count)
      tb_fail($sformatf("%s: %0d pieces left %s, expected %0d", what, pieces_out(y), port_name(y),
                        count));
  endtask

  task automatic background_reads(int x);
    while (!traffic_done) begin
      random_read(x, 96, 96);
      if ($urandom_range(3) == 0) send(x, window_write(x));
      cycles($urandom_range(12));
    end
    generators--;
  endtask

  task automatic wait_open_reads(int x, string what);
    wait_all_idle();
    wait_reads(40000);
    if (reads_open(x) != 0)
      tb_fail($sformatf("%s: %0d reads of %s without their outcome", what, reads_open(x),
                        port_name(x)));
  endtask

  // The enable falls and rises under read traffic with the partner's non-posted credits
  // withheld around each fall, so pieces wait on offer. Each round first holds 48 pieces live
  // with the enable set, so at least 16 of them carry tags above 31 when it falls.
  task automatic test_ext_tag_toggle();
    bring_up(layout);
    for (int p = 0; p < 2; p++) set_mrrs(p, 0);
    for (int round = 0; round < 6; round++) begin
      int y = round % 2;
      int x = 1 - y;
      int unsigned high = ipn_tb_tag_pkg::high_tags[y];
      int unsigned settled = ipn_tb_tag_pkg::clear_checked[y];
      longint failed = monitor.ports[x].reader_failed;
      string what = $sformatf("round %0d", round);

      set_ext_tag(y, 1);
      memory[y].hold = 1;
      for (int i = 0; i < 48; i++) piece_read(x, i);
      wait_waiting(y, 48, what);
      if (ipn_tb_tag_pkg::high_tags[y] - high < 16)
        tb_fail($sformatf("%s: %0d of 48 live pieces have tags above 31", what,
                          ipn_tb_tag_pkg::high_tags[y] - high));

      sink[y].withhold[CLASS_NP] = 1;
      for (int i = 48; i < 72; i++) piece_read(x, i);
      cycles($urandom_range(300, 150));
      set_ext_tag(y, 0);
      cycles($urandom_range(200, 20));
      memory[y].hold = 0;
      cycles($urandom_range(300, 100));
      sink[y].withhold[CLASS_NP] = 0;

      traffic_done = 0;
      generators = 2;
      fork
        background_reads(x);
        background_reads(y);
      join_none
      for (int toggle = 0; toggle < 3; toggle++) begin
        cycles($urandom_range(500, 150));
        set_ext_tag(y, 1);
        cycles($urandom_range(500, 150));
        sink[y].withhold[CLASS_NP] = 1;
        cycles($urandom_range(150, 40));
        set_ext_tag(y, 0);
        cycles($urandom_range(200, 30));
        sink[y].withhold[CLASS_NP] = 0;
      end
      cycles(300);
      traffic_done = 1;
      while (generators != 0) @(negedge mgmt.clk);
      wait_open_reads(x, what);
      wait_open_reads(y, what);
      if (ipn_tb_tag_pkg::clear_checked[y] == settled)
        tb_fail($sformatf("%s: no piece left %s with the enable settled clear", what,
                          port_name(y)));
      if (monitor.ports[x].reader_failed != failed)
        tb_fail($sformatf("%s: %0d reads of %s failed", what,
                          monitor.ports[x].reader_failed - failed, port_name(x)));
    end
    for (int p = 0; p < 2; p++) set_ext_tag(p, 1);
    min_tx = 6 * 72;
  endtask

  // With the enable clear exactly 16 pieces go out while none is answered, and the 17th
  // only after an answer. Then 40 pieces live with the enable set, and after it falls one
  // new piece per answer from the 25th answer on, when fewer than 16 are live. The oldest
  // piece is always the one answered, because a piece whose data waits behind older reads to
  // return to X may stay live.
  task automatic test_ext_tag_live16();
    bring_up(layout);
    for (int p = 0; p < 2; p++) set_mrrs(p, 0);
    answer_pieces_self(1);
    for (int round = 0; round < 2; round++) begin
      int y = round;
      int x = 1 - y;
      int unsigned tight = ipn_tb_tag_pkg::at_cap_16[y];
      longint failed = monitor.ports[x].reader_failed;
      bit [127:0] live[$];
      bit used[256];
      string what = $sformatf("%s, enable clear", port_name(y));

      set_ext_tag(y, 0);
      cycles(200);
      for (int i = 0; i < 24; i++) piece_read(x, i);
      take_pieces(y, 16, live);
      cycles(600);
      expect_pieces(y, 0, {what, ", nothing answered"});
      foreach (live[i]) begin
        int tag = piece_tag(live[i]);
        if (tag > 31 || used[tag])
          tb_fail($sformatf("%s: piece %0d has tag %0d", what, i, tag));
        used[tag] = 1;
      end

      answer(y, live.pop_front());
      take_pieces(y, 1, live);
      cycles(400);
      expect_pieces(y, 0, {what, ", one answered"});
      for (int taken = 17; live.size() != 0;) begin
        answer(y, live.pop_front());
        if (taken < 24) begin
          take_pieces(y, 1, live);
          taken++;
        end
      end
      wait_read_done(x);
      if (ipn_tb_tag_pkg::at_cap_16[y] == tight)
        tb_fail($sformatf("%s: no piece was checked against the cap at 15 live", what));

      what = $sformatf("%s, enable falls with 40 live", port_name(y));
      set_ext_tag(y, 1);
      cycles(50);
      for (int i = 0; i < 40; i++) piece_read(x, 24 + i);
      take_pieces(y, 40, live);
      cycles(300);
      set_ext_tag(y, 0);
      cycles(200);
      for (int i = 0; i < 10; i++) piece_read(x, 64 + i);
      cycles(400);
      expect_pieces(y, 0, what);
      for (int answered = 1; answered <= 34; answered++) begin
        int expected = answered < 25 ? 0 : answered - 24;
        answer(y, live.pop_front());
        cycles(150);
        if (pieces_out(y) != expected) begin
          tb_fail($sformatf("%s: %0d new pieces after %0d answers, expected %0d", what,
                            pieces_out(y), answered, expected));
          break;
        end
      end
      while (pieces_out(y) != 0) live.push_back(monitor.ports[y].read_log.pop_front());
      foreach (live[i]) answer(y, live[i]);
      wait_read_done(x);
      cycles(100);
      while (pieces_out(y) != 0) answer(y, monitor.ports[y].read_log.pop_front());
      wait_read_done(x);
      if (monitor.ports[x].reader_failed != failed)
        tb_fail($sformatf("%s: %0d reads failed", port_name(y),
                          monitor.ports[x].reader_failed - failed));
      set_ext_tag(y, 1);
    end
    answer_pieces_self(0);
    min_tx = 2 * (24 + 50);
  endtask

  // Every piece of the class in use live, then containment (kind 0) or a reset of Y
  // (kind 1). New reads must issue at once on tags outside the flushed ones, and every old
  // read ends with CA.
  task automatic test_ext_tag_flush(int kind);
    watchdog_cycles = 400000;
    bring_up(layout);
    set_timeout(FLUSH_TIMEOUT_US, FLUSH_TICK_DIV);
    for (int p = 0; p < 2; p++) set_mrrs(p, 0);
    answer_pieces_self(1);
    for (int round = 0; round < 4; round++) begin
      int y = round % 2;
      bit extended = round >= 2;
      int x = 1 - y;
      int cap = extended ? 128 : 16;
      int queued = extended ? 4 : 8;
      int count = extended ? 256 - cap - queued : cap;
      int index = 100 + 300 * round;
      longint failed = monitor.ports[x].reader_failed;
      longint flushed_at;
      longint last;
      longint gap = 0;
      bit [127:0] old[$];
      bit [127:0] fresh[$];
      bit quarantined[256];
      string what = $sformatf("%s, %0d live on %s", kind == 0 ? "containment" : "reset", cap,
                              port_name(y));

      set_ext_tag(y, extended);
      cycles(200);
      for (int i = 0; i < cap + queued; i++) piece_read(x, index + i, 256);
      take_pieces(y, cap, old);
      cycles(400);
      expect_pieces(y, 0, {what, ", before the flush"});
      while (pieces_out(y) != 0) old.push_back(monitor.ports[y].read_log.pop_front());
      foreach (old[i]) quarantined[piece_tag(old[i])] = 1;

      if (kind == 0) begin
        ipn_tlp bad = window_write(y, 64, 4);
        bad.extra_dws = 2;
        send(y, bad);
        wait_rx_idle(y);
        cycles(40);
        expect_contained(what, 18);
        leave_containment();
      end else begin
        port_reset(y, 20);
        cycles(8);
      end
      flushed_at = tb_cycle;
      last = flushed_at;

      for (int i = 0; i < count; i++) piece_read(x, index + cap + queued + i, 256);
      for (int i = 0; i < count; i++) begin
        bit [127:0] header;
        longint issued;
        next_piece(y, header, issued);
        fresh.push_back(header);
        if (issued - last > gap) gap = issued - last;
        last = issued;
        if (issued - flushed_at > FLUSH_FIRST + FLUSH_EACH * i) begin
          tb_fail($sformatf("%s: new piece %0d left %0d cycles after the flush, bound %0d", what,
                            i, issued - flushed_at, FLUSH_FIRST + FLUSH_EACH * i));
          break;
        end
        if (quarantined[piece_tag(header)])
          tb_fail($sformatf("%s: new piece %0d took tag %0d of a flushed piece", what, i,
                            piece_tag(header)));
        if (!extended && piece_tag(header) > 31)
          tb_fail($sformatf("%s: new piece %0d took tag %0d", what, i, piece_tag(header)));
      end
      $display("FLUSH %s: %0d new pieces out in %0d cycles, at most %0d apart", what,
               fresh.size(), last - flushed_at, gap);
      for (int waited = 0; waited < 5000 && reads_open(x) > count; waited++) @(negedge mgmt.clk);
      if (monitor.ports[x].reader_failed - failed != cap + queued)
        tb_fail($sformatf("%s: %0d old reads ended with CA, expected %0d", what,
                          monitor.ports[x].reader_failed - failed, cap + queued));

      failed = monitor.ports[x].reader_failed;
      foreach (fresh[i]) answer(y, fresh[i]);
      wait_read_done(x);
      if (monitor.ports[x].reader_failed != failed)
        tb_fail($sformatf("%s: %0d new reads failed", what,
                          monitor.ports[x].reader_failed - failed));
      expect_pieces(y, 0, {what, ", after the new reads"});

      // The flushed tags wait one timeout period before the next round needs them
      cycles(FLUSH_TIMEOUT_US * FLUSH_TICK_DIV + 200);
      set_ext_tag(y, 1);
    end
    answer_pieces_self(0);
    min_tx = 2 * (2 * 16 + 8) + 2 * (2 * 128 + 8);
    min_err = 4;
  endtask
endclass
