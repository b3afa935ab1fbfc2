// Performance figures
class ipn_tests_perf extends ipn_env;

  static function bit owns(string name);
    return name inside {"perf_throughput", "perf_latency", "perf_throughput_lut", "perf_read"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "perf_throughput": test_perf_throughput();
      "perf_latency": test_perf_latency();
      "perf_throughput_lut": test_perf_throughput_lut();
      "perf_read": test_perf_read();
      default: super.run_test(name);
    endcase
  endtask

  // 256-byte writes both ways through translated windows at link pace
  task automatic test_perf_throughput();
    link_pace_up();
    commit_windows();
    throughput_burst(0);
  endtask

  // Single writes with the egress idle, start beat in to start beat out
  task automatic test_perf_latency();
    longint worst = 0;
    longint latency;
    bring_up(layout);
    for (int i = 0; i < 400; i++) begin
      int p = i % 2;
      longint count_before = monitor.ports[1-p].tx_tlps;
      ipn_tlp tlp = window_write(p, 0, i % 4 == 0 ? 64 : 0);
      if (tlp.first_be == 0) tlp.first_be = 4'h1;
      send(p, tlp);
      while (monitor.ports[1-p].tx_tlps == count_before) begin
        @(negedge mgmt.clk);
        if (tb_cycle > watchdog_cycles) break;
      end
      latency = monitor.ports[1-p].last_tx_start_cycle - monitor.ports[p].last_rx_start;
      if (latency > worst) worst = latency;
      cycles($urandom_range(20, 5));
    end
    $display("PERF latency_cycles max=%0d target=32", worst);
    min_tx = 400;
  endtask

  // 256-byte writes both ways through the lookup-table windows at link pace. Every
  // segment is valid with a target below 4 GB, so the pieces carry 3-DW headers as in
  // the direct-window figure.
  task automatic test_perf_throughput_lut();
    link_pace_up();
    for (int side = 0; side < 2; side++) begin
      lut_place(side, 20);
      win_enable[side] = 0;
      program_window(side);
      for (int i = 0; i < 128; i++) begin
        seg_valid[side][i] = 1;
        seg_target[side][i] = random_segment_target(0);
        write_segment(side, i);
      end
      program_lut(side);
    end
    commit_expect(0);
    throughput_burst(1);
  endtask

  // Read payload throughput with 128 reads outstanding per direction
  task automatic test_perf_read();
    real rate[2];
    watchdog_cycles = 600000;
    bring_up(2);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 2);
      memory[p].split_mode = 3;
      memory[p].fixed_delay = 40;
      memory[p].gap_max = 0;
      memory[p].interleave = 0;
    end
    cycles(20);
    fork
      for (int i = 0; i < 3000; i++) read(0, 64'(512 * (i % 2048)), 128, 4'hF, 4'hF, 128);
      for (int i = 0; i < 3000; i++) read(1, 64'(512 * (i % 2048)), 128, 4'hF, 4'hF, 128);
    join
    wait_all_idle();
    wait_reads(100000);
    for (int p = 0; p < 2; p++) begin
      ipn_port_monitor out = monitor.ports[p];
      real seconds = real'(out.reader_last_cycle - out.reader_first_cycle + 1) * 2.353e-9;
      rate[p] = out.reader_first_cycle < 0 ? 0.0 : real'(out.reader_payload_bytes) / seconds / 1.0e9;
    end
    $display("PERF read_throughput_gbps host_reads=%0.2f secure_reads=%0.2f outstanding=128", rate[0],
             rate[1]);
    min_tx = 2 * 3000;
  endtask
endclass
