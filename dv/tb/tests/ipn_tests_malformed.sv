// Malformed and refused TLPs, window policy and secure ranges
class ipn_tests_malformed extends ipn_env;

  static function bit owns(string name);
    return name inside {"malformed", "poisoned", "unsupported", "outside_window", "policy",
                        "secure_range", "local_cpl"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "malformed": test_malformed();
      "poisoned": test_poisoned();
      "unsupported": test_unsupported();
      "outside_window": test_outside_window();
      "policy": test_policy();
      "secure_range": test_secure_range();
      "local_cpl": test_local_cpl();
      default: super.run_test(name);
    endcase
  endtask

  // Every malformed case, each followed by legal traffic
  task automatic test_malformed();
    ipn_tlp tlp;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    for (int round = 0; round < 3; round++)
      for (int p = 0; p < 2; p++) begin
        bit [63:0] base = bar2_base[p] + 64'h8000 + 64'(round * 'h10000);

        // Reserved Fmt and Type, and a TLP prefix
        tlp = mem_write(p, base, 4, 4'hF, 4'hF);
        tlp.typ = 5'b00011;
        send(p, tlp);
        tlp = mem_read(p, base, 1, 4'hF, 4'h0);
        tlp.fmt = FMT_4DW_DATA;
        tlp.typ = TYPE_CFG0;
        send(p, tlp);
        tlp = mem_write(p, base, 2, 4'hF, 4'hF);
        tlp.fmt = 3'b100;
        send(p, tlp);

        // Payload against Length
        tlp = mem_write(p, base, 8, 4'hF, 4'hF);
        tlp.extra_dws = 1;
        send(p, tlp);
        tlp = mem_write(p, base, 20, 4'hF, 4'hF);
        tlp.extra_dws = -1;
        send(p, tlp);
        tlp = mem_write(p, base, 16, 4'hF, 4'hF);
        tlp.extra_dws = 16;
        send(p, tlp);
        tlp = mem_read(p, base, 4, 4'hF, 4'hF);
        tlp.extra_dws = 1;
        send(p, tlp);
        tlp = mem_write(p, base, 4, 4'hF, 4'hF);
        tlp.td = 1;
        tlp.extra_dws = -1;
        send(p, tlp);

        // Payload above the ingress MPS, and a legal 256-byte write with a digest
        tlp = mem_write(p, base + 64'h400, 65, 4'hF, 4'hF);
        send(p, tlp);
        tlp = mem_write(p, base + 64'h800, 64, 4'hF, 4'hF);
        tlp.td = 1;
        send(p, tlp);

        // 4 KB crossing
        send(p, mem_write(p, base + 64'hFF0, 8, 4'hF, 4'hF));
        send(p, mem_read(p, base + 64'h1FFC, 2, 4'hF, 4'hF));

        // Byte enables
        send(p, mem_write(p, base, 1, 4'hF, 4'h1));
        send(p, mem_write(p, base, 4, 4'h0, 4'hF));
        send(p, mem_write(p, base, 4, 4'hF, 4'h0));
        send(p, mem_read(p, base, 1, 4'h3, 4'h8));
        send(p, mem_read(p, base, 3, 4'h0, 4'h1));

        // byte_valid rules and a start beat inside a TLP
        for (int fault = 1; fault <= 3; fault++) begin
          tlp = mem_write(p, base + 64'h100, 40, 4'hF, 4'hF);
          tlp.bv_fault = fault;
          send(p, tlp);
        end
        tlp = mem_write(p, base + 64'h200, 64, 4'hF, 4'hF);
        tlp.cut_after_beats = 2;
        send(p, tlp);
        send(p, mem_write(p, base + 64'h300, 16, 4'hF, 4'hF));

        posted_stream(p, 10);
      end
    posted_both(100);
    min_tx = 200;
    min_rx = 300;
    min_err = 2 * 3 * 15;
  endtask

  // Poisoned writes by EP and by the sideband, and poisoned non-posted requests
  task automatic test_poisoned();
    ipn_tlp tlp;
    bring_up(layout);
    for (int i = 0; i < 120; i++)
      for (int p = 0; p < 2; p++) begin
        tlp = window_write(p);
        case (i % 4)
          0: tlp.ep = 1;
          1: begin
            tlp.poison_sideband = 1;
            tlp.poison_beat = $urandom_range((tlp.length + 3) / 16);
          end
          2: begin
            tlp = request(p, FMT_3DW_DATA, TYPE_IO, 64'h0000_0000_0000_0CF8, 1, 4'hF, 4'h0);
            tlp.ep = 1;
          end
          default: ;
        endcase
        send(p, tlp);
      end
    min_tx = 120;
    min_rx = 240;
    min_err = 120;
  endtask

  // Types that are never forwarded
  task automatic test_unsupported();
    ipn_tlp tlp;
    bring_up(layout);
    for (int i = 0; i < 40; i++)
      for (int p = 0; p < 2; p++) begin
        bit [63:0] addr = bar2_base[p] + window_offset(p);
        addr[11:0] = 12'h100;
        send(p, request(p, FMT_3DW, TYPE_IO, 64'h1000 + 4 * i, 1, 4'hF, 4'h0));
        send(p, request(p, FMT_3DW_DATA, TYPE_IO, 64'h1004, 1, 4'h3, 4'h0));
        send(p, request(p, FMT_3DW, TYPE_CFG0, 64'h0100_0040, 1, 4'hF, 4'h0));
        send(p, request(p, FMT_3DW_DATA, TYPE_CFG1, 64'h0201_0010, 1, 4'hC, 4'h0));
        send(p, request(p, mem_fmt(addr, 0), TYPE_MEM_LOCKED, addr, 2, 4'hF, 4'hF));
        send(p, request(p, mem_fmt(addr, 1), TYPE_FETCH_ADD, addr, i % 2 ? 2 : 1, 4'hF, i % 2 ? 4'hF : 4'h0));
        send(p, request(p, mem_fmt(addr, 1), TYPE_SWAP, addr, 1, 4'hF, 4'h0));
        send(p, request(p, mem_fmt(addr, 1), TYPE_CAS, addr, 2 << (i % 3), 4'hF, 4'hF));
        tlp = request(p, FMT_4DW, TYPE_MSG_LOCAL, 64'h0, 0, 4'h0, 4'h0);
        tlp.msg_code = 8'h14;
        send(p, tlp);
        tlp = request(p, FMT_4DW_DATA, TYPE_MSG_LOCAL, 64'h0, 1, 4'h0, 4'h0);
        tlp.msg_code = 8'h7E;
        send(p, tlp);
        tlp = request(p, FMT_4DW_DATA, TYPE_MSG_ROUTED, addr, 2, 4'h0, 4'h0);
        tlp.msg_code = 8'h7F;
        send(p, tlp);
        tlp = window_write(p);
        tlp.at = 2'($urandom_range(3, 1));
        send(p, tlp);
        tlp = window_read(p);
        tlp.at = 2'b10;
        send(p, tlp);
        send(p, window_write(p));
      end
    min_tx = 80 + 2 * 40 * 7;
    min_rx = 2 * 40 * 14;
    min_err = 2 * 40 * 12;
  endtask

  // Requests outside the window: beyond the window in BAR2, BAR4, no BAR, window off
  task automatic test_outside_window();
    ipn_tlp tlp;
    bring_up(layout);
    for (int i = 0; i < 60; i++)
      for (int p = 0; p < 2; p++) begin
        bit [63:0] beyond = bar2_base[p] + (64'd1 << win_exp[p]) + (window_offset(p) & 64'hF_FFF0);
        send(p, mem_write(p, beyond, 4, 4'hF, 4'hF));
        send(p, mem_read(p, beyond + 64'h40, 2, 4'h1, 4'h8));
        send(p, mem_write(p, bar4_base[p] + 64'(16 * i), 2, 4'hF, 4'h3));
        send(p, mem_read(p, bar4_base[p] + 64'(16 * i), 1, 4'hF, 4'h0));
        tlp = window_write(p);
        tlp.bar_hit = 3'b000;
        send(p, tlp);
        send(p, mem_write(p, 64'h0000_0000_1000_0000 + 64'(64 * i), 1, 4'hF, 4'h0));
        send(p, window_write(p));
      end
    wait_all_idle();

    // Window disabled, then open again
    win_enable[0] = 0;
    win_exp[1] = 40;
    commit_windows();
    for (int i = 0; i < 40; i++) for (int p = 0; p < 2; p++) send(p, window_write(p));
    wait_all_idle();
    set_layout(layout);
    commit_windows();
    posted_both(50);
    min_tx = 2 * 60 * 2 + 100;
    min_err = 2 * 60 * 5 + 80;
  endtask

  // Window policy refusing each class
  task automatic test_policy();
    for (int phase = 0; phase < 4; phase++) begin
      if (phase == 0) bring_up(layout);
      win_posted[0] = phase[0];
      win_np[0] = !phase[0];
      win_posted[1] = phase[1];
      win_np[1] = phase[0];
      commit_windows();
      for (int i = 0; i < 60; i++)
        for (int p = 0; p < 2; p++) begin
          send(p, window_write(p));
          if (!win_np[p]) send(p, window_read(p));
        end
      wait_all_idle();
    end
    min_tx = 200;
    min_rx = 400;
    min_err = 60;
  endtask

  // Secure ranges with and without the lock, and the commit refusals under the lock
  task automatic test_secure_range();
    bit [63:0] target;
    bit [63:0] range_base;
    set_layout(2);
    bring_up(2);
    target = win_target[0] & ~((64'd1 << win_exp[0]) - 1);
    range_base = target + 64'h4_0000;
    set_secure_range(0, 1, range_base, range_base + 64'h3_F000);
    set_secure_range(1, 1, 64'h0000_0000_7000_0000, 64'h0000_0000_7000_0000);
    commit_expect(0);
    for (int phase = 0; phase < 2; phase++) begin
      for (int i = 0; i < 200; i++) begin
        send(0, window_write(0));
        if (i % 4 == 0) send(0, mem_read(0, bar2_base[0] + 64'h4_0000 + 64'(i * 64), 1, 4'hF, 4'h0));
        send(1, window_write(1));
      end
      wait_all_idle();
      if (phase == 0) axil.write_reg(REG_LOCK, 1);
    end

    // Locked: overlap and a changed range are refused, a clean change goes live
    win_target[1] ^= 64'h0000_0000_0100_0000;
    program_window(1);
    commit_expect(1);
    set_secure_range(1, 0, 64'h0000_0000_7000_0000, 64'h0000_0000_7000_0000);
    commit_expect(1);
    set_secure_range(1, 1, 64'h0000_0000_7000_0000, 64'h0000_0000_7000_0000);
    set_secure_range(0, 0, range_base, range_base + 64'h3_F000);
    commit_expect(1);
    set_secure_range(0, 1, range_base, range_base + 64'h3_F000);
    win_target[0] = 64'h0000_0000_9000_0000;
    program_window(0);
    commit_expect(0);
    posted_both(100);
    min_tx = 400;
    min_err = 100;
  endtask

  // UR and CA completions: Byte Count and Lower Address for every length and byte enable
  task automatic test_local_cpl();
    ipn_tlp tlp;
    bit [63:0] outside = 64'h0000_0000_1230_0000;
    bring_up(layout);
    win_np[1] = 0;
    program_window(1);
    commit_expect(0);
    for (int p = 0; p < 2; p++) begin
      for (int first = 0; first < 16; first++)
        send(p, mem_read(p, outside + 64'(4 * first), 1, 4'(first), 4'h0));
      for (int first = 1; first < 16; first++)
        for (int last = 1; last < 16; last++)
          send(p, mem_read(p, outside + 64'h100 + 64'(4 * ((first * 16 + last) % 30)), 2,
                           4'(first), 4'(last)));
      for (int i = 0; i < 120; i++) begin
        int length = $urandom_range(3) == 0 ? 0 : $urandom_range(1023, 3);
        bit [3:0] first_be = 4'($urandom_range(15, 1));
        bit [3:0] last_be = 4'($urandom_range(15, 1));
        bit [63:0] addr = length == 0 ? outside + 64'h1000 * (i % 8)
                                      : outside + 64'(4 * $urandom_range(1023 - (length - 1)));
        send(p, mem_read(p, addr, length, first_be, last_be));
      end
      for (int i = 0; i < 60; i++) begin
        tlp = mem_read(p, outside + 64'h2000 + 64'(4 * i), i % 3 + 1, 4'($urandom_range(15)), 4'h0);
        if (tlp.length > 1) tlp.last_be = 4'($urandom_range(15, 1));
        if (tlp.length > 1 && tlp.first_be == 0) tlp.first_be = 4'h1;
        tlp.fmt = FMT_3DW;
        tlp.typ = TYPE_MEM_LOCKED;
        send(p, tlp);
        send(p, request(p, FMT_3DW, TYPE_CFG0, 64'h0000_0000_0030_0000, 1, 4'($urandom_range(15)), 4'h0));
        send(p, request(p, FMT_3DW_DATA, TYPE_CAS, outside, 2 << (i % 3), 4'hF, 4'hF));
      end
    end

    // Policy CA on port S, every BE pattern of a one- and two-DW read
    for (int first = 0; first < 16; first++) send(1, mem_read(1, bar2_base[1] + 64'(4 * first), 1, 4'(first), 4'h0));
    for (int first = 1; first < 16; first++)
      for (int last = 1; last < 16; last++)
        send(1, mem_read(1, bar2_base[1] + 64'h1000 + 64'(4 * last), 2, 4'(first), 4'(last)));
    min_tx = 2 * (16 + 225 + 120 + 180) + 240;
    min_err = min_tx;
  endtask
endclass
