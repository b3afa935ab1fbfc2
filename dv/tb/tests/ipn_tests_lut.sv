// Lookup-table windows
class ipn_tests_lut extends ipn_env;

  static function bit owns(string name);
    return name inside {"lut_segments", "lut_sizes", "lut_invalid", "lut_boundary", "lut_remap",
                        "lut_traffic", "lut_direct", "lut_lock", "lut_regs"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "lut_segments": test_lut_segments();
      "lut_sizes": test_lut_sizes();
      "lut_invalid": test_lut_invalid();
      "lut_boundary": test_lut_boundary();
      "lut_remap": test_lut_remap();
      "lut_traffic": test_lut_traffic();
      "lut_direct": test_lut_direct();
      "lut_lock": test_lut_lock();
      "lut_regs": test_lut_regs();
      default: super.run_test(name);
    endcase
  endtask

  // Every segment of both windows written and read, in index order and then shuffled
  task automatic test_lut_segments();
    int order[128];
    lut_bring_up(20, 20);
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 70;
    fork
      for (int i = 0; i < 128; i++) begin
        send(0, lut_write(0, i, segment_offset(0)));
        lut_read(0, i, segment_offset(0), 64, 64);
      end
      for (int i = 0; i < 128; i++) begin
        send(1, lut_write(1, i, segment_offset(1)));
        lut_read(1, i, segment_offset(1), 64, 64);
      end
    join
    wait_all_idle();
    wait_reads(20000);

    // New targets for every segment, visited in random order
    for (int side = 0; side < 2; side++) fill_segments(side);
    commit_expect(0);
    foreach (order[i]) order[i] = i;
    order.shuffle();
    for (int i = 0; i < 128; i++)
      for (int p = 0; p < 2; p++) begin
        send(p, lut_write(p, order[i], segment_offset(p)));
        send(p, lut_write(p, 127 - order[i], segment_offset(p), 1));
      end
    wait_all_idle();
    min_tx = 2 * 128 * 4;
    min_reads = 40;
  endtask

  // Window sizes 20 and 36 on each side: first and last segments, first and last bytes
  task automatic test_lut_sizes();
    for (int phase = 0; phase < 2; phase++) begin
      int size[2];
      size[0] = phase == 0 ? 20 : 36;
      size[1] = phase == 0 ? 36 : 20;
      if (phase == 0) begin
        lut_bring_up(size[0], size[1], 90);
      end else begin
        for (int side = 0; side < 2; side++) begin
          lut_place(side, size[side]);
          fill_segments(side, 90);
          program_lut(side);
        end
        commit_expect(0);
      end
      seg_valid[0][0] = 1;
      seg_valid[0][127] = 1;
      seg_valid[1][0] = 1;
      seg_valid[1][127] = 1;
      for (int side = 0; side < 2; side++) begin
        write_segment(side, 0);
        write_segment(side, 127);
      end
      commit_expect(0);
      for (int p = 0; p < 2; p++) begin
        bit [63:0] last = segment_bytes(p) - 4;
        send(p, lut_write(p, 0, 0, 1));
        send(p, lut_write(p, 0, 0, 64));
        send(p, lut_write(p, 127, last, 1));
        send(p, lut_write(p, 127, last - 252, 64));
        lut_read(p, 0, 0, 1);
        lut_read(p, 127, last - 'hFFC, 1024, 200, 1);
        send(p, mem_write(p, lut_address(p, 0, 0) + (64'd1 << lut_exp[p]), 2, 4'hF, 4'hF));
        send(p, mem_read(p, lut_address(p, 127, last) + 64'd4, 1, 4'hF, 4'h0));
      end
      fork
        for (int i = 0; i < 150; i++) begin
          int index = $urandom_range(127);
          send(0, lut_write(0, index, segment_offset(0)));
          if (i % 3 == 0) lut_read(0, index, segment_offset(0), 128, 64);
        end
        for (int i = 0; i < 150; i++) begin
          int index = $urandom_range(127);
          send(1, lut_write(1, index, segment_offset(1)));
          if (i % 3 == 0) lut_read(1, index, segment_offset(1), 128, 64);
        end
      join
      wait_all_idle();
      wait_reads(20000);
    end
    min_tx = 2 * 2 * 140;
    min_err = 2 * 2 * 2;
  endtask

  // Invalid segments, a disabled window and sizes outside 20 to 36 are outside the window
  task automatic test_lut_invalid();
    lut_bring_up(20, 23, 50);
    for (int round = 0; round < 2; round++) begin
      for (int i = 0; i < 128; i++)
        for (int p = 0; p < 2; p++) begin
          if (seg_valid[p][i]) begin
            send(p, lut_write(p, i, segment_offset(p)));
          end else begin
            send(p, lut_write(p, i, segment_offset(p)));
            send(p, lut_plain_read(p, i, segment_offset(p) & ~64'hFF, $urandom_range(16, 1)));
          end
        end
      wait_all_idle();

      // Flip every valid bit. Traffic keeps the live tables until the commit.
      for (int side = 0; side < 2; side++)
        for (int i = 0; i < 128; i++) begin
          seg_valid[side][i] = !seg_valid[side][i];
          write_segment(side, i);
        end
      for (int i = 0; i < 128; i++)
        for (int p = 0; p < 2; p++) send(p, lut_write(p, i, segment_offset(p), 1));
      wait_all_idle();
      commit_expect(0);
    end

    // Window disabled, then sizes 19 and 37
    for (int phase = 0; phase < 3; phase++) begin
      for (int side = 0; side < 2; side++) begin
        lut_enable[side] = phase != 0;
        lut_exp[side] = phase == 0 ? 20 : phase == 1 ? 19 : 37;
        program_lut(side);
      end
      commit_expect(0);
      for (int i = 0; i < 30; i++)
        for (int p = 0; p < 2; p++) begin
          bit [63:0] addr = bar4_base[p] + (urandom64() & 64'h7_FFFC);
          send(p, mem_write(p, addr, 1, 4'hF, 4'h0));
          send(p, mem_read(p, addr, 1, 4'hF, 4'h0));
        end
      wait_all_idle();
    end

    // Open again
    for (int side = 0; side < 2; side++) begin
      lut_place(side, side == 0 ? 20 : 23);
      program_lut(side);
    end
    commit_expect(0);
    for (int i = 0; i < 100; i++)
      for (int p = 0; p < 2; p++) send(p, lut_write(p, random_valid_segment(p), segment_offset(p)));
    wait_all_idle();
    min_tx = 2 * 64 + 2 * 128 + 200;
    min_err = 2 * 2 * 64 + 2 * 128 + 2 * 3 * 60;
  endtask

  // The last byte of a segment and the first of the next go to their own targets
  task automatic test_lut_boundary();
    lut_bring_up(20, 22);
    for (int i = 0; i < 127; i++)
      for (int p = 0; p < 2; p++) begin
        bit [63:0] last = segment_bytes(p) - 4;
        send(p, mem_write(p, lut_address(p, i, last), 1, 4'h8, 4'h0));
        send(p, mem_write(p, lut_address(p, i + 1, 0), 1, 4'h1, 4'h0));
        if (i % 8 == 0) begin
          send(p, mem_write(p, lut_address(p, i, last - 252), 64, 4'hF, 4'hF));
          send(p, mem_write(p, lut_address(p, i + 1, 0), 64, 4'hF, 4'hF));
        end
        if (i % 4 == 1) begin
          lut_read(p, i, last, 1, 64, 1);
          lut_read(p, i + 1, 0, 1, 64, 1);
        end
        if (i % 16 == 3) begin
          lut_read(p, i, segment_bytes(p) - 4096, 1024, 64, 1);
          lut_read(p, i + 1, 0, 1024, 64, 1);
        end
      end
    wait_all_idle();
    wait_reads(40000);

    // A valid segment followed by an invalid one
    for (int side = 0; side < 2; side++)
      for (int i = 1; i < 128; i += 2) begin
        seg_valid[side][i] = 0;
        write_segment(side, i);
      end
    commit_expect(0);
    for (int i = 0; i < 126; i += 2)
      for (int p = 0; p < 2; p++) begin
        bit [63:0] last = segment_bytes(p) - 4;
        send(p, mem_write(p, lut_address(p, i, last), 1, 4'hF, 4'h0));
        send(p, mem_write(p, lut_address(p, i + 1, 0), 1, 4'hF, 4'h0));
        send(p, mem_write(p, lut_address(p, i + 2, 0), 1, 4'hF, 4'h0));
      end
    wait_all_idle();
    min_tx = 2 * 127 * 2 + 2 * 126;
    min_err = 2 * 63;
  endtask

  // Segments remapped and invalidated by commits under posted and read traffic
  task automatic test_lut_remap();
    bit traffic_done = 0;
    lut_bring_up(20, 21, 90);
    fork
      begin
        fork
          for (int i = 0; i < 800; i++) begin
            int index = $urandom_range(127);
            send(0, lut_write(0, index, segment_offset(0)));
            if (i % 6 == 0) send(0, window_write(0));
            if (i % 10 == 0 && seg_valid[0][index]) lut_read(0, index, segment_offset(0), 64, 32);
            if (rx[0].pending.size() > 32) cycles(8);
          end
          for (int i = 0; i < 800; i++) begin
            int index = $urandom_range(127);
            send(1, lut_write(1, index, segment_offset(1)));
            if (i % 10 == 0 && seg_valid[1][index]) lut_read(1, index, segment_offset(1), 64, 32);
            if (rx[1].pending.size() > 32) cycles(8);
          end
        join
        traffic_done = 1;
      end
      begin
        int round = 0;
        while (!traffic_done) begin
          int side = round % 2;
          cycles($urandom_range(300, 40));
          for (int k = 0; k < 6; k++) begin
            int index = $urandom_range(127);
            seg_target[side][index] = random_segment_target($urandom_range(1));
            if (k == 0) seg_valid[side][index] = !seg_valid[side][index];
            write_segment(side, index);
          end
          commit_expect(0);
          round++;
        end
      end
    join
    min_tx = 1400;
    min_rx = 1600;
  endtask

  // Posted and read traffic through segments both ways, with backpressure and MRRS changes
  task automatic test_lut_traffic();
    lut_bring_up(21, 20, 95);
    for (int phase = 0; phase < 4; phase++) begin
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, (phase + 2 * p) % 6);
        set_mps(p, (phase + p) % 2);
        sink[p].ready_percent = phase == 0 ? 100 : $urandom_range(90, 40);
        memory[p].split_mode = (phase + p) % 4;
        memory[p].delay_max = 10 + 30 * phase;
      end
      cycles(20);
      fork
        for (int i = 0; i < 120; i++) begin
          int index = random_valid_segment(0);
          send(0, lut_write(0, index, segment_offset(0)));
          if (i % 2 == 0) lut_read(0, random_valid_segment(0), segment_offset(0), 1024, 48);
        end
        for (int i = 0; i < 120; i++) begin
          int index = random_valid_segment(1);
          send(1, lut_write(1, index, segment_offset(1)));
          if (i % 2 == 1) lut_read(1, random_valid_segment(1), segment_offset(1), 1024, 48);
        end
      join
      wait_all_idle();
      wait_reads(40000);
    end
    if (monitor.ports[0].reader_failed != 0 || monitor.ports[1].reader_failed != 0)
      tb_fail($sformatf("reads through valid segments failed: %0d on H, %0d on S",
                        monitor.ports[0].reader_failed, monitor.ports[1].reader_failed));
    min_tx = 4 * 2 * 180;
    min_err = 0;
  endtask

  // Direct and lookup-table windows used at once, and a commit changing both
  task automatic test_lut_direct();
    lut_bring_up(20, 20, 100);
    for (int round = 0; round < 3; round++) begin
      fork
        for (int i = 0; i < 200; i++) begin
          send(0, i % 2 ? window_write(0) : lut_write(0, $urandom_range(127), segment_offset(0)));
          if (i % 8 == 0) random_read(0, 64, 48);
          if (i % 8 == 4) lut_read(0, $urandom_range(127), segment_offset(0), 64, 48);
        end
        for (int i = 0; i < 200; i++) begin
          send(1, i % 2 ? lut_write(1, $urandom_range(127), segment_offset(1)) : window_write(1));
          if (i % 8 == 2) random_read(1, 64, 48);
          if (i % 8 == 6) lut_read(1, $urandom_range(127), segment_offset(1), 64, 48);
        end
      join
      wait_all_idle();
      wait_reads(20000);

      // Both windows of one side move in one commit, and the lookup-table window's
      // segments point into the direct window's target range
      for (int side = 0; side < 2; side++) begin
        bit [63:0] direct = win_target[side] & ~((64'd1 << win_exp[side]) - 1);
        win_target[side] ^= 64'h0000_0000_0100_0000;
        program_window(side);
        for (int k = 0; k < 8; k++) begin
          int index = $urandom_range(127);
          seg_target[side][index] = direct + 64'(k) * segment_bytes(side);
          write_segment(side, index);
        end
      end
      commit_expect(0);
    end
    min_tx = 3 * 2 * 230;
    min_err = 0;
  endtask

  // Lock check against host segments: exactly one segment overlapping a secure range by
  // one page refuses the commit, while segments that cannot carry traffic do not
  task automatic test_lut_lock();
    int bad;
    bit [63:0] range_base;
    bit [63:0] range_limit;
    bit [63:0] saved;

    // Layout 2 keeps both direct windows at 1 MB, clear of the secure range
    layout = 2;
    lut_bring_up(20, 20, 100);
    range_base = 64'h0000_0000_7000_1000;
    range_limit = 64'h0000_0000_7003_E000;
    for (int side = 0; side < 2; side++)
      for (int i = 0; i < 128; i++) begin
        seg_target[side][i] = 64'h0000_0000_2000_0000 + 64'(i) * 64'h4_0000 + 64'h1234;
        write_segment(side, i);
      end
    set_secure_range(0, 1, range_base, range_limit);
    commit_expect(0);

    // Unlocked: a live segment on the range forwards writes but refuses reads
    bad = 37;
    saved = seg_target[0][bad];
    seg_target[0][bad] = range_limit;
    write_segment(0, bad);
    commit_expect(0);
    for (int i = 0; i < 20; i++) begin
      send(0, lut_write(0, bad, segment_offset(0) & 64'hFFC));
      send(0, lut_plain_read(0, bad, segment_offset(0) & 64'hF00, 1));
      send(0, lut_write(0, bad + 1, segment_offset(0)));
    end
    wait_all_idle();

    // Setting the lock drops writes through that live segment
    axil.write_reg(REG_LOCK, 1);
    cycles(8);
    for (int i = 0; i < 20; i++) begin
      send(0, lut_write(0, bad, segment_offset(0) & 64'hFFC));
      send(0, lut_write(0, bad - 1, segment_offset(0)));
    end
    wait_all_idle();

    // Any commit is now refused because of that one segment, also when only its last page
    // meets the first page of the range or its first page the last. The range starts on an
    // odd page so that an 8 KB segment can meet it by one page.
    seg_target[0][bad] = range_base - 64'h1000;
    write_segment(0, bad);
    commit_expect(1);
    seg_target[0][bad] = range_limit;
    write_segment(0, bad);
    commit_expect(1);
    seg_target[0][bad] = range_base - 64'h3000;
    write_segment(0, bad);
    commit_expect(0);
    seg_target[0][bad] = range_limit + 64'h2000;
    write_segment(0, bad);
    commit_expect(0);
    seg_target[0][bad] = saved;
    write_segment(0, bad);
    commit_expect(0);

    // Overlapping segments that carry nothing: invalid, on the secure side, in a window
    // that allows neither class or is disabled
    seg_valid[0][bad] = 0;
    seg_target[0][bad] = range_base;
    write_segment(0, bad);
    commit_expect(0);
    seg_target[1][bad] = range_base;
    write_segment(1, bad);
    commit_expect(0);
    for (int i = 0; i < 10; i++) begin
      send(1, lut_write(1, bad, segment_offset(1) & 64'hFFC));
      lut_read(1, bad, segment_offset(1) & 64'hF00, 16);
    end
    seg_valid[0][bad] = 1;
    write_segment(0, bad);
    lut_posted[0] = 0;
    lut_np[0] = 0;
    program_lut(0);
    commit_expect(0);
    lut_posted[0] = 1;
    program_lut(0);
    commit_expect(1);
    lut_posted[0] = 0;
    lut_np[0] = 1;
    program_lut(0);
    commit_expect(1);
    lut_enable[0] = 0;
    program_lut(0);
    commit_expect(0);
    lut_enable[0] = 1;
    lut_posted[0] = 1;
    lut_exp[0] = 37;
    program_lut(0);
    commit_expect(0);
    lut_exp[0] = 20;
    program_lut(0);
    commit_expect(1);
    seg_target[0][bad] = saved;
    write_segment(0, bad);
    commit_expect(0);
    fork
      for (int i = 0; i < 100; i++) send(0, lut_write(0, $urandom_range(127), segment_offset(0)));
      for (int i = 0; i < 100; i++) send(1, lut_write(1, $urandom_range(127), segment_offset(1)));
    join
    wait_all_idle();

    // 512 MB segments: the range lies inside one segment whose target points below it
    lut_place(0, 36);
    for (int i = 0; i < 128; i++) begin
      seg_target[0][i] = 64'h0000_0001_0000_0000 + 64'(i) * 64'h2000_0000;
      write_segment(0, i);
    end
    program_lut(0);
    commit_expect(0);
    seg_target[0][bad] = 64'h0000_0000_6000_0000;
    write_segment(0, bad);
    commit_expect(1);
    seg_target[0][bad] = 64'h0000_0000_4000_0000;
    write_segment(0, bad);
    commit_expect(0);
    for (int i = 0; i < 40; i++) send(0, lut_write(0, $urandom_range(127), segment_offset(0)));
    wait_all_idle();
    min_tx = 20 + 20 + 20 + 20 + 200 + 40;
    min_err = 20;
  endtask

  // Window open over segments never written: every request is outside the window
  task automatic unwritten_segments_outside();
    for (int side = 0; side < 2; side++) begin
      lut_place(side, 20);
      program_lut(side);
    end
    commit_expect(0);
    for (int i = 0; i < 128; i++)
      for (int p = 0; p < 2; p++) begin
        send(p, lut_write(p, i, segment_offset(p), 1));
        if (i % 8 == 0) send(p, lut_plain_read(p, i, segment_offset(p) & ~64'hFF, 1));
      end
    wait_all_idle();
  endtask

  // Segment registers: zero from reset, each word kept on its own, ignored bits zero
  task automatic test_lut_regs();
    int data;
    int response;
    bring_up(layout);
    for (int side = 0; side < 2; side++) read_segments(side);
    unwritten_segments_outside();

    // Only one word of some segments written
    for (int side = 0; side < 2; side++)
      for (int i = 0; i < 128; i++) begin
        int pick = $urandom_range(3);
        if (pick == 0) continue;
        if (pick != 2) axil.write_reg(segment_register(side, i), $urandom());
        if (pick != 1) axil.write_reg(segment_register(side, i) + 4, $urandom());
      end
    for (int side = 0; side < 2; side++) read_segments(side);
    for (int side = 0; side < 2; side++) begin
      lut_place(side, 20 + 8 * side);
      program_lut(side);
      axil.read(shadow_base(side) + 'h10, data);
    end
    commit_expect(0);
    for (int side = 0; side < 2; side++) axil.read(shadow_base(side) + 'h410, data);

    // Traffic through whatever the writes left
    for (int i = 0; i < 128; i++)
      for (int p = 0; p < 2; p++) send(p, lut_write(p, i, segment_offset(p), 1));
    wait_all_idle();

    // A global reset clears the tables again
    global_reset(10);
    cycles(4);
    for (int side = 0; side < 2; side++) read_segments(side);
    for (int side = 0; side < 2; side++) program_window(side);
    unwritten_segments_outside();
    for (int side = 0; side < 2; side++) begin
      fill_segments(side, 50);
      program_lut(side);
    end
    commit_expect(0);
    for (int side = 0; side < 2; side++) read_segments(side);
    for (int i = 0; i < 128; i++)
      for (int p = 0; p < 2; p++) send(p, lut_write(p, i, segment_offset(p), 1));
    wait_all_idle();

    // Segment and window writes are refused while a commit waits for a read through the
    // host window to drain
    seg_valid[0][9] = 1;
    write_segment(0, 9);
    commit_expect(0);
    memory[1].hold = 1;
    lut_read(0, 9, 0, 16);
    cycles(200);
    seg_target[0][9] ^= 64'h0000_0000_0040_0000;
    write_segment(0, 9);
    axil.write_reg(REG_COMMIT, 1);
    cycles(20);
    axil.write(segment_register(0, 10), $urandom(), response);
    if (response != 2) tb_fail($sformatf("segment write during a commit answered %0d", response));
    axil.write(shadow_base(0) + 'h10, lut_ctrl(0), response);
    if (response != 2) tb_fail($sformatf("LWIN_CTRL write during a commit answered %0d", response));
    memory[1].hold = 0;
    do axil.read(REG_COMMIT_STATUS, data); while (data[0]);
    wait_reads(20000);
    read_segments(0);
    min_reads = 9 * 256;
    min_tx = 128;
    min_err = 128 + 2 * 2 * (128 + 16);
  endtask
endclass
