// Top-level environment and tests
package ipn_tb_env_pkg;
  import ipn_tb_pkg::*;

  // AXI register map
  localparam int REG_ID = 'h0000;
  localparam int REG_BUILD = 'h0004;
  localparam int REG_COMMIT = 'h0010;
  localparam int REG_COMMIT_STATUS = 'h0014;
  localparam int REG_LOCK = 'h0018;
  localparam int REG_CPL_TIMEOUT = 'h0020;
  localparam int REG_TICK_DIV = 'h0024;
  localparam int REG_CONTAIN_STATUS = 'h0030;
  localparam int REG_CONTAIN_MASK = 'h0034;
  localparam int REG_IRQ_ENABLE = 'h0044;
  localparam int REG_COUNTERS = 'h0200;
  localparam int REG_SHADOW = 'h0400;
  localparam int REG_MODE = 'h0480;
  localparam int REG_SECURE_RANGE = 'h0490;
  localparam int COUNTER_COUNT = 15;

  // Header encodings
  localparam bit [2:0] FMT_3DW = 3'b000;
  localparam bit [2:0] FMT_4DW = 3'b001;
  localparam bit [2:0] FMT_3DW_DATA = 3'b010;
  localparam bit [2:0] FMT_4DW_DATA = 3'b011;
  localparam bit [4:0] TYPE_MEM = 5'b00000;
  localparam bit [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam bit [4:0] TYPE_IO = 5'b00010;
  localparam bit [4:0] TYPE_CFG0 = 5'b00100;
  localparam bit [4:0] TYPE_CFG1 = 5'b00101;
  localparam bit [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam bit [4:0] TYPE_SWAP = 5'b01101;
  localparam bit [4:0] TYPE_CAS = 5'b01110;
  localparam bit [4:0] TYPE_MSG_LOCAL = 5'b10100;
  localparam bit [4:0] TYPE_MSG_ROUTED = 5'b10000;

  class ipn_env;
    virtual ipn_port_if vif[2];
    virtual ipn_mgmt_if mgmt;
    ipn_rx_driver rx[2];
    ipn_tx_sink sink[2];
    ipn_memory memory[2];
    ipn_monitor monitor;
    ipn_axil_sequencer axil;

    // BARs and windows of each port
    bit [63:0] bar0_base[2];
    bit [63:0] bar2_base[2];
    bit [63:0] bar4_base[2];
    int bar2_exp[2];
    int bar4_exp[2];
    int win_exp[2];
    bit win_enable[2];
    bit win_posted[2];
    bit win_np[2];
    bit [63:0] win_target[2];

    // Config shadow
    int cfg_bus[2];
    int cfg_device[2];
    int cfg_mps[2];
    int cfg_mrrs[2];
    bit cfg_bme[2];
    bit cfg_msix_en[2];
    bit cfg_msix_mask[2];

    string test_name;
    int layout;
    longint watchdog_cycles;
    longint min_tx;
    longint min_rx;
    longint min_err;
    longint min_reads;
    bit finished;

    // Readers behind each port
    int reader_tag[2];
    longint reads_sent[2];
    longint reads_base[2];
    bit read_unit;

    function new(virtual ipn_port_if host, virtual ipn_port_if secure, virtual ipn_mgmt_if mgmt);
      vif[0] = host;
      vif[1] = secure;
      this.mgmt = mgmt;
      monitor = new(mgmt, host, secure);
      axil = new(mgmt, monitor);
      for (int p = 0; p < 2; p++) begin
        rx[p] = new(vif[p], p);
        sink[p] = new(vif[p], p);
        memory[p] = new(vif[p], p, rx[p], monitor.ports[p]);
        monitor.ports[p].reader_rid = reader_rid(p);
      end
      watchdog_cycles = 200000;
      min_reads = 33;
    endfunction

    // Clock and resets

    task automatic cycles(int count);
      repeat (count) @(negedge mgmt.clk);
    endtask

    task automatic global_reset(int count);
      @(negedge mgmt.clk);
      mgmt.rst_n <= 1'b0;
      axil.idle();
      cycles(count);
      mgmt.rst_n <= 1'b1;
    endtask

    task automatic port_reset(int port, int count);
      @(negedge mgmt.clk);
      vif[port].rst_n <= 1'b0;
      cycles(count);
      vif[port].rst_n <= 1'b1;
    endtask

    // Config shadow and BAR decode

    function automatic void drive_cfg(int port);
      vif[port].cfg_bus <= 8'(cfg_bus[port]);
      vif[port].cfg_device <= 5'(cfg_device[port]);
      vif[port].cfg_bar0_base <= bar0_base[port];
      vif[port].cfg_bar2_base <= bar2_base[port];
      vif[port].cfg_bar4_base <= bar4_base[port];
      vif[port].cfg_mps <= 3'(cfg_mps[port]);
      vif[port].cfg_mrrs <= 3'(cfg_mrrs[port]);
      vif[port].cfg_bus_master_en <= cfg_bme[port];
      vif[port].cfg_msix_en <= cfg_msix_en[port];
      vif[port].cfg_msix_mask <= cfg_msix_mask[port];
      memory[port].mps = cfg_mps[port] == 0 ? 128 : 256;
    endfunction

    function automatic bit in_bar(bit [63:0] addr, bit [63:0] base, int size_exp);
      return (addr >> size_exp) == (base >> size_exp);
    endfunction

    function automatic bit [2:0] bar_decode(int port, bit [63:0] addr);
      bit [2:0] hit = 3'b000;
      if (in_bar(addr, bar0_base[port], 14)) hit[0] = 1'b1;
      else if (in_bar(addr, bar2_base[port], bar2_exp[port])) hit[1] = 1'b1;
      else if (in_bar(addr, bar4_base[port], bar4_exp[port])) hit[2] = 1'b1;
      return hit;
    endfunction

    function automatic int mps_bytes(int port);
      return cfg_mps[port] == 0 ? 128 : 256;
    endfunction

    // BAR layouts: 0 has port H on a 1 MB window in a 4 MB 32-bit BAR with a 64-bit target
    // and port S on a 64 GB window in a 128 GB 64-bit BAR at target 0, 1 swaps the roles,
    // 2 keeps both windows at 1 MB with 32-bit targets.
    function automatic void set_layout(int which);
      layout = which;
      bar0_base[0] = 64'h0000_0000_FEB0_0000;
      bar0_base[1] = 64'h0000_0000_FEA0_4000;
      bar4_base[0] = 64'h0000_0000_E000_0000;
      bar4_base[1] = 64'h0000_0000_E800_0000;
      bar4_exp = '{20, 20};
      for (int p = 0; p < 2; p++) begin
        int wide = which == 2 ? 0 : (which == 0 ? p == 1 : p == 0);
        if (wide) begin
          win_exp[p] = 36;
          bar2_exp[p] = 37;
          bar2_base[p] = p == 0 ? 64'h0000_2000_0000_0000 : 64'h0000_4000_0000_0000;
          win_target[p] = 64'h0000_0000_0000_0000 | 64'h0000_0000_0ABC_D000;
        end else begin
          win_exp[p] = 20;
          bar2_exp[p] = 22;
          bar2_base[p] = p == 0 ? 64'h0000_0000_C000_0000 : 64'h0000_0000_D040_0000;
          win_target[p] = which == 2 ? (p == 0 ? 64'h0000_0000_8030_0000 : 64'h0000_0000_4010_0000)
                                     : 64'h0000_0123_4560_0000;
          win_target[p] |= 64'h0000_0000_0005_A5A0;
        end
        win_enable[p] = 1;
        win_posted[p] = 1;
        win_np[p] = 1;
        cfg_bus[p] = p == 0 ? 8'h3A : 8'h05;
        cfg_device[p] = p == 0 ? 0 : 3;
        cfg_mps[p] = 1;
        cfg_mrrs[p] = 2;
        cfg_bme[p] = 1;
        cfg_msix_en[p] = 0;
        cfg_msix_mask[p] = 0;
      end
    endfunction

    // Management

    function automatic int shadow_base(int side);
      return REG_SHADOW + 'h40 * side;
    endfunction

    task automatic program_window(int side);
      int ctrl = (win_enable[side] ? 1 : 0) | (win_posted[side] ? 2 : 0) | (win_np[side] ? 4 : 0) |
          (win_exp[side] << 8);
      axil.write_reg(shadow_base(side) + 'h08, int'(win_target[side][31:0]));
      axil.write_reg(shadow_base(side) + 'h0C, int'(win_target[side][63:32]));
      axil.write_reg(shadow_base(side), ctrl);
    endtask

    task automatic set_secure_range(int index, bit enable, bit [63:0] base, bit [63:0] limit);
      int address = REG_SECURE_RANGE + 'h10 * index;
      axil.write_reg(address, int'({base[31:12], 11'b0, enable}));
      axil.write_reg(address + 4, int'(base[63:32]));
      axil.write_reg(address + 8, int'({limit[31:12], 12'b0}));
      axil.write_reg(address + 'hC, int'(limit[63:32]));
    endtask

    // Starts a commit and polls until it is no longer busy; returns the last status
    task automatic commit(output int status);
      int data;
      int polls = 0;
      axil.write_reg(REG_COMMIT, 1);
      do begin
        axil.read(REG_COMMIT_STATUS, data);
        polls++;
        if (polls > 5000) begin
          tb_fail("commit still busy after 5000 polls");
          break;
        end
      end while (data[0]);
      status = data;
    endtask

    task automatic commit_expect(bit refused);
      int status;
      commit(status);
      if (status[1] != refused)
        tb_fail($sformatf("commit %s, expected %s", status[1] ? "refused" : "accepted",
                          refused ? "refused" : "accepted"));
    endtask

    task automatic read_counters();
      int data;
      for (int side = 0; side < 2; side++)
        for (int i = 0; i < COUNTER_COUNT; i++) axil.read(REG_COUNTERS + 'h80 * side + 4 * i, data);
      axil.read(REG_CONTAIN_STATUS, data);
      axil.read(REG_CONTAIN_MASK, data);
      axil.read(REG_COMMIT_STATUS, data);
    endtask

    task automatic leave_containment();
      axil.write_reg(REG_CONTAIN_STATUS, 1);
    endtask

    // TLP makers

    function automatic bit [2:0] mem_fmt(bit [63:0] addr, bit with_data);
      return {1'b0, with_data, addr[63:32] != 0};
    endfunction

    function automatic ipn_tlp request(int port, bit [2:0] fmt, bit [4:0] typ, bit [63:0] addr,
                                       int length, bit [3:0] first_be, bit [3:0] last_be);
      ipn_tlp tlp = new();
      int count = length == 0 ? 1024 : length;
      tlp.fmt = fmt;
      tlp.typ = typ;
      tlp.tc = 3'($urandom_range(7));
      tlp.attr = 3'($urandom_range(7));
      tlp.length = 10'(length);
      tlp.rid = 16'($urandom());
      tlp.tag = 8'($urandom());
      tlp.first_be = first_be;
      tlp.last_be = last_be;
      tlp.addr = addr;
      if (fmt[1]) for (int i = 0; i < count; i++) tlp.payload.push_back($urandom());
      if (typ == TYPE_MEM || typ == TYPE_MEM_LOCKED) tlp.bar_hit = bar_decode(port, addr);
      return tlp;
    endfunction

    function automatic ipn_tlp mem_write(int port, bit [63:0] addr, int length, bit [3:0] first_be,
                                         bit [3:0] last_be);
      return request(port, mem_fmt(addr, 1), TYPE_MEM, addr, length, first_be, last_be);
    endfunction

    function automatic ipn_tlp mem_read(int port, bit [63:0] addr, int length, bit [3:0] first_be,
                                        bit [3:0] last_be);
      return request(port, mem_fmt(addr, 0), TYPE_MEM, addr, length, first_be, last_be);
    endfunction

    function automatic void random_be(int length, output bit [3:0] first_be,
                                      output bit [3:0] last_be);
      if (length == 1) begin
        first_be = 4'($urandom_range(15));
        last_be = 4'h0;
      end else begin
        first_be = $urandom_range(3) == 0 ? 4'hF : 4'($urandom_range(15, 1));
        last_be = $urandom_range(3) == 0 ? 4'hF : 4'($urandom_range(15, 1));
      end
    endfunction

    function automatic int pick_length(int max_dws);
      case ($urandom_range(9))
        0, 1: return 1;
        2: return max_dws < 2 ? max_dws : 2;
        3, 4, 5: return $urandom_range(max_dws, 1);
        default: return max_dws;
      endcase
    endfunction

    function automatic bit [63:0] window_offset(int port);
      bit [63:0] offset = urandom64() & ((64'd1 << win_exp[port]) - 1);
      case ($urandom_range(3))
        0: offset &= ~64'hFF;
        1: offset &= ~64'h3F;
        default: offset &= ~64'h3;
      endcase
      return offset;
    endfunction

    // A legal write through the direct window, at most max_bytes long (0: the ingress MPS)
    function automatic ipn_tlp window_write(int port, int max_bytes = 0, int length = 0);
      bit [63:0] addr = bar2_base[port] + window_offset(port);
      int limit = max_bytes == 0 || max_bytes > mps_bytes(port) ? mps_bytes(port) : max_bytes;
      int room = (4096 - int'(addr[11:0])) / 4;
      int max_dws = limit / 4 < room ? limit / 4 : room;
      bit [3:0] first_be;
      bit [3:0] last_be;
      if (length == 0 || length > max_dws) length = pick_length(max_dws);
      random_be(length, first_be, last_be);
      return mem_write(port, addr, length, first_be, last_be);
    endfunction

    function automatic ipn_tlp window_read(int port);
      bit [63:0] addr = bar2_base[port] + window_offset(port);
      int room = (4096 - int'(addr[11:0])) / 4;
      int length = pick_length(room < 64 ? room : 64);
      bit [3:0] first_be;
      bit [3:0] last_be;
      random_be(length, first_be, last_be);
      return mem_read(port, addr, length, first_be, last_be);
    endfunction

    function automatic ipn_tlp bar0_read(int port, int offset, int length);
      return mem_read(port, bar0_base[port] + 64'(offset), length, 4'hF, length == 1 ? 4'h0 : 4'hF);
    endfunction

    // BAR0 offsets that read zero whatever units are built
    function automatic int quiet_bar0_offset();
      case ($urandom_range(2))
        0: return 'h10 + 8 * $urandom_range(29);
        1: return 'h400 + 8 * $urandom_range(127);
        default: return 'h1000 + 8 * $urandom_range(500);
      endcase
    endfunction

    function automatic void send(int port, ipn_tlp tlp);
      rx[port].push(tlp);
    endfunction


    // Readers

    static function automatic int reader_rid(int port);
      return port == 0 ? 'hA100 : 'hB208;
    endfunction

    function automatic ipn_tlp reader_read(int port, bit [63:0] offset, int length,
                                           bit [3:0] first_be, bit [3:0] last_be);
      ipn_tlp tlp = mem_read(port, bar2_base[port] + offset, length, first_be,
                             length == 1 ? 4'h0 : last_be);
      tlp.rid = 16'(reader_rid(port));
      tlp.tag = 8'(reader_tag[port]);
      reader_tag[port]++;
      return tlp;
    endfunction

    function automatic longint reads_open(int port);
      return reads_sent[port] - (monitor.ports[port].reader_done - reads_base[port]);
    endfunction

    // Issues a read through the direct window once fewer than limit reads are open
    task automatic read(int port, bit [63:0] offset, int length, bit [3:0] first_be,
                        bit [3:0] last_be, int limit = 200);
      while (reads_open(port) >= limit) @(negedge mgmt.clk);
      send(port, reader_read(port, offset, length, first_be, last_be));
      reads_sent[port]++;
    endtask

    task automatic random_read(int port, int max_dws = 1024, int limit = 200);
      bit [63:0] offset = window_offset(port);
      int room = (4096 - int'(offset[11:0])) / 4;
      int length = pick_length(room < max_dws ? room : max_dws);
      bit [3:0] first_be;
      bit [3:0] last_be;
      random_be(length, first_be, last_be);
      read(port, offset, length, first_be, last_be, limit);
    endtask

    // Reads issued before a reset of their port never finish
    function automatic void forget_reads(int port);
      reads_sent[port] = 0;
      reads_base[port] = monitor.ports[port].reader_done;
    endfunction

    // Waits until every forwarded read has its outcome
    task automatic wait_reads(int limit);
      int waited = 0;
      while ((ipn_model_open_reads() != 0 || memory[0].replies.size() != 0 ||
              memory[1].replies.size() != 0 || reads_open(0) > 0 || reads_open(1) > 0) &&
             waited < limit) begin
        @(negedge mgmt.clk);
        waited++;
      end
    endtask

    task automatic set_timeout(int microseconds, int tick_div);
      axil.write_reg(REG_TICK_DIV, tick_div);
      axil.write_reg(REG_CPL_TIMEOUT, microseconds);
    endtask

    function automatic void set_mrrs(int port, int code);
      cfg_mrrs[port] = code;
      drive_cfg(port);
    endfunction

    function automatic void set_mps(int port, int code);
      cfg_mps[port] = code;
      drive_cfg(port);
    endfunction

    // Test body helpers

    task automatic start_components();
      fork
        monitor.run();
        axil.drive_ready();
        rx[0].run();
        rx[1].run();
        sink[0].run();
        sink[1].run();
        memory[0].run();
        memory[1].run();
      join_none
    endtask

    task automatic wait_rx_idle(int port);
      while (!rx[port].idle()) @(negedge mgmt.clk);
    endtask

    task automatic wait_all_idle();
      while (!rx[0].idle() || !rx[1].idle()) @(negedge mgmt.clk);
    endtask

    task automatic wait_quiet(int count);
      while (monitor.quiet_cycles < count) @(negedge mgmt.clk);
    endtask

    // Bring the bridge up with both direct windows open
    task automatic bring_up(int which_layout);
      int data;
      set_layout(which_layout);
      for (int p = 0; p < 2; p++) begin
        drive_cfg(p);
        vif[p].rst_n <= 1'b1;
      end
      global_reset($urandom_range(40, 8));
      @(negedge mgmt.clk);
      axil.read(REG_ID, data);
      axil.read(REG_BUILD, data);
      for (int p = 0; p < 2; p++) program_window(p);
      commit_expect(0);
    endtask

    // Random mix of window traffic on one port
    task automatic posted_stream(int port, int count, int max_bytes = 0);
      for (int i = 0; i < count; i++) send(port, window_write(port, max_bytes));
    endtask

    // Restores every withheld credit class and waits for the bridge to go quiet
    task automatic drain();
      for (int p = 0; p < 2; p++) begin
        sink[p].withhold = '{0, 0, 0};
        sink[p].slow_divider = 1;
      end
      for (int p = 0; p < 2; p++) memory[p].hold = 0;
      wait_all_idle();
      wait_reads(20000);
      wait_quiet_from_now(400);
    endtask

    // A quiet spell that began while credits were still withheld does not count
    task automatic wait_quiet_from_now(int count);
      longint start = tb_cycle;
      while (monitor.quiet_cycles < count || tb_cycle - start < count) @(negedge mgmt.clk);
    endtask

    task automatic finish_test();
      int model_errors;
      bit activity_ok;
      longint tx_total = monitor.ports[0].tx_tlps + monitor.ports[1].tx_tlps;
      longint rx_total = monitor.ports[0].rx_tlps + monitor.ports[1].rx_tlps;
      longint err_total = monitor.ports[0].err_reqs + monitor.ports[1].err_reqs;

      drain();
      read_counters();
      model_errors = ipn_model_final_check(tb_cycle);
      tx_total = monitor.ports[0].tx_tlps + monitor.ports[1].tx_tlps;
      rx_total = monitor.ports[0].rx_tlps + monitor.ports[1].rx_tlps;
      err_total = monitor.ports[0].err_reqs + monitor.ports[1].err_reqs;
      activity_ok = tx_total >= min_tx && rx_total >= min_rx && err_total >= min_err &&
          monitor.axi_reads >= min_reads;
      $display("STATS test=%s rx_tlps=%0d tx_tlps=%0d err_reqs=%0d axi_reads=%0d cycles=%0d",
               test_name, rx_total, tx_total, err_total, monitor.axi_reads, tb_cycle);
      if (!activity_ok)
        $display("activity below the minimum: rx %0d of %0d, tx %0d of %0d, err %0d of %0d, reads %0d of %0d",
                 rx_total, min_rx, tx_total, min_tx, err_total, min_err, monitor.axi_reads,
                 min_reads);
      $display("errors: model %0d (final check %0d), testbench %0d", ipn_model_error_count(),
               model_errors, tb_errors);
      finished = 1;
      if (activity_ok && model_errors == 0 && ipn_model_error_count() == 0 && tb_errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED");
        $error("test %s failed", test_name);
      end
      $finish;
    endtask

    task automatic watchdog();
      while (tb_cycle < watchdog_cycles) @(negedge mgmt.clk);
      if (!finished) begin
        $display("watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
        $display("TEST FAILED");
        $error("test %s hung", test_name);
        $finish;
      end
    endtask

    // Tests

    task automatic run();
      int lut_en = 1;
      int doorbell_en = 1;
      int read_path_en = 1;
      int tx_ready;
      if (!$value$plusargs("test=%s", test_name)) test_name = "posted_basic";
      if (!$value$plusargs("layout=%d", layout)) layout = 0;
      verbose = $test$plusargs("verbose");
      void'($value$plusargs("lut=%d", lut_en));
      void'($value$plusargs("doorbell=%d", doorbell_en));
      read_path_en = build_read_path;
      read_unit = 1;
      void'($value$plusargs("read_unit=%d", read_unit));
      ipn_model_init(lut_en, doorbell_en, read_path_en);
      ipn_model_set_features(0, 0, read_unit);
      if ($value$plusargs("tx_ready=%d", tx_ready))
        for (int p = 0; p < 2; p++) sink[p].ready_percent = tx_ready;
      mgmt.rst_n = 1'b0;
      axil.idle();
      for (int p = 0; p < 2; p++) begin
        vif[p].rst_n = 1'b1;
        vif[p].rx_valid = 1'b0;
        vif[p].rx_sop = 1'b0;
        vif[p].rx_eop = 1'b0;
        vif[p].rx_data = '0;
        vif[p].rx_byte_valid = '0;
        vif[p].rx_bar_hit = '0;
        vif[p].rx_poison = 1'b0;
        vif[p].tx_ready = 1'b0;
        vif[p].err_ready = 1'b0;
      end
      $display("test %s, layout %0d", test_name, layout);
      start_components();
      fork
        watchdog();
      join_none
      case (test_name)
        "posted_basic": test_posted_basic();
        "mps": test_mps();
        "malformed": test_malformed();
        "poisoned": test_poisoned();
        "unsupported": test_unsupported();
        "outside_window": test_outside_window();
        "policy": test_policy();
        "secure_range": test_secure_range();
        "bus_master": test_bus_master();
        "local_cpl": test_local_cpl();
        "bar0": test_bar0();
        "bar0_stamp": test_bar0_stamp();
        "backpressure": test_backpressure();
        "credits": test_credits();
        "reset_global": test_reset_global();
        "reset_host": test_reset_port(PORT_HOST);
        "reset_secure": test_reset_port(PORT_SECURE);
        "dr2": test_dr2();
        "dr7": test_dr7();
        "overflow": test_overflow();
        "containment": test_containment();
        "commit_remap": test_commit_remap();
        "random": test_random();
        "perf_throughput": test_perf_throughput();
        "perf_latency": test_perf_latency();
        "read_basic": test_read_basic();
        "read_outstanding": test_read_outstanding();
        "read_completer": test_read_completer();
        "read_timeout_tie": test_read_timeout_tie();
        "read_tag_reuse": test_read_tag_reuse();
        "read_mps_shrink": test_read_mps_shrink();
        "read_reset_host": test_read_reset(PORT_HOST);
        "read_reset_secure": test_read_reset(PORT_SECURE);
        "read_containment": test_read_containment();
        "read_bus_master": test_read_bus_master();
        "dr8": test_dr8();
        "dr9": test_dr9();
        "dr11": test_dr11();
        "dr12": test_dr12();
        "model_orphan_retire": test_model_orphan_retire();
        "model_rcb_64": test_model_rcb_64();
        "model_tag_reuse_no_quarantine": test_model_tag_reuse();
        "model_commit_posted_hold": test_model_commit_posted_hold();
        "model_oneway_weak_drain": test_model_oneway_weak_drain();
        "perf_read": test_perf_read();
        "no_read": test_no_read();
        default: begin
          $display("unknown test %s", test_name);
          $display("TEST FAILED");
          $error("unknown test");
          $finish;
        end
      endcase
      finish_test();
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
      fork
        posted_stream(0, 600);
        posted_stream(1, 600);
      join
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
      fork
        posted_stream(0, 100);
        posted_stream(1, 100);
      join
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
      program_window(0);
      program_window(1);
      commit_expect(0);
      for (int i = 0; i < 40; i++) for (int p = 0; p < 2; p++) send(p, window_write(p));
      wait_all_idle();
      set_layout(layout);
      program_window(0);
      program_window(1);
      commit_expect(0);
      fork
        posted_stream(0, 50);
        posted_stream(1, 50);
      join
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
        program_window(0);
        program_window(1);
        commit_expect(0);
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
      fork
        posted_stream(0, 100);
        posted_stream(1, 100);
      join
      min_tx = 400;
      min_err = 100;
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

    // Global reset in mid-traffic, then an access in the first cycle after it
    task automatic test_reset_global();
      int data;
      bring_up(layout);
      for (int round = 0; round < 3; round++) begin
        fork
          posted_stream(0, 200);
          posted_stream(1, 200);
        join
        cycles($urandom_range(400, 50));
        @(negedge mgmt.clk);
        mgmt.rst_n <= 1'b0;
        cycles($urandom_range(30, 8));
        for (int p = 0; p < 2; p++) begin
          rx[p].pending.delete();
          send(p, bar0_read(p, 'hC, 1));
          send(p, window_write(p));
        end
        mgmt.rst_n <= 1'b1;
        axil.read(REG_ID, data);
        axil.read(REG_COMMIT_STATUS, data);
        wait_all_idle();
        set_layout(layout);
        for (int p = 0; p < 2; p++) program_window(p);
        commit_expect(0);
      end
      fork
        posted_stream(0, 100);
        posted_stream(1, 100);
      join
      min_tx = 400;
      min_rx = 400;
    endtask

    // One port reset in mid-traffic, then traffic through it in the first cycle after
    task automatic test_reset_port(int port);
      int other = 1 - port;
      bring_up(layout);
      for (int round = 0; round < 4; round++) begin
        fork
          posted_stream(0, 150);
          posted_stream(1, 150);
        join
        for (int i = 0; i < 10; i++) send(port, bar0_read(port, quiet_bar0_offset(), 1));
        cycles($urandom_range(500, 20));
        @(negedge mgmt.clk);
        vif[port].rst_n <= 1'b0;
        if (round % 2) sink[other].ready_percent = 20;
        cycles($urandom_range(40, 1));
        rx[port].pending.delete();
        send(port, bar0_read(port, 'hC, 1));
        send(port, window_write(port));
        send(other, window_write(other));
        vif[port].rst_n <= 1'b1;
        sink[other].ready_percent = 100;
        posted_stream(port, 50);
        posted_stream(other, 50);
        wait_all_idle();
        cycles(300);
      end
      min_tx = 800;
      min_rx = 1000;
    endtask

    // Port reset with full queues, then a full credit burst right after it
    task automatic test_dr2();
      bring_up(layout);
      for (int round = 0; round < 4; round++) begin
        int port = round % 2;
        int other = 1 - port;
        bit reset_ingress = round < 2;
        int victim = reset_ingress ? port : other;
        sink[other].withhold[CLASS_P] = 1;
        for (int i = 0; i < 64; i++) send(port, window_write(port, 256, 64));
        posted_stream(other, 30);
        wait_rx_idle(port);
        cycles(100);
        @(negedge mgmt.clk);
        vif[victim].rst_n <= 1'b0;
        cycles($urandom_range(20, 2));
        rx[victim].pending.delete();
        for (int i = 0; i < 64; i++) send(port, window_write(port, 256, 64));
        vif[victim].rst_n <= 1'b1;
        cycles(50);
        sink[other].withhold[CLASS_P] = 0;
        wait_all_idle();
        cycles(500);
      end
      min_tx = 4 * 64;
      min_rx = 4 * 128;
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
      fork
        posted_stream(0, 40);
        posted_stream(1, 40);
      join
      min_tx = 64 + 2 + 40;
      min_err = 1;
    endtask

    // Containment entered by a malformed TLP, requests refused, then left
    task automatic test_containment();
      ipn_tlp tlp;
      bring_up(layout);
      for (int round = 0; round < 3; round++) begin
        int port = round % 2;
        fork
          posted_stream(0, 60);
          posted_stream(1, 60);
        join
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
      fork
        posted_stream(0, 60);
        posted_stream(1, 60);
      join
      min_tx = 6 * 60;
      min_err = 3;
    endtask

    // Window targets changed under posted traffic
    task automatic test_commit_remap();
      bring_up(layout);
      fork
        begin
          posted_stream(0, 1200);
        end
        begin
          posted_stream(1, 1200);
        end
        begin
          for (int i = 0; i < 16; i++) begin
            int side = $urandom_range(1);
            cycles($urandom_range(400, 20));
            win_target[side] ^= 64'(1) << $urandom_range(win_exp[side] + 2, win_exp[side]);
            if (i % 5 == 4) win_posted[side] = !win_posted[side];
            program_window(side);
            commit_expect(0);
          end
        end
      join
      min_tx = 1500;
      min_rx = 2400;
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

    // 256-byte writes both ways through translated windows at link pace
    task automatic test_perf_throughput();
      real seconds;
      real rate[2];
      watchdog_cycles = 400000;
      set_layout(2);
      bring_up(2);
      for (int p = 0; p < 2; p++) begin
        sink[p].advertised = '{64, 1024, 16, 64, 0, 0};
        sink[p].ready_percent = 100;
      end
      global_reset(10);
      for (int p = 0; p < 2; p++) program_window(p);
      commit_expect(0);
      fork
        for (int i = 0; i < 10000; i++) begin
          send(0, mem_write(0, bar2_base[0] + 64'(256 * (i % 4096)), 64, 4'hF, 4'hF));
          if (rx[0].pending.size() > 64) @(negedge mgmt.clk);
        end
        for (int i = 0; i < 10000; i++) begin
          send(1, mem_write(1, bar2_base[1] + 64'(256 * (i % 4096)), 64, 4'hF, 4'hF));
          if (rx[1].pending.size() > 64) @(negedge mgmt.clk);
        end
      join
      wait_all_idle();
      wait_quiet(100);
      for (int p = 0; p < 2; p++) begin
        ipn_port_monitor out = monitor.ports[p];
        seconds = real'(out.last_tx_end - out.first_tx_start + 1) * 2.353e-9;
        rate[p] = out.first_tx_start < 0 ? 0.0 : real'(out.tx_payload_bytes) / seconds / 1.0e9;
      end
      $display("PERF throughput_gbps host_to_secure=%0.2f secure_to_host=%0.2f target=14.4", rate[1],
               rate[0]);
      min_tx = 20000;
      min_rx = 20000;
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

    // Completers that poison, refuse, forget, answer late, twice, for others or too much
    task automatic test_read_completer();
      bring_up(layout);
      set_timeout(50, 10);
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, 0);
        memory[p].stale_delay = 2500;
        sink[p].ready_percent = 60;
      end
      for (int phase = 0; phase < 9; phase++) begin
        for (int p = 0; p < 2; p++) begin
          memory[p].poison_percent = phase == 0 || phase == 8 ? 30 : 0;
          memory[p].ur_percent = phase == 1 || phase == 8 ? 25 : 0;
          memory[p].ca_percent = phase == 1 || phase == 8 ? 15 : 0;
          memory[p].silent_percent = phase == 2 || phase == 8 ? 15 : 0;
          memory[p].stale_percent = phase == 3 || phase == 8 ? 15 : 0;
          memory[p].duplicate_percent = phase == 4 || phase == 8 ? 25 : 0;
          memory[p].foreign_percent = phase == 5 || phase == 8 ? 25 : 0;
          memory[p].overrun_percent = phase == 6 || phase == 8 ? 25 : 0;
          memory[p].split_mode = phase % 4;
        end
        fork
          for (int i = 0; i < 40; i++) random_read(0, 128, 32);
          for (int i = 0; i < 40; i++) random_read(1, 128, 32);
        join
        wait_all_idle();
        wait_reads(20000);
        cycles(3000);
      end
      min_tx = 2 * 9 * 40;
      min_err = 50;
    endtask

    // The last completion of a piece in the cycle its timeout fires: answers swept across it
    task automatic test_read_timeout_tie();
      int failed_before;
      bring_up(layout);
      set_timeout(50, 1);
      for (int p = 0; p < 2; p++) rx[p].paced = 0;
      for (int delay = 30; delay <= 70; delay++)
        for (int p = 0; p < 2; p++) begin
          memory[1-p].fixed_delay = delay;
          memory[1-p].gap_max = 0;
          memory[1-p].split_mode = 3;
          failed_before = int'(monitor.ports[p].reader_failed);
          read(p, 64'h100 * delay, 1 + delay % 4, 4'hF, 4'hF, 1);
          while (reads_open(p) != 0) @(negedge mgmt.clk);
          wait_reads(2000);
          cycles(100);
          if (verbose)
            $display("TIE %s delay %0d: %s", port_name(p), delay,
                     monitor.ports[p].reader_failed != failed_before ? "timed out" : "completed");
        end
      $display("TIE reads ended by the timeout: host %0d, secure %0d of %0d each",
               monitor.ports[0].reader_failed, monitor.ports[1].reader_failed, 41);
      min_tx = 2 * 41 * 2;
    endtask

    // Completions reusing tags freed by timeout, with reads issued through the quarantine
    task automatic test_read_tag_reuse();
      bring_up(layout);
      set_timeout(50, 20);
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, 0);
        memory[p].stale_every = 4;
        memory[p].stale_phase = 1;
        memory[p].stale_delay = 2400;
      end
      for (int round = 0; round < 3; round++) begin
        fork
          for (int i = 0; i < 200; i++) random_read(0, 48, 120);
          for (int i = 0; i < 200; i++) random_read(1, 48, 120);
        join
        wait_all_idle();
        wait_reads(20000);
        cycles(3000);
      end
      min_tx = 2 * 600;
      min_err = 20;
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

    // Port reset with reads outstanding both ways in mid-traffic, then an access in the first
    // cycle after it
    task automatic test_read_reset(int port);
      int other = 1 - port;
      bring_up(layout);
      set_timeout(50, 20);
      for (int p = 0; p < 2; p++) set_mrrs(p, 1);
      for (int round = 0; round < 4; round++) begin
        for (int p = 0; p < 2; p++) memory[p].delay_max = 40 + 100 * (round % 2);
        fork
          for (int i = 0; i < 40; i++) begin
            random_read(0, 256, 64);
            if (i % 4 == 0) send(0, window_write(0));
          end
          for (int i = 0; i < 40; i++) begin
            random_read(1, 256, 64);
            if (i % 4 == 0) send(1, window_write(1));
          end
        join
        cycles($urandom_range(200, 10));
        @(negedge mgmt.clk);
        vif[port].rst_n <= 1'b0;
        cycles($urandom_range(30, 2));
        rx[port].pending.delete();
        forget_reads(port);
        send(port, reader_read(port, 64'h200, 4, 4'hF, 4'hF));
        reads_sent[port]++;
        send(port, bar0_read(port, 'hC, 1));
        send(other, reader_read(other, 64'h400, 2, 4'hF, 4'hF));
        reads_sent[other]++;
        vif[port].rst_n <= 1'b1;
        cycles(1);
        wait_all_idle();
        wait_reads(20000);
        cycles(1200);
      end
      min_tx = 200;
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
        fork
          for (int i = 0; i < 24; i++) random_read(0, 256, 64);
          for (int i = 0; i < 24; i++) random_read(1, 256, 64);
        join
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
        fork
          for (int i = 0; i < 16; i++) random_read(0, 256, 64);
          for (int i = 0; i < 16; i++) random_read(1, 256, 64);
        join
        wait_all_idle();
        wait_reads(20000);
      end
      min_tx = 3 * 2 * 40;
      min_err = 3;
    endtask

    // DR8: back-to-back one-beat completions at unaligned addresses at full rate
    task automatic test_dr8();
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        rx[p].paced = 0;
        memory[p].split_mode = 3;
        memory[p].fixed_delay = 0;
        memory[p].gap_max = 0;
        memory[p].interleave = 0;
        set_mrrs(p, 0);
      end
      fork
        for (int i = 0; i < 400; i++) read(0, 64'(128 * i + 4 * (1 + i % 15)), 13 - i % 3, 4'hF, 4'hF, 128);
        for (int i = 0; i < 400; i++) read(1, 64'(128 * i + 4 * (1 + i % 15)), 13 - i % 3, 4'hF, 4'hF, 128);
      join
      min_tx = 2 * 800;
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

    // DR11: memories split at 64 bytes, returns must end at 128-byte boundaries or the end
    task automatic test_dr11();
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        memory[p].split_mode = 0;
        memory[p].gap_max = 60;
        set_mrrs(p, 2);
      end
      fork
        for (int i = 0; i < 120; i++) random_read(0, 512, 64);
        for (int i = 0; i < 120; i++) random_read(1, 512, 64);
      join
      min_tx = 2 * 240;
    endtask

    // DR12: 16-piece reads answered UR on their first piece
    task automatic test_dr12();
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, 0);
        memory[p].ur_align = 2048;
        memory[p].delay_max = 200;
      end
      fork
        for (int i = 0; i < 40; i++) read(0, 64'(2048 * i), 512, 4'hF, 4'hF, 8);
        for (int i = 0; i < 40; i++) read(1, 64'(2048 * i), 512, 4'hF, 4'hF, 8);
      join
      wait_all_idle();
      wait_reads(20000);
      for (int p = 0; p < 2; p++)
        if (monitor.ports[p].reader_failed != 40)
          tb_fail($sformatf("%s requester got %0d failed reads, expected 40 UR", port_name(p),
                            monitor.ports[p].reader_failed));
      min_tx = 2 * 40 * 2;
    endtask

    // Case model_orphan_retire: UR on the first piece, a good second piece, a commit between
    task automatic test_model_orphan_retire();
      int status;
      bring_up(layout);
      set_mrrs(0, 0);
      memory[0].ur_align = 256;
      memory[0].delay_min = 100;
      memory[0].delay_max = 200;
      for (int round = 0; round < 8; round++) begin
        send(1, window_write(1));
        read(1, 64'h10000 + 64'(256 * round), 64, 4'hF, 4'hF);
        cycles(30);
        program_window(1);
        commit(status);
        wait_all_idle();
        wait_reads(5000);
      end
      if (monitor.ports[1].reader_failed != 8)
        tb_fail($sformatf("secure requester got %0d failed reads, expected 8 UR",
                          monitor.ports[1].reader_failed));
      min_tx = 8 * 4;
    endtask

    // Case model_rcb_64: 128 bytes answered in two 64-byte completions, the second late
    task automatic test_model_rcb_64();
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        memory[p].split_mode = 0;
        memory[p].gap_max = 0;
        memory[p].interleave = 0;
      end
      for (int i = 0; i < 16; i++) begin
        int p = i % 2;
        memory[1-p].fixed_delay = 5;
        memory[1-p].gap_max = 80 + i;
        read(p, 64'h8000 + 64'(128 * i), 32, 4'hF, 4'hF, 1);
        while (reads_open(p) != 0) @(negedge mgmt.clk);
      end
      min_tx = 16 * 2;
    endtask

    // Case model_tag_reuse_no_quarantine: a late completion on a tag freed by timeout
    task automatic test_model_tag_reuse();
      bring_up(layout);
      set_timeout(50, 20);
      for (int round = 0; round < 4; round++) begin
        int p = round % 2;
        set_mrrs(1 - p, 0);
        memory[1-p].stale_every = 2;
        memory[1-p].stale_phase = (memory[1-p].pieces + 1) % 2;
        memory[1-p].stale_delay = 2400;
        read(p, 64'h6040, 48, 4'hF, 4'hF);
        cycles(200);
        memory[1-p].stale_every = 0;
        while (reads_open(p) != 0) @(negedge mgmt.clk);
        read(p, 64'h6040, 16, 4'hF, 4'hF);
        for (int i = 0; i < 60; i++) read(p, 64'h7000 + 64'(64 * i), 1, 4'hF, 4'h0);
        wait_all_idle();
        wait_reads(20000);
        cycles(3000);
      end
      min_tx = 4 * 62;
      min_err = 4;
    endtask

    // Case model_commit_posted_hold: the completer's completions wait behind its own posted
    // write during a commit drain
    task automatic test_model_commit_posted_hold();
      int status;
      bring_up(layout);
      set_timeout(2000, 20);
      set_mrrs(0, 0);
      for (int round = 0; round < 2; round++) begin
        sink[1].withhold[CLASS_P] = 1;
        send(0, bar0_read(0, 'hC, 1));
        posted_stream(0, 80, 256);
        cycles(400);
        read(1, 64'h20000 + 64'(512 * round), 64, 4'hF, 4'hF);
        cycles(200);
        fork
          begin
            program_window(0);
            program_window(1);
            commit(status);
          end
          begin
            cycles(600);
            sink[1].withhold[CLASS_P] = 0;
          end
        join
        wait_all_idle();
        wait_reads(60000);
      end
      if (monitor.ports[1].reader_failed != 0)
        tb_fail($sformatf("secure requester got %0d failed reads during the drain",
                          monitor.ports[1].reader_failed));
      min_tx = 160;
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
            send(p, memory[p].completion(16'($urandom()), 8'(i), 0, 8, 0, 64'h1000, 2, 3'h0, 3'h0));
        end
      min_tx = 2 * 200;
      min_err = 2 * 110;
    endtask

    // Case model_oneway_weak_drain: entry into one-way mode, host sending, while the data of a
    // host read has arrived but cannot be returned because host TX is not ready
    task automatic test_model_oneway_weak_drain();
      int status;
      longint flip_seen;
      bring_up(layout);
      set_mrrs(1, 0);
      for (int round = 0; round < 2; round++) begin
        longint answered = memory[1].completions;
        send(0, window_write(0));
        read(0, 64'h30000 + 64'(256 * round), 64, 4'hF, 4'hF);
        while (memory[1].completions < answered + 2) @(negedge mgmt.clk);
        sink[0].ready_percent = 0;
        cycles(100);
        axil.write_reg(REG_MODE, 1);
        fork
          commit(status);
          begin
            cycles(1500);
            sink[0].ready_percent = 100;
          end
        join
        flip_seen = tb_cycle;
        if (monitor.ports[0].reader_last_cycle < 0 || monitor.ports[0].reader_last_cycle >= flip_seen)
          tb_fail($sformatf("one-way entry finished at cycle %0d, host got its read data at %0d",
                            flip_seen, monitor.ports[0].reader_last_cycle));
        while (reads_open(0) != 0) @(negedge mgmt.clk);
        cycles(200);
        axil.write_reg(REG_MODE, 0);
        commit(status);
        cycles(500);
      end
      if (monitor.ports[0].reader_failed != 0)
        tb_fail($sformatf("host requester got %0d failed reads", monitor.ports[0].reader_failed));
      min_tx = 2 * 4;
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
  endclass

endpackage
