// Reads through the windows and the tracker
class ipn_tests_read extends ipn_env;

  static function bit owns(string name);
    return name inside {"read_basic", "read_outstanding", "read_mps_shrink", "read_bus_master",
                        "read_containment", "dr9", "no_read"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "read_basic": test_read_basic();
      "read_outstanding": test_read_outstanding();
      "read_mps_shrink": test_read_mps_shrink();
      "read_bus_master": test_read_bus_master();
      "read_containment": test_read_containment();
      "dr9": test_dr9();
      "no_read": test_no_read();
      default: super.run_test(name);
    endcase
  endtask

  // Reads both ways at once: MRRS 128 to 4096 on the egress side, requester MPS 128 and 256
  task automatic test_read_basic();
    bring_up(layout);
    for (int p = 0; p < 2; p++) sink[p].ready_percent = 40 + 30 * p;
    for (int phase = 0; phase < 6; phase++) begin
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, (phase + p) % 6);
        set_mps(p, phase % 2);
        memory[p].split_mode = (phase + p) % 4;
        memory[p].delay_max = 10 + 40 * (phase % 3);
      end
      cycles(20);
      fork
        for (int i = 0; i < 50; i++) begin
          random_read(0, 1024, 64);
          if (i % 5 == 0) send(0, window_write(0));
        end
        for (int i = 0; i < 50; i++) begin
          random_read(1, 1024, 64);
          if (i % 5 == 0) send(1, window_write(1));
        end
      join
      wait_all_idle();
      wait_reads(20000);
    end

    // Every length of the first 64 DWs, 4 KB reads, 32- and 64-bit targets
    for (int p = 0; p < 2; p++) set_mrrs(p, 5);
    for (int length = 1; length <= 64; length++)
      for (int p = 0; p < 2; p++) begin
        bit [3:0] first_be;
        bit [3:0] last_be;
        random_be(length, first_be, last_be);
        read(p, 64'h3000 + 64'(4 * (length % 7)), length, first_be, last_be, 64);
      end
    for (int i = 0; i < 8; i++)
      for (int p = 0; p < 2; p++) read(p, 64'(4096 * (i + 8)), 1024, 4'hF, 4'hF, 64);
    min_tx = 2 * 6 * 50 + 2 * 72;
    min_err = 0;
  endtask

  // 128 pieces live per direction: the memories hold every answer until the bridge stops
  task automatic test_read_outstanding();
    int peak[2];
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      memory[p].hold = 1;
    end
    cycles(20);
    fork
      for (int i = 0; i < 160; i++) read(0, 64'(64 * i), 1 + i % 8, 4'hF, 4'hF, 250);
      for (int i = 0; i < 160; i++) read(1, 64'(64 * i), 1 + i % 8, 4'hF, 4'hF, 250);
    join
    for (int waited = 0; waited < 6000; waited++) begin
      if (memory[0].waiting >= 128 && memory[1].waiting >= 128) break;
      @(negedge mgmt.clk);
    end
    cycles(500);
    for (int p = 0; p < 2; p++) peak[p] = memory[p].peak_waiting;
    $display("READS live pieces held by the bridge: issued on host %0d, issued on secure %0d", peak[0],
             peak[1]);
    for (int p = 0; p < 2; p++)
      if (peak[p] != 128)
        tb_fail($sformatf("%s: %0d pieces live, expected the bridge to fill all 128", port_name(p),
                          peak[p]));
    for (int p = 0; p < 2; p++) memory[p].hold = 0;
    wait_reads(20000);
    min_tx = 2 * 160 + 2 * 160;
  endtask

  // The requester's MPS shrinks and grows while its completions are returned
  task automatic test_read_mps_shrink();
    bring_up(layout);
    set_mrrs(1, 5);
    set_mps(0, 1);
    sink[0].ready_percent = 15;
    for (int round = 0; round < 4; round++) begin
      longint payload_start = monitor.ports[0].reader_payload_bytes;
      for (int i = 0; i < 12; i++) read(0, 64'(4096 * (i + 12 * round)) + 64'(64 * (i % 3)), 1024 - 16 * (i % 3),
                                       4'hF, 4'hF, 64);
      for (int waited = 0; waited < 20000; waited++) begin
        if (monitor.ports[0].reader_payload_bytes >= payload_start + 4096) break;
        @(negedge mgmt.clk);
      end
      set_mps(0, round % 2 == 0 ? 0 : 1);
      cycles($urandom_range(400, 50));
      set_mps(0, round % 2 == 0 ? 1 : 0);
      cycles($urandom_range(400, 50));
      set_mps(0, round % 2);
      wait_all_idle();
      wait_reads(40000);
    end
    sink[0].ready_percent = 100;
    min_tx = 48;
  endtask

  // Reads waiting for partner credits when the egress port's Bus Master Enable is cleared:
  // the issued pieces complete, the rest of each read ends with CA, and reads work again once
  // the enable is set
  task automatic test_read_bus_master();
    bring_up(layout);
    for (int round = 0; round < 4; round++) begin
      int p = round % 2;
      int y = 1 - p;
      set_mrrs(y, 0);
      sink[y].withhold[CLASS_NP] = 1;
      for (int i = 0; i < 12; i++) random_read(p, 256, 64);
      cycles(300);
      cfg_bme[y] = 0;
      drive_cfg(y);
      cycles(100);
      sink[y].withhold[CLASS_NP] = 0;
      wait_all_idle();
      wait_reads(20000);
      cycles(200);
      cfg_bme[y] = 1;
      drive_cfg(y);
      cycles(20);
      for (int i = 0; i < 8; i++) random_read(p, 256, 64);
      wait_all_idle();
      wait_reads(20000);
    end
    min_tx = 4 * 20;
  endtask

  // Containment with reads live, completions arriving in it, then leaving it. The timeout is
  // short because the tags of pieces ended by containment stay in quarantine for one period.
  task automatic test_read_containment();
    ipn_tlp tlp;
    bring_up(layout);
    set_timeout(50, 20);
    for (int p = 0; p < 2; p++) set_mrrs(p, 0);
    for (int round = 0; round < 3; round++) begin
      int port = round % 2;
      for (int p = 0; p < 2; p++) begin
        memory[p].delay_min = 300;
        memory[p].delay_max = 600;
      end
      reads_both(24, 256, 64);
      wait_all_idle();
      cycles(150);
      tlp = mem_write(port, bar2_base[port] + 64'h100, 4, 4'hF, 4'hF);
      tlp.extra_dws = 2;
      send(port, tlp);
      wait_all_idle();
      wait_reads(20000);
      cycles(1500);
      leave_containment();
      for (int p = 0; p < 2; p++) begin
        memory[p].delay_min = 4;
        memory[p].delay_max = 40;
      end
      reads_both(16, 256, 64);
      wait_all_idle();
      wait_reads(20000);
    end
    min_tx = 3 * 2 * 40;
    min_err = 3;
  endtask

  // DR9: one completion in and one retirement out per cycle in both trackers
  task automatic test_dr9();
    bring_up(layout);
    for (int p = 0; p < 2; p++) begin
      rx[p].paced = 0;
      memory[p].split_mode = 3;
      memory[p].delay_min = 0;
      memory[p].delay_max = 8;
      memory[p].gap_max = 0;
      set_mrrs(p, 0);
    end
    fork
      for (int i = 0; i < 600; i++) read(0, 64'(4 * i), 1, 4'($urandom_range(15)), 4'h0, 128);
      for (int i = 0; i < 600; i++) read(1, 64'(4 * i), 1, 4'($urandom_range(15)), 4'h0, 128);
    join
    min_tx = 2 * 1200;
  endtask

  // Posted-only build: every forwarded read gets UR and every completion is unexpected
  task automatic test_no_read();
    int data;
    bring_up(layout);
    axil.read(REG_BUILD, data);
    if (data[2] != 1'(build_read_path)) tb_fail("BUILD does not show the read path setting");
    for (int i = 0; i < 100; i++)
      for (int p = 0; p < 2; p++) begin
        random_read(p, 1024, 256);
        send(p, window_write(p));
        if (i % 10 == 0)
          send(p, memory[p].completion(16'($urandom()), 10'(i), 0, 8, 0, 64'h1000, 2, 3'h0, 3'h0));
      end
    min_tx = 2 * 200;
    min_err = 2 * 110;
  endtask
endclass
