// Posted writes, MPS, partner credits and backpressure
class ipn_tests_posted extends ipn_env;

  static function bit owns(string name);
    return name inside {"posted_basic", "mps", "bus_master", "backpressure", "credits", "dr7",
                        "random"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "posted_basic": test_posted_basic();
      "mps": test_mps();
      "bus_master": test_bus_master();
      "backpressure": test_backpressure();
      "credits": test_credits();
      "dr7": test_dr7();
      "random": test_random();
      default: super.run_test(name);
    endcase
  endtask

  // Posted writes both ways: every size and byte-enable pattern, both header sizes
  task automatic test_posted_basic();
    int count = 0;
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      bit [63:0] base = bar2_base[p] + 64'h4000;
      for (int be = 0; be < 16; be++) send(p, mem_write(p, base + 64'(4 * be), 1, 4'(be), 4'h0));
      for (int first = 1; first < 16; first++)
        for (int last = 1; last < 16; last++) begin
          send(p, mem_write(p, base + 64'h1000 + 64'(8 * count % 2048), 2, 4'(first), 4'(last)));
          send(p, mem_write(p, base + 64'h2000 + 64'(12 * count % 2048), 3, 4'(first), 4'(last)));
          count++;
        end
      for (int length = 1; length <= 64; length++)
        send(p, mem_write(p, base + 64'h3000 + 64'(length * 4), length, 4'hF, length == 1 ? 4'h0 : 4'hF));
      send(p, mem_write(p, bar2_base[p] + (64'd1 << win_exp[p]) - 64'h100, 64, 4'hF, 4'hF));
      send(p, mem_write(p, bar2_base[p], 64, 4'hF, 4'hF));
    end
    posted_both(600);
    min_tx = 2 * (16 + 450 + 66 + 600);
    min_rx = min_tx;
  endtask

  // Egress MPS 128 and 256, and MPS changes under traffic and during a commit
  task automatic test_mps();
    int status;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    cfg_mps = '{1, 0};
    for (int p = 0; p < 2; p++) drive_cfg(p);
    for (int p = 0; p < 2; p++) begin
      send(p, mem_write(p, bar2_base[p] + 64'h1040, 64, 4'hF, 4'hF));
      send(p, mem_write(p, bar2_base[p] + 64'h2084, 40, 4'h7, 4'hE));
    end
    posted_stream(0, 200, 256);
    posted_stream(1, 200, 128);
    wait_all_idle();
    cycles(200);
    fork
      begin
        posted_stream(0, 300, 128);
        posted_stream(1, 300, 128);
      end
      begin
        for (int i = 0; i < 40; i++) begin
          cycles($urandom_range(120, 10));
          cfg_mps[$urandom_range(1)] ^= 1;
          drive_cfg(0);
          drive_cfg(1);
        end
      end
      begin
        for (int i = 0; i < 8; i++) begin
          cycles($urandom_range(300, 50));
          win_target[0] ^= 64'h0000_0000_0040_0000;
          program_window(0);
          axil.write_reg(REG_COMMIT, 1);
          cfg_mps[1] ^= 1;
          drive_cfg(1);
          do axil.read(REG_COMMIT_STATUS, status); while (status[0]);
        end
      end
    join
    cfg_mps = '{1, 1};
    drive_cfg(0);
    drive_cfg(1);
    min_tx = 1000;
    min_rx = 1000;
  endtask

  // Bus Master Enable cleared under traffic, with writes queued toward the port
  task automatic test_bus_master();
    for (int round = 0; round < 4; round++) begin
      int port = round % 2;
      int other = 1 - port;
      if (round == 0) bring_up(layout);
      sink[port].withhold[CLASS_P] = 1;
      posted_stream(other, 80, 256);
      cycles(300);
      cfg_bme[port] = 0;
      drive_cfg(port);
      cycles(10);
      sink[port].withhold[CLASS_P] = 0;
      posted_stream(other, 40);
      for (int i = 0; i < 20; i++) send(other, window_read(other));
      wait_rx_idle(other);
      cycles(400);
      cfg_bme[port] = 1;
      drive_cfg(port);
      fork
        posted_stream(other, 60);
        posted_stream(port, 60);
      join
      wait_all_idle();
    end
    min_tx = 4 * 100;
    min_err = 60;
  endtask

  // Random TX backpressure on both ports
  task automatic test_backpressure();
    bring_up(layout);
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 30 + 30 * p;
    for (int i = 0; i < 400; i++)
      for (int p = 0; p < 2; p++) begin
        send(p, window_write(p));
        if (i % 8 == 0) send(p, bar0_read(p, quiet_bar0_offset(), 2));
        if (i % 16 == 0) send(p, mem_read(p, 64'h0000_0000_1000_0000, 3, 4'h7, 4'h1));
        if (i % 100 == 50) sink[p].ready_percent = $urandom_range(90, 5);
      end
    wait_all_idle();
    sink[0].ready_percent = 100;
    sink[1].ready_percent = 100;
    min_tx = 800;
    min_err = 40;
  endtask

  // Partner credits withheld and restored per class, with small advertisements
  task automatic test_credits();
    for (int p = 0; p < 2; p++) begin
      sink[p].advertised = '{8, 64, 4, 8, 4, 32};
      sink[p].infinite = 6'b000000;
    end
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int cls = round % 3;
      for (int p = 0; p < 2; p++) sink[p].withhold[cls] = 1;
      for (int i = 0; i < 80; i++)
        for (int p = 0; p < 2; p++) begin
          send(p, window_write(p));
          if (i % 4 == 0) send(p, bar0_read(p, quiet_bar0_offset(), 1));
          if (i % 8 == 0) send(p, mem_read(p, 64'h0000_0000_1000_0000, 2, 4'hF, 4'hF));
        end
      cycles($urandom_range(2000, 600));
      for (int p = 0; p < 2; p++) sink[p].withhold[cls] = 0;
      if (round == 3) for (int p = 0; p < 2; p++) sink[p].slow_divider = 4;
      wait_all_idle();
      cycles(200);
    end
    min_tx = 6 * 2 * 110;
  endtask

  // Worst-case mixes of 256-byte and one-DW writes at full credits
  task automatic test_dr7();
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int port = round % 2;
      int other = 1 - port;
      int big = 60 - 8 * (round / 2);
      sink[other].withhold[CLASS_P] = 1;
      for (int i = 0; i < 64; i++) begin
        bit [63:0] addr = bar2_base[port] + window_offset(port);
        if (i < big) begin
          addr[11:0] = 12'(256 * (i % 16) + (round >= 2 && i % 2 == 1 ? 4 : 0));
          if (addr[7:0] != 0) send(port, mem_write(port, addr, 63, 4'hF, 4'hF));
          else send(port, mem_write(port, addr, 64, 4'hF, 4'hF));
        end else begin
          send(port, mem_write(port, addr, 1, 4'hF, 4'h0));
        end
      end
      for (int i = 0; i < 16; i++) send(port, window_write(port, 4));
      wait_rx_idle(port);
      cycles(200);
      sink[other].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(300);
    end
    min_tx = 6 * 64;
  endtask

  // Everything at once
  task automatic test_random();
    ipn_tlp tlp;
    bit traffic_done = 0;
    bring_up(layout);
    axil.write_reg(REG_CONTAIN_MASK, 0);
    for (int p = 0; p < 2; p++) begin
      sink[p].ready_percent = $urandom_range(100, 40);
      rx[p].idle_percent = $urandom_range(30);
    end
    for (int i = 0; i < 1500; i++)
      for (int p = 0; p < 2; p++) begin
        case ($urandom_range(19))
          0: send(p, bar0_read(p, quiet_bar0_offset(), $urandom_range(3, 1)));
          1: send(p, window_read(p));
          2: send(p, mem_read(p, 64'h0000_0000_1000_0000 + 64'(4 * i), $urandom_range(8, 1), 4'hF, 4'hF));
          3: begin
            tlp = window_write(p);
            tlp.ep = $urandom_range(1);
            tlp.poison_sideband = !tlp.ep;
            send(p, tlp);
          end
          4: send(p, request(p, FMT_3DW, TYPE_CFG0, 64'h0, 1, 4'hF, 4'h0));
          5: begin
            tlp = window_write(p);
            tlp.extra_dws = $urandom_range(1) ? 1 : -1;
            send(p, tlp);
          end
          default: send(p, window_write(p));
        endcase
      end
    fork
      begin
        wait_all_idle();
        traffic_done = 1;
      end
      begin
        while (!traffic_done) begin
          int p = $urandom_range(1);
          cycles($urandom_range(600, 100));
          sink[p].withhold[$urandom_range(2)] = 1;
          cycles($urandom_range(400, 50));
          sink[p].withhold = '{0, 0, 0};
        end
      end
      begin
        for (int i = 0; i < 5; i++) begin
          cycles($urandom_range(2000, 200));
          win_target[i % 2] ^= 64'h0000_0000_0020_0000;
          program_window(i % 2);
          commit_expect(0);
        end
      end
    join
    min_tx = 2000;
  endtask
endclass
