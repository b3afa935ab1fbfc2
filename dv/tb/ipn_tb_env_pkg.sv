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
  localparam int REG_IRQ_STATUS = 'h0040;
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

  // Audit records are checked against the model as they are popped
  import "DPI-C" function int ipn_model_audit_record(
    input longint cycle,
    input int unsigned words[5]
  );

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

    // Sender of one-way mode in the one-way tests, and whether a wait for its credits gave up
    int sender;
    bit gave_up[2];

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

    // Starts a commit and polls until it is no longer busy; returns the last status. The
    // commit-done interrupt is cleared first, so that the model sees the flip on irq.
    task automatic commit(output int status);
      int data;
      int polls = 0;
      axil.write_reg(REG_IRQ_STATUS, 1);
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
      axil.write_reg(REG_IRQ_ENABLE, 1);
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
      int doorbell_model = 0;
      int tx_ready;
      if (!$value$plusargs("test=%s", test_name)) test_name = "posted_basic";
      if (!$value$plusargs("layout=%d", layout)) layout = 0;
      verbose = $test$plusargs("verbose");
      void'($value$plusargs("lut=%d", lut_en));
      void'($value$plusargs("doorbell=%d", doorbell_en));
      read_path_en = build_read_path;
      read_unit = 1;
      void'($value$plusargs("read_unit=%d", read_unit));
      void'($value$plusargs("doorbell_model=%d", doorbell_model));
      void'($value$plusargs("sender=%d", sender));
      ipn_model_init(lut_en, doorbell_en, read_path_en);
      ipn_model_set_features(lut_en != 0, doorbell_model, read_unit);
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
        "perf_throughput_lut": test_perf_throughput_lut();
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
        "lut_segments": test_lut_segments();
        "lut_sizes": test_lut_sizes();
        "lut_invalid": test_lut_invalid();
        "lut_boundary": test_lut_boundary();
        "lut_remap": test_lut_remap();
        "lut_traffic": test_lut_traffic();
        "lut_direct": test_lut_direct();
        "lut_lock": test_lut_lock();
        "lut_regs": test_lut_regs();
        "commit_read_remap": test_commit_read_remap();
        "commit_mps": test_commit_mps();
        "commit_dr1": test_commit_dr1();
        "commit_lock": test_commit_lock();
        "commit_containment": test_commit_containment();
        "commit_reset_port": test_commit_reset_port();
        "commit_reset_global": test_commit_reset_global();
        "commit_shadow_race": test_commit_shadow_race();
        "commit_back_to_back": test_commit_back_to_back();
        "commit_random": test_commit_random();
        "doorbell": test_doorbell();
        "egress_all": test_egress_all();
        "dr6": test_dr6();
        "scratch_race": test_scratch_race();
        "msix_mask": test_msix_mask();
        "msix_table": test_msix_table();
        "doorbell_reset_host": test_doorbell_reset(PORT_HOST);
        "doorbell_reset_secure": test_doorbell_reset(PORT_SECURE);
        "dr10": test_dr10();
        "audit_pop": test_audit_pop();
        "audit_errors": test_audit_errors();
        "contain_causes": test_contain_causes();
        "audit_reset_host": test_audit_reset(PORT_HOST);
        "audit_reset_secure": test_audit_reset(PORT_SECURE);
        "audit_reset_global": test_audit_reset(2);
        "oneway_entry_orphan": test_oneway_entry_orphan();
        "oneway_reads_outstanding": test_oneway_reads_outstanding();
        "oneway_withheld": test_oneway_withheld();
        "oneway_exit": test_oneway_exit();
        "oneway_dr3": test_oneway_dr3();
        "oneway_dr5": test_oneway_dr5();
        "oneway_pacer": test_oneway_pacer();
        "oneway_overflow": test_oneway_overflow();
        "oneway_reset_global": test_oneway_reset(2);
        "oneway_reset_host": test_oneway_reset(PORT_HOST);
        "oneway_reset_secure": test_oneway_reset(PORT_SECURE);
        "oneway_toggle": test_oneway_toggle();
        "audit_timeout_overflow": test_audit_timeout_overflow();
        "contain_more_causes": test_contain_more_causes();
        "oneway_after_overflow": test_oneway_after_overflow(0);
        "oneway_overflow_drained": test_oneway_after_overflow(1);
        "timeout_tie_last_cpl": test_timeout_tie_last_cpl();
        "remap_half_completed": test_remap_half_completed();
        "reuse_after_timeout": test_reuse_after_timeout();
        "oneway_entry_reads_open": test_oneway_entry_reads_open();
        "mps_shrink_commit_queued": test_mps_shrink_commit_queued();
        "rf19": test_rf19();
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
        posted_stream(0, 200);
        posted_stream(1, 200);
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
      // Every fifth commit toggles a side's posted policy, so the share of the 2400 writes
      // that are refused depends on how the commits fall against the traffic. Half of them
      // leaving is enough to show the remaps were exercised.
      min_tx = 1200;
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

    // Commit sequencer tests

    // Writes COMMIT without waiting for it; the commit-done interrupt is cleared first
    task automatic commit_start();
      axil.write_reg(REG_IRQ_STATUS, 1);
      axil.write_reg(REG_COMMIT, 1);
    endtask

    // Polls COMMIT_STATUS until the commit no longer runs
    task automatic commit_wait(output int status);
      int polls = 0;
      do begin
        axil.read(REG_COMMIT_STATUS, status);
        polls++;
      end while (status[0] && polls < 20000);
      if (status[0]) tb_fail("commit still busy after 20000 polls");
    endtask

    // Waits low to high cycles, ending on a falling edge, so that a reset written next takes
    // effect at the following rising edge. With +reset_state=N it waits instead until the
    // commit sequencer is in state N (see ipn_cov_pkg), so that the reset meets that state.
    // Copy and flip come only after the drain, so the memories stop holding their answers.
    task automatic reset_point(int low, int high);
      int state;
      int waited = 0;
      if (!$value$plusargs("reset_state=%d", state)) begin
        cycles($urandom_range(high, low));
        @(negedge mgmt.clk);
        return;
      end
      if (state == 4 || state == 5) for (int p = 0; p < 2; p++) memory[p].hold = 0;
      @(negedge mgmt.clk);
      while (ipn_cov_pkg::commit_state != 3'(state) && waited < 20000) begin
        @(negedge mgmt.clk);
        waited++;
      end
      if (waited == 20000) tb_fail($sformatf("the commit never reached state %0d", state));
    endtask

    // Programs a direct window with its own size, leaving the traffic generators alone
    task automatic program_window_as(int side, bit enable, bit posted, bit np, int size,
                                     bit [63:0] target);
      int ctrl = (enable ? 1 : 0) | (posted ? 2 : 0) | (np ? 4 : 0) | (size << 8);
      axil.write_reg(shadow_base(side) + 'h08, int'(target[31:0]));
      axil.write_reg(shadow_base(side) + 'h0C, int'(target[63:32]));
      axil.write_reg(shadow_base(side), ctrl);
    endtask

    function automatic void move_target(int side);
      win_target[side] ^= 64'(1) << $urandom_range(win_exp[side] + 3, win_exp[side]);
    endfunction

    task automatic expect_no_failed_reads(string what);
      for (int p = 0; p < 2; p++)
        if (monitor.ports[p].reader_failed != 0)
          tb_fail($sformatf("%s: %s requester got %0d failed reads", what, port_name(p),
                            monitor.ports[p].reader_failed));
    endtask

    // A remap while reads through the window are half complete: the commit waits, the
    // remaining pieces and completions follow the old translation back to the requester
    task automatic test_commit_read_remap();
      int status;
      bring_up(layout);
      set_timeout(50000, 20);
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, 1);
        memory[p].delay_min = 100;
        memory[p].delay_max = 300;
        memory[p].gap_max = 100;
        memory[p].split_mode = 1;
      end
      for (int round = 0; round < 6; round++) begin
        int side = round % 2;
        for (int i = 0; i < 6; i++) read(side, 64'h4000 * i + 64'h1000 * round, 512, 4'hF, 4'hF);
        posted_stream(side, 20);
        cycles($urandom_range(300, 200));
        move_target(side);
        program_window(side);
        if (reads_open(side) == 0) tb_fail("no read left open at the remap");
        fork
          commit(status);
          begin
            cycles($urandom_range(200, 20));
            for (int i = 0; i < 4; i++) random_read(side, 256);
            posted_stream(side, 20);
          end
        join
        if (status[1]) tb_fail("remap refused");
        wait_all_idle();
        wait_reads(60000);
      end
      expect_no_failed_reads("remap");
      min_tx = 400;
    endtask

    // Egress MPS falls and rises during commits while long writes are queued behind a slow
    // TX stream, so that some writes are split on both sides of the change
    task automatic test_commit_mps();
      int status;
      bring_up(layout);

      // Completions stay within 128 bytes, so that none in flight is malformed by the change
      for (int p = 0; p < 2; p++) begin
        sink[p].ready_percent = 35;
        memory[p].split_mode = 2;
      end
      for (int round = 0; round < 8; round++) begin
        int side = round % 2;
        int egress = 1 - side;
        fork
          posted_stream(side, 60, 256);
          posted_stream(egress, 20, 128);
          begin
            random_read(side, 64);
            cycles($urandom_range(60, 10));
            move_target(side);
            program_window(side);
            commit_start();
            cycles($urandom_range(120, 5));
            set_mps(egress, round % 4 < 2 ? 0 : 1);
            commit_wait(status);
            cycles($urandom_range(60, 5));
            set_mps(egress, 1);

            // The bridge may see the larger MPS up to 8 cycles late
            cycles(16);
          end
        join
        wait_all_idle();
      end
      for (int p = 0; p < 2; p++) sink[p].ready_percent = 100;
      min_tx = 800;
    endtask

    // DR1: a commit touching windows on both sides with reads outstanding both ways while
    // one partner withholds posted credits, so the other partner's completions wait behind
    // its own posted writes. The commit must not hold posted writes, and no read may time out.
    task automatic test_commit_dr1();
      int status;
      bring_up(layout);
      set_timeout(2000, 20);
      for (int p = 0; p < 2; p++) set_mrrs(p, 0);
      for (int round = 0; round < 3; round++) begin
        int blocked = round % 2;
        sink[blocked].withhold[CLASS_P] = 1;
        fork
          posted_stream(1 - blocked, 120, 256);
          for (int i = 0; i < 24; i++) random_read(0, 128);
          for (int i = 0; i < 24; i++) random_read(1, 128);
        join
        cycles(300);
        move_target(0);
        move_target(1);
        fork
          begin
            program_window(0);
            program_window(1);
            commit(status);
          end
          begin
            cycles(1500);
            sink[blocked].withhold[CLASS_P] = 0;
          end
        join
        if (status[1]) tb_fail("DR1 commit refused");
        wait_all_idle();
        wait_reads(60000);
      end
      expect_no_failed_reads("DR1");
      min_tx = 300;
    endtask

    // A commit refused by the lock while traffic runs through the live windows
    task automatic test_commit_lock();
      bit [63:0] saved;
      bring_up(layout);
      set_secure_range(0, 1, 64'h0000_0777_0000_0000, 64'h0000_0777_0FFF_F000);
      commit_expect(0);
      axil.write_reg(REG_LOCK, 1);
      for (int round = 0; round < 4; round++) begin
        fork
          posted_stream(0, 150);
          posted_stream(1, 150);
          for (int i = 0; i < 10; i++) random_read(0, 64);
          for (int i = 0; i < 10; i++) random_read(1, 64);
          begin
            cycles($urandom_range(200, 20));
            saved = win_target[0];
            if (round % 2 == 0) begin
              // The host window onto the secure range
              win_target[0] = 64'h0000_0777_0000_0000 + (64'd1 << win_exp[0]);
              if (win_exp[0] > 27) win_target[0] = 64'h0000_0777_0000_0000;
              program_window(0);
            end else begin
              set_secure_range(1, 1, 64'h0000_0888_0000_0000, 64'h0000_0888_0000_0000);
            end
            commit_expect(1);
            cycles($urandom_range(100, 10));
            win_target[0] = saved;
            move_target(0);
            program_window(0);
            set_secure_range(1, 0, 0, 0);
            commit_expect(0);
          end
        join
        wait_all_idle();
        wait_reads(20000);
      end
      min_tx = 900;
    endtask

    // A commit entered while the bridge is contained, and containment entered while a commit
    // waits for reads: refused requests depend on the window set, and the reads end with CA
    task automatic test_commit_containment();
      ipn_tlp tlp;
      int status;
      bring_up(layout);
      for (int round = 0; round < 4; round++) begin
        int port = round % 2;
        if (round < 2) begin
          tlp = window_write(port);
          tlp.extra_dws = 1;
          send(port, tlp);
          cycles(60);
          fork
            posted_stream(1 - port, 80);
            for (int i = 0; i < 8; i++) send(port, window_read(port));
            begin
              move_target(port);
              program_window(port);
              commit(status);
            end
          join
        end else begin
          memory[1 - port].hold = 1;
          for (int i = 0; i < 6; i++) random_read(port, 256);
          cycles(200);
          move_target(port);
          program_window(port);
          fork
            commit(status);
            begin
              cycles($urandom_range(400, 100));
              tlp = window_write(1 - port);
              tlp.extra_dws = -1;
              send(1 - port, tlp);
            end
          join
          memory[1 - port].hold = 0;
        end
        if (status[1]) tb_fail("commit in containment refused");
        wait_all_idle();
        wait_reads(30000);
        cycles(100);
        leave_containment();
        fork
          posted_stream(0, 60);
          posted_stream(1, 60);
          for (int i = 0; i < 4; i++) send(port, window_read(port));
        join
        wait_all_idle();
        wait_reads(30000);
      end
      min_tx = 400;
    endtask

    // Port reset in the middle of a commit that waits for reads toward the reset port and
    // from it, then traffic in the first cycle after the reset
    task automatic test_commit_reset_port();
      int status;
      bring_up(layout);
      for (int round = 0; round < 4; round++) begin
        int requester = round % 2;
        int completer = 1 - requester;
        int reset_port = round < 2 ? completer : requester;
        memory[completer].hold = 1;
        for (int i = 0; i < 6; i++) random_read(requester, 256);
        posted_stream(requester, 30);
        cycles(200);
        move_target(requester);
        program_window(requester);
        commit_start();
        reset_point(40, 300);
        vif[reset_port].rst_n <= 1'b0;
        cycles($urandom_range(30, 4));
        rx[reset_port].pending.delete();
        send(reset_port, bar0_read(reset_port, 'hC, 1));
        send(reset_port, window_write(reset_port));
        send(1 - reset_port, window_write(1 - reset_port));
        vif[reset_port].rst_n <= 1'b1;
        if (reset_port == requester) forget_reads(requester);
        cycles(20);
        memory[completer].hold = 0;
        commit_wait(status);
        if (status[1]) tb_fail("commit refused");
        posted_stream(0, 40);
        posted_stream(1, 40);
        wait_all_idle();
        wait_reads(30000);
        cycles(200);
      end
      min_tx = 300;
    endtask

    // Global reset in the middle of a commit, then an access in the first cycle after it
    task automatic test_commit_reset_global();
      int data;
      bring_up(layout);
      for (int round = 0; round < 3; round++) begin
        memory[1].hold = 1;
        for (int i = 0; i < 4; i++) random_read(0, 256);
        fork
          posted_stream(0, 80);
          posted_stream(1, 80);
        join
        move_target(0);
        program_window(0);
        commit_start();
        reset_point(20, 200);
        mgmt.rst_n <= 1'b0;
        cycles($urandom_range(20, 4));
        for (int p = 0; p < 2; p++) begin
          rx[p].pending.delete();
          send(p, bar0_read(p, 'hC, 1));
          send(p, window_write(p));
          send(p, window_read(p));
        end
        memory[1].hold = 0;
        forget_reads(0);
        mgmt.rst_n <= 1'b1;
        axil.read(REG_COMMIT_STATUS, data);
        axil.read(REG_ID, data);
        wait_all_idle();
        set_layout(layout);
        for (int p = 0; p < 2; p++) program_window(p);
        axil.write_reg(REG_IRQ_ENABLE, 1);
        commit_expect(0);
        fork
          posted_stream(0, 60);
          posted_stream(1, 60);
        join
        wait_all_idle();
        wait_reads(30000);
      end
      min_tx = 200;
    endtask

    // Shadow writes back to back across the flip: each is refused while the commit runs and
    // taken from the first cycle after it. COMMIT writes race the flip the same way.
    task automatic test_commit_shadow_race();
      int status;
      int resp;
      int taken;
      bring_up(layout);
      for (int round = 0; round < 6; round++) begin
        int side = round % 2;
        int writes = 0;
        memory[1 - side].hold = 1;
        for (int i = 0; i < 3; i++) random_read(side, 64);
        fork
          posted_stream(side, 40);
          posted_stream(1 - side, 40);
        join_none
        cycles(200);
        move_target(side);
        program_window(side);
        commit_start();
        cycles($urandom_range(300, 200));
        memory[1 - side].hold = 0;
        taken = 0;
        while (!taken && writes < 4000) begin
          if (round < 4) begin
            axil.write(shadow_base(side) + 'h0C, int'(win_target[side][63:32]), resp);
          end else begin
            axil.write(REG_COMMIT, 1, resp);
          end
          writes++;
          taken = resp == 0;
        end
        if (!taken) tb_fail("shadow writes still refused after 4000 tries");
        commit_wait(status);
        wait_all_idle();
        wait_reads(30000);
        program_window(side);
        commit_expect(0);
      end
      min_tx = 200;
    endtask

    // Two commits back to back, the second written in the first cycle the first allows,
    // with reads and writes through both windows
    task automatic test_commit_back_to_back();
      int status;
      int resp;
      bring_up(layout);
      for (int round = 0; round < 6; round++) begin
        int side = round % 2;
        fork
          posted_stream(0, 100);
          posted_stream(1, 100);
          for (int i = 0; i < 8; i++) random_read(0, 128);
          for (int i = 0; i < 8; i++) random_read(1, 128);
          begin
            cycles($urandom_range(100, 10));
            move_target(side);
            program_window(side);
            commit_start();
            move_target(side);
            do axil.write(shadow_base(side) + 'h08, int'(win_target[side][31:0]), resp);
            while (resp != 0);
            axil.write(shadow_base(side) + 'h0C, int'(win_target[side][63:32]), resp);
            axil.write(REG_COMMIT, 1, resp);
            if (resp != 0) tb_fail("second COMMIT refused");
            commit_wait(status);
          end
        join
        wait_all_idle();
        wait_reads(30000);
      end
      min_tx = 800;
    endtask

    // Stop flag and count of the traffic processes of the random commit and toggle tests.
    // They are members, because Verilator gives processes forked inside a loop their own
    // copy of the task's variables, and the processes never saw the flag.
    bit traffic_done;
    int generators;

    // Random commits under traffic both ways: moves, resizes, policy changes, enables and
    // disables of the windows the traffic goes through. The model checks every TLP against
    // the set it was translated under and times each commit from its drain to the flip.
    task automatic test_commit_random();
      int commits = 40;
      int done = 0;
      int status;
      void'($value$plusargs("commits=%d", commits));
      traffic_done = 0;
      generators = 2;
      watchdog_cycles = 4000 * longint'(commits) + 200000;
      bring_up(layout);
      set_timeout(50000, 20);
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, $urandom_range(2));
        memory[p].delay_max = 80;
      end
      fork
        for (int p = 0; p < 2; p++)
          fork
            automatic int port = p;
            begin
              while (!traffic_done) begin
                if ($urandom_range(3) == 0) random_read(port, 256, 48);
                else send(port, window_write(port));
                while (rx[port].pending.size() > 8) @(negedge mgmt.clk);
              end
              generators--;
            end
          join_none
        begin
          for (done = 0; done < commits; done++) begin
            int side = $urandom_range(1);
            int size = win_exp[side];
            bit enable = 1;
            bit posted = 1;
            bit np = 1;
            cycles($urandom_range(300, 20));
            case ($urandom_range(5))
              0, 1: move_target(side);
              2: size = $urandom_range(win_exp[side], 20);
              3: begin
                posted = $urandom_range(3) != 0;
                np = $urandom_range(3) != 0;
              end
              4: enable = 0;
              default: begin
                move_target(0);
                move_target(1);
                program_window_as(1 - side, 1, 1, 1, win_exp[1 - side], win_target[1 - side]);
              end
            endcase
            program_window_as(side, enable, posted, np, size, win_target[side]);
            commit(status);
            if (status[1]) tb_fail("random commit refused");
            if (done % 50 == 49) $display("%0d: %0d commits done", tb_cycle, done + 1);
          end
          traffic_done = 1;
        end
      join
      while (generators != 0) @(negedge mgmt.clk);
      wait_all_idle();
      wait_reads(60000);
      for (int p = 0; p < 2; p++) program_window(p);
      commit_expect(0);
      $display("PERF reconfig commits=%0d live_seen=%0d worst_cycles_after_drain=%0d", commits,
               ipn_model_commits_live(), ipn_model_commit_worst());
      if (ipn_model_commits_live() < commits)
        tb_fail($sformatf("only %0d of %0d commits were seen going live",
                          ipn_model_commits_live(), commits));
      min_tx = 20 * commits;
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

    // Lookup-table windows

    int lut_exp[2];
    bit lut_enable[2];
    bit lut_posted[2];
    bit lut_np[2];
    bit seg_valid[2][128];
    bit [63:0] seg_target[2][128];

    function automatic int lut_ctrl(int side);
      return (lut_enable[side] ? 1 : 0) | (lut_posted[side] ? 2 : 0) | (lut_np[side] ? 4 : 0) |
          (lut_exp[side] << 8);
    endfunction

    function automatic int segment_register(int side, int index);
      return 'h1000 + 'h400 * side + 8 * index;
    endfunction

    function automatic bit [63:0] segment_bytes(int side);
      return 64'd1 << (lut_exp[side] - 7);
    endfunction

    // Places BAR4 so that the window covers half of it, leaving room beyond the window
    function automatic void lut_place(int side, int size);
      lut_exp[side] = size;
      bar4_exp[side] = size + 1;
      if (size > 30) bar4_base[side] = side == 0 ? 64'h0000_6000_0000_0000 : 64'h0000_8000_0000_0000;
      else bar4_base[side] = side == 0 ? 64'h0000_0000_E000_0000 : 64'h0000_0000_E800_0000;
      lut_enable[side] = 1;
      lut_posted[side] = 1;
      lut_np[side] = 1;
      drive_cfg(side);
    endfunction

    // Bits below the segment size and bits 12:1 of the low word carry junk, which the
    // bridge must ignore
    function automatic bit [63:0] random_segment_target(bit wide);
      bit [63:0] target = urandom64();
      if (!wide) target[63:32] = 0;
      return target;
    endfunction

    task automatic write_segment(int side, int index);
      bit [31:0] low = {seg_target[side][index][31:13], 12'($urandom()), seg_valid[side][index]};
      axil.write_reg(segment_register(side, index), int'(low));
      axil.write_reg(segment_register(side, index) + 4, int'(seg_target[side][index][63:32]));
    endtask

    task automatic program_lut(int side);
      axil.write_reg(shadow_base(side) + 'h10, lut_ctrl(side));
    endtask

    // Every segment of a side valid (unless sparse) with a random target
    task automatic fill_segments(int side, int valid_percent = 100);
      for (int i = 0; i < 128; i++) begin
        seg_valid[side][i] = $urandom_range(99) < valid_percent;
        seg_target[side][i] = random_segment_target($urandom_range(1));
        write_segment(side, i);
      end
    endtask

    task automatic read_segments(int side);
      int data;
      for (int i = 0; i < 128; i++) begin
        axil.read(segment_register(side, i), data);
        axil.read(segment_register(side, i) + 4, data);
      end
    endtask

    function automatic bit [63:0] lut_address(int port, int index, bit [63:0] offset);
      bit [63:0] base = bar4_base[port] & ~((64'd1 << lut_exp[port]) - 1);
      return base + 64'(index) * segment_bytes(port) + offset;
    endfunction

    function automatic bit [63:0] segment_offset(int port);
      bit [63:0] offset = urandom64() & (segment_bytes(port) - 1);
      case ($urandom_range(3))
        0: offset &= ~64'hFF;
        1: offset &= ~64'h3F;
        default: offset &= ~64'h3;
      endcase
      return offset;
    endfunction

    function automatic int page_room(bit [63:0] addr);
      return (4096 - int'(addr[11:0])) / 4;
    endfunction

    // A legal write into one segment, at most the ingress MPS and inside its page
    function automatic ipn_tlp lut_write(int port, int index, bit [63:0] offset, int length = 0);
      bit [63:0] addr = lut_address(port, index, offset);
      int room = page_room(addr);
      int max_dws = mps_bytes(port) / 4 < room ? mps_bytes(port) / 4 : room;
      bit [3:0] first_be;
      bit [3:0] last_be;
      if (length == 0 || length > max_dws) length = pick_length(max_dws);
      random_be(length, first_be, last_be);
      return mem_write(port, addr, length, first_be, last_be);
    endfunction

    function automatic ipn_tlp lut_plain_read(int port, int index, bit [63:0] offset, int length);
      bit [63:0] addr = lut_address(port, index, offset);
      bit [3:0] first_be;
      bit [3:0] last_be;
      random_be(length, first_be, last_be);
      return mem_read(port, addr, length, first_be, last_be);
    endfunction

    // A read by the port's reader through one segment, at most max_dws (exactly, when
    // full is set) and inside its page
    task automatic lut_read(int port, int index, bit [63:0] offset, int max_dws = 256,
                            int limit = 200, bit full = 0);
      bit [63:0] addr = lut_address(port, index, offset);
      int room = page_room(addr);
      int length = room < max_dws ? room : max_dws;
      ipn_tlp tlp;
      if (!full) length = pick_length(length);
      tlp = lut_plain_read(port, index, offset, length);
      tlp.rid = 16'(reader_rid(port));
      tlp.tag = 8'(reader_tag[port]);
      reader_tag[port]++;
      while (reads_open(port) >= limit) @(negedge mgmt.clk);
      send(port, tlp);
      reads_sent[port]++;
    endtask

    function automatic int random_valid_segment(int port);
      int index;
      do index = $urandom_range(127); while (!seg_valid[port][index]);
      return index;
    endfunction

    // Both lookup-table windows open with every segment valid, then committed
    task automatic lut_bring_up(int host_size, int secure_size, int valid_percent = 100);
      bring_up(layout);
      lut_place(0, host_size);
      lut_place(1, secure_size);
      for (int side = 0; side < 2; side++) begin
        fill_segments(side, valid_percent);
        program_lut(side);
      end
      commit_expect(0);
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

    // Doorbells, scratchpads and MSI-X

    localparam int BAR0_DB_STATUS = 'h0000;
    localparam int BAR0_DB_MASK = 'h0004;
    localparam int BAR0_DB_RING = 'h0008;
    localparam int BAR0_SCRATCH = 'h0100;
    localparam int BAR0_MSIX_TABLE = 'h2000;
    localparam int BAR0_MSIX_PBA = 'h3000;

    int msix_generation;

    function automatic ipn_tlp bar0_write(int port, int offset, bit [31:0] data,
                                          bit [3:0] first_be = 4'hF);
      ipn_tlp tlp = mem_write(port, bar0_base[port] + 64'(offset), 1, first_be, 4'h0);
      tlp.payload[0] = data;
      return tlp;
    endfunction

    function automatic ipn_tlp bar0_write2(int port, int offset, bit [31:0] low, bit [31:0] high,
                                           bit [3:0] first_be = 4'hF, bit [3:0] last_be = 4'hF);
      ipn_tlp tlp = mem_write(port, bar0_base[port] + 64'(offset), 2, first_be, last_be);
      tlp.payload[0] = low;
      tlp.payload[1] = high;
      return tlp;
    endfunction

    // Even vectors get 32-bit addresses, odd ones addresses above 64 GB
    function automatic bit [63:0] msix_address(int port, int vector);
      if (vector % 2 == 0) return 64'hFEE0_0000 + 64'(port * 'h1000 + vector * 'h10);
      return 64'h0000_00F0_0000_0000 + 64'(port * 'h10000 + vector * 'h10);
    endfunction

    function automatic bit [31:0] msix_data(int port, int vector);
      return {8'hD0, 8'(msix_generation), 8'(port), 8'(vector)};
    endfunction

    // Programs every entry of a port's table and leaves the vectors unmasked
    function automatic void msix_program(int port, bit masked = 0);
      msix_generation++;
      for (int n = 0; n < 32; n++) begin
        bit [63:0] address = msix_address(port, n);
        int entry = BAR0_MSIX_TABLE + 16 * n;
        if (n % 2) begin
          send(port, bar0_write2(port, entry, address[31:0], address[63:32]));
          send(port, bar0_write2(port, entry + 8, msix_data(port, n), 32'(masked)));
        end else begin
          send(port, bar0_write(port, entry, address[31:0]));
          send(port, bar0_write(port, entry + 4, address[63:32]));
          send(port, bar0_write(port, entry + 8, msix_data(port, n)));
          send(port, bar0_write(port, entry + 12, 32'(masked)));
        end
      end
    endfunction

    function automatic void msix_config(int port, bit enable, bit function_mask, bit bus_master);
      cfg_msix_en[port] = enable;
      cfg_msix_mask[port] = function_mask;
      cfg_bme[port] = bus_master;
      drive_cfg(port);
    endfunction

    function automatic void doorbell_reads(int port);
      send(port, bar0_read(port, BAR0_DB_STATUS, 2));
      send(port, bar0_read(port, BAR0_DB_RING, 1));
      send(port, bar0_read(port, BAR0_MSIX_PBA, 2));
    endfunction

    task automatic doorbell_bring_up();
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        msix_program(p);
        msix_config(p, 1, 0, 1);
        send(p, bar0_write(p, BAR0_DB_MASK, 0));
      end
      wait_all_idle();
      cycles(100);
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

    // Port reset in mid-traffic with doorbells set and vectors owed, and an access in the first
    // cycle after it
    task automatic test_doorbell_reset(int port);
      int other = 1 - port;
      doorbell_bring_up();
      for (int round = 0; round < 4; round++) begin
        msix_config(port, 1, 1, 1);
        send(port, bar0_write(port, BAR0_DB_MASK, 32'h0));
        wait_all_idle();
        cycles(40);
        fork
          posted_stream(other, 40);
          posted_stream(port, 40);
          for (int n = 0; n < 32; n++) send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << n));
        join
        cycles($urandom_range(300, 20));
        @(negedge mgmt.clk);
        vif[port].rst_n <= 1'b0;
        cycles($urandom_range(30, 1));
        rx[port].pending.delete();
        send(port, bar0_read(port, BAR0_DB_STATUS, 2));
        send(port, bar0_read(port, BAR0_MSIX_PBA, 1));
        send(port, bar0_read(port, BAR0_MSIX_TABLE + 16 * round, 2));
        send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << round));
        vif[port].rst_n <= 1'b1;
        msix_config(port, 1, 0, 1);
        wait_all_idle();
        cycles(200);
        doorbell_reads(port);
        msix_program(port);
        send(port, bar0_write(port, BAR0_DB_MASK, 32'h0));
        wait_all_idle();
        cycles(100);
        for (int n = 0; n < 32; n += 5) send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << n));
        wait_all_idle();
        cycles(300);
        doorbell_reads(port);
        send(port, bar0_write(port, BAR0_DB_STATUS, 32'hFFFF_FFFF));
        wait_all_idle();
        cycles(100);
      end
      min_tx = 4 * 40;
      min_rx = 4 * 100;
    endtask

    // Audit log

    localparam int REG_LOG_STATUS = 'h0050;
    localparam int REG_LOG_POP = 'h0054;
    localparam int REG_TIME_US = 'h0058;
    localparam int REG_LOG_DATA = 'h0060;

    typedef struct {
      bit [31:0] word[5];
    } audit_record_t;

    // TIME_US read just before the log was last found empty
    int audit_floor;

    task automatic audit_read(output audit_record_t record, output int time_us);
      int data;
      for (int i = 0; i < 5; i++) begin
        axil.read(REG_LOG_DATA + 4 * i, data);
        record.word[i] = data;
      end
      axil.read(REG_LOG_DATA + 20, time_us);
      for (int i = 6; i < 8; i++) begin
        axil.read(REG_LOG_DATA + 4 * i, data);
        if (data != 0) tb_fail($sformatf("LOG_DATA%0d reads %08h, expected zero", i, data));
      end
    endtask

    // Reads the oldest record, has the model check it and pops it. The record was written after
    // the log was last found empty and before now, so its stamp lies between the TIME_US values
    // read then and now.
    task automatic audit_take(string what, output audit_record_t record);
      int time_us;
      int now_us;
      int unsigned words[5];
      audit_read(record, time_us);
      axil.read(REG_TIME_US, now_us);
      foreach (words[i]) words[i] = record.word[i];
      if (ipn_model_audit_record(tb_cycle, words) != 0)
        tb_fail($sformatf("%s: the model expects no such record", what));
      if (time_us < audit_floor || time_us > now_us)
        tb_fail($sformatf("%s: record stamped %0d us, outside %0d to %0d", what, time_us,
                          audit_floor, now_us));
      axil.write_reg(REG_LOG_POP, 0);
    endtask

    task automatic audit_status(output int held, output int dropped);
      int data;
      axil.read(REG_LOG_STATUS, data);
      held = data & 'h1FF;
      dropped = (data >> 16) & 'hFFFF;
    endtask

    task automatic live_epoch(output int epoch);
      int data;
      axil.read(REG_COMMIT_STATUS, data);
      epoch = (data >> 2) & 1;
    endtask

    // Pops every record until the log reads empty, which tells the model that every record
    // surely written by then was read or dropped
    task automatic audit_collect(ref audit_record_t records[$], input string what = "audit record");
      int held;
      int dropped;
      int time_us;
      audit_record_t seen;
      forever begin
        axil.read(REG_TIME_US, time_us);
        audit_status(held, dropped);
        if (held == 0) break;
        audit_take(what, seen);
        records.push_back(seen);
      end
      audit_floor = time_us;
    endtask

    // Empties the log, which holds the records of bring-up
    task automatic audit_flush();
      audit_record_t records[$];
      audit_floor = 0;
      audit_collect(records);
    endtask

    // Malformed one-DW writes, one per cycle and port
    function automatic ipn_tlp audit_malformed(int port);
      ipn_tlp tlp = window_write(port, 4, 1);
      tlp.extra_dws = 1;
      return tlp;
    endfunction

    // Both ports send malformed TLPs every cycle for longer than the log holds (DR10)
    task automatic test_dr10();
      ipn_tlp sent[2][$];
      int kept[2];
      int held;
      int dropped;
      int total;
      bring_up(layout);
      axil.write_reg(REG_CONTAIN_MASK, 0);
      audit_flush();
      for (int i = 0; i < 300; i++)
        for (int p = 0; p < 2; p++) sent[p].push_back(audit_malformed(p));
      @(negedge mgmt.clk);
      for (int i = 0; i < 300; i++)
        for (int p = 0; p < 2; p++) send(p, sent[p][i]);
      wait_all_idle();
      cycles(100);
      total = sent[0].size() + sent[1].size();
      audit_status(held, dropped);
      if (held != 256 || dropped != total - 256)
        tb_fail($sformatf("after %0d TLPs the log holds %0d with %0d drops, not %0d and %0d",
                          total, held, dropped, 256, total - 256));

      // The oldest records of each port, in arrival order, as the model has them
      kept = '{0, 0};
      for (int i = 0; i < held; i++) begin
        audit_record_t seen;
        audit_take($sformatf("record %0d", i), seen);
        kept[seen.word[4][9]]++;
      end
      if (kept[0] < 100 || kept[1] < 100)
        tb_fail($sformatf("log kept %0d records of port H and %0d of port S", kept[0], kept[1]));
      audit_status(held, dropped);
      if (held != 0 || dropped != total - 256)
        tb_fail($sformatf("after popping LOG_STATUS holds %0d with %0d drops", held, dropped));
      fork
        posted_stream(0, 60);
        posted_stream(1, 60);
      join
      min_tx = 100;
      min_reads = 256 * 8;
    endtask

    // Pops of an empty log, then the log read and popped while both ports fill it
    task automatic test_audit_pop();
      audit_record_t records[$];
      int held;
      int dropped;
      int time_us;
      int popped;
      audit_record_t seen;
      bring_up(layout);
      axil.write_reg(REG_CONTAIN_MASK, 0);
      audit_flush();
      for (int i = 0; i < 4; i++) begin
        axil.write_reg(REG_LOG_POP, $urandom());
        audit_status(held, dropped);
        if (held != 0 || dropped != 0) tb_fail($sformatf("empty log popped: %0d held", held));
        audit_read(seen, time_us);
        foreach (seen.word[w])
          if (seen.word[w] != 0) tb_fail($sformatf("LOG_DATA%0d of an empty log reads nonzero", w));
        if (time_us != 0) tb_fail("LOG_DATA5 of an empty log reads nonzero");
      end

      // One record after the empty pops
      send(0, audit_malformed(0));
      wait_all_idle();
      cycles(60);
      audit_status(held, dropped);
      if (held != 1) tb_fail($sformatf("one record expected, %0d held", held));
      audit_collect(records);

      // Reader and writers at once: every record is read once, in order per port, or counted
      popped = 0;
      fork
        for (int i = 0; i < 400; i++) begin
          for (int p = 0; p < 2; p++) send(p, audit_malformed(p));
          if (i % 100 == 99) cycles(30);
        end
        begin
          cycles(5);
          for (int k = 0; k < 400; k++) begin
            audit_status(held, dropped);
            if (held == 0) begin
              cycles(3);
              continue;
            end
            audit_take("record read under traffic", seen);
            popped++;
          end
        end
      join
      wait_all_idle();
      cycles(60);
      records.delete();
      audit_collect(records);
      popped += records.size();
      audit_status(held, dropped);
      if (popped + dropped != 800)
        tb_fail($sformatf("%0d records popped and %0d dropped of 800", popped, dropped));
      min_tx = 0;
      min_reads = 100;
    endtask

    // Sends one TLP into an empty log and reads the log empty again, so the model sees exactly
    // the records the TLP writes
    task automatic audit_one(string what, int port, ipn_tlp tlp);
      audit_record_t records[$];
      send(port, tlp);
      wait_all_idle();
      cycles(80);
      audit_collect(records, $sformatf("%s on port %s", what, port_name(port)));
    endtask

    // Every error type's request and record from each port
    task automatic test_audit_errors();
      ipn_tlp tlp;
      bring_up(layout);
      axil.write_reg(REG_CONTAIN_MASK, 0);
      audit_flush();
      for (int round = 0; round < 2; round++)
        for (int p = 0; p < 2; p++) begin
          bit [63:0] addr = bar2_base[p] + window_offset(p);
          bit [63:0] beyond = bar2_base[p] + (64'd1 << win_exp[p]) + 64'h40;
          addr[11:0] = 12'h200;
          audit_one("malformed write", p, audit_malformed(p));
          tlp = window_read(p);
          tlp.extra_dws = 1;
          audit_one("malformed read", p, tlp);
          tlp = window_write(p);
          tlp.ep = 1;
          audit_one("poisoned write", p, tlp);
          tlp = window_write(p);
          tlp.poison_sideband = 1;
          audit_one("write poisoned by the sideband", p, tlp);
          tlp = request(p, mem_fmt(addr, 1), TYPE_FETCH_ADD, addr, 1, 4'hF, 4'h0);
          tlp.ep = 1;
          audit_one("poisoned AtomicOp", p, tlp);
          audit_one("IO read", p, request(p, FMT_3DW, TYPE_IO, 64'h1000, 1, 4'hF, 4'h0));
          audit_one("configuration write", p,
                    request(p, FMT_3DW_DATA, TYPE_CFG0, 64'h0100_0040, 1, 4'hF, 4'h0));
          tlp = request(p, FMT_4DW, TYPE_MSG_LOCAL, 64'h0, 0, 4'h0, 4'h0);
          tlp.msg_code = 8'h14;
          audit_one("message", p, tlp);
          tlp = request(p, FMT_4DW_DATA, TYPE_MSG_ROUTED, addr, 2, 4'h0, 4'h0);
          tlp.msg_code = 8'h7F;
          audit_one("Vendor Defined Type 1", p, tlp);
          tlp = window_write(p);
          tlp.at = 2'b01;
          audit_one("write with AT set", p, tlp);
          audit_one("BAR0 read of 3 DWs", p, bar0_read(p, 'h10, 3));
          tlp = mem_write(p, bar0_base[p] + 64'h14, 2, 4'hF, 4'hF);
          audit_one("BAR0 write at an odd DW", p, tlp);
          audit_one("read beyond the window", p, mem_read(p, beyond, 1, 4'hF, 4'h0));
          audit_one("write beyond the window", p, mem_write(p, beyond, 2, 4'hF, 4'h3));
          audit_one("unexpected completion", p,
                    memory[p].completion(16'h0123, 8'(round), 0, 8, 0, 64'h1000, 2, 3'h0, 3'h0));

          // Destination without Bus Master Enable
          cfg_bme[1 - p] = 0;
          drive_cfg(1 - p);
          cycles(20);
          audit_one("write toward a port without Bus Master Enable", p, window_write(p));
          audit_one("read toward a port without Bus Master Enable", p, window_read(p));
          cfg_bme[1 - p] = 1;
          drive_cfg(1 - p);
          cycles(20);

          // Containment entered by a malformed TLP, then requests refused by rule 7
          begin
            axil.write_reg(REG_CONTAIN_MASK, 1 << 18);
            audit_one("malformed TLP that enters containment", p, audit_malformed(p));
            audit_one("read in containment", p, window_read(p));
            audit_one("write in containment", p, window_write(p));
            audit_one("BAR0 read in containment", p, bar0_read(p, 'hC, 1));
            leave_containment();
            axil.write_reg(REG_CONTAIN_MASK, 0);
            cycles(20);
          end
        end
      min_err = 2 * 2 * 15;
      min_tx = 2 * 2 * 6;
    endtask

    // Containment entered by each enabled cause with writes queued and reads live both ways,
    // requests refused while in it, and left under traffic
    task automatic test_contain_causes();
      ipn_tlp cause;
      audit_record_t records[$];
      int types[4] = '{18, 20, 12, 16};
      bring_up(layout);
      audit_flush();
      for (int round = 0; round < 8; round++) begin
        int p = round % 2;
        int err_type = types[round / 2];
        axil.write_reg(REG_CONTAIN_MASK, 1 << err_type);
        audit_collect(records);
        for (int q = 0; q < 2; q++) begin
          sink[q].withhold[CLASS_P] = 1;
          memory[q].delay_min = 300;
          memory[q].delay_max = 600;
        end
        fork
          posted_stream(0, 20);
          posted_stream(1, 20);
          for (int i = 0; i < 8; i++) random_read(0, 256, 64);
          for (int i = 0; i < 8; i++) random_read(1, 256, 64);
        join
        wait_all_idle();
        cycles(100);
        case (err_type)
          18: cause = audit_malformed(p);
          20: cause = mem_read(p, bar2_base[p] + (64'd1 << win_exp[p]), 1, 4'hF, 4'h0);
          12: begin
            cause = window_write(p);
            cause.ep = 1;
          end
          default: cause = memory[p].completion(16'h0456, 8'(round), 0, 8, 0, 64'h1000, 2, 3'h0,
                                                3'h0);
        endcase
        send(p, cause);
        wait_all_idle();
        cycles(40);
        for (int i = 0; i < 6; i++)
          for (int q = 0; q < 2; q++) begin
            send(q, window_write(q));
            send(q, window_read(q));
            send(q, bar0_read(q, 'hC, 1));
          end
        wait_all_idle();
        cycles(100);
        for (int q = 0; q < 2; q++) begin
          sink[q].withhold[CLASS_P] = 0;
          memory[q].delay_min = 4;
          memory[q].delay_max = 40;
        end
        wait_all_idle();
        wait_reads(20000);
        cycles(200);
        audit_collect(records, $sformatf("containment by type %0d from port %s", err_type,
                                         port_name(p)));
        fork
          posted_stream(0, 30);
          posted_stream(1, 30);
          begin
            cycles(10);
            leave_containment();
          end
        join
        wait_all_idle();
        wait_reads(20000);
        cycles(100);
        axil.write_reg(REG_CONTAIN_MASK, 0);
      end
      min_tx = 8 * 60;
      min_err = 8;
    endtask

    // One reset while both ports fill the log, and an access in the first cycle after it. A port
    // reset keeps the log, and the model knows which records the reset may lose and how many
    // writes its discard records stand for.
    task automatic test_audit_reset(int which);
      bring_up(layout);
      axil.write_reg(REG_CONTAIN_MASK, 0);
      audit_flush();
      for (int round = 0; round < 3; round++) begin
        ipn_tlp sent[2][$];
        audit_record_t records[$];
        int held;
        int dropped;
        int port = which == 2 ? 0 : which;
        int other = 1 - port;
        for (int i = 0; i < 100; i++)
          for (int p = 0; p < 2; p++) sent[p].push_back(audit_malformed(p));
        sink[port].withhold[CLASS_P] = 1;
        posted_stream(other, 40, 64);
        wait_all_idle();
        cycles(20);
        fork
          for (int i = 0; i < 100; i++)
            for (int p = 0; p < 2; p++) send(p, sent[p][i]);
          begin
            cycles($urandom_range(90, 30));
            @(negedge mgmt.clk);
            if (which == 2) mgmt.rst_n <= 1'b0;
            else vif[port].rst_n <= 1'b0;
            cycles($urandom_range(20, 1));
            rx[port].pending.delete();
            if (which == 2) rx[other].pending.delete();
            if (which == 2) begin
              mgmt.rst_n <= 1'b1;
            end else begin
              send(port, bar0_read(port, 'hC, 1));
              vif[port].rst_n <= 1'b1;
            end
          end
        join
        sink[port].withhold[CLASS_P] = 0;
        audit_status(held, dropped);
        if (which == 2) begin
          // Everything is gone, the windows included
          if (held != 0 || dropped != 0)
            tb_fail($sformatf("after the global reset the log holds %0d with %0d drops", held,
                              dropped));
          wait_all_idle();
          cycles(50);
          bring_up(layout);
          axil.write_reg(REG_CONTAIN_MASK, 0);
          audit_flush();
          continue;
        end
        wait_all_idle();
        cycles(200);
        audit_collect(records, $sformatf("round %0d of the reset of port %s", round,
                                         port_name(port)));
      end
      min_tx = 20;
    endtask

    // One-way mode

    localparam int REG_PACER_CREDITS = 'h0028;
    localparam int REG_PACER_INTERVAL = 'h002C;
    localparam int BAR0_DROP_COUNT = 'h000C;
    localparam int CNT_RX_TLP = 0;
    localparam int CNT_FWD_POSTED = 1;
    localparam int CNT_OVERFLOW = 10;
    localparam int CNT_OVERFLOW_DROP = 11;
    localparam int CNT_ERR_SENT = 14;

    task automatic set_mode(bit on, int from);
      axil.write_reg(REG_MODE, int'({from == PORT_SECURE, on}));
      commit_expect(0);
    endtask

    task automatic set_pacer(int headers, int data, int interval);
      axil.write_reg(REG_PACER_CREDITS, (headers & 'hFF) | ((data & 'hFFF) << 12));
      axil.write_reg(REG_PACER_INTERVAL, interval);
    endtask

    // A sender stuck for want of credits is a failure, and its waiting TLPs are given up so
    // that the test goes on to its other checks
    task automatic wait_idle_for(int port, int limit, string what);
      int waited = 0;
      while (!rx[port].idle() && waited < limit) begin
        @(negedge mgmt.clk);
        waited++;
      end
      if (!rx[port].idle()) begin
        gave_up[port] = 1;
        tb_fail($sformatf("%s: %0d TLPs of %s still wait for credits after %0d cycles", what,
                          rx[port].pending.size(), port_name(port), waited));
        rx[port].pending.delete();
        wait_rx_idle(port);
      end
    endtask

    task automatic wait_both_idle(int limit, string what);
      for (int p = 0; p < 2; p++) wait_idle_for(p, limit, what);
    endtask

    task automatic read_counter(int port, int index, output int value);
      axil.read(REG_COUNTERS + 'h80 * port + 4 * index, value);
    endtask

    // Credits the partner holds by its own count of what it consumed and was released
    function automatic int credits_held(int port, bit data);
      if (data) return (rx[port].limit_pd - rx[port].consumed_pd) & 'hFFFF;
      return (rx[port].limit_ph - rx[port].consumed_ph) & 'hFFF;
    endfunction

    function automatic bit credits_home(int port);
      return credits_held(port, 0) == int'(vif[port].init_ph) &&
          credits_held(port, 1) == int'(vif[port].init_pd);
    endfunction

    task automatic wait_credits_home(int port, int limit, string what);
      int waited = 0;
      while (!(rx[port].idle() && credits_home(port)) && waited < limit) begin
        @(negedge mgmt.clk);
        waited++;
      end
      if (!credits_home(port))
        tb_fail($sformatf("%s: %s holds %0d PH and %0d PD credits after %0d cycles, expected %0d and %0d",
                          what, port_name(port), credits_held(port, 0), credits_held(port, 1),
                          waited, vif[port].init_ph, vif[port].init_pd));
    endtask

    // Once the bridge has drained, the model takes every write that never left as dropped, and
    // the receiver's DB_STATUS shows which rings landed, so that the drop counters read next are
    // exact
    task automatic settle_drops(int receiver, output int dropped);
      drain();
      send(receiver, bar0_read(receiver, BAR0_DB_STATUS, 1));
      wait_both_idle(40000, test_name);
      cycles(100);
      ipn_model_settle(tb_cycle);
      cycles(60);
      read_counter(receiver, CNT_OVERFLOW_DROP, dropped);
      send(receiver, bar0_read(receiver, BAR0_DROP_COUNT, 1));
      send(1 - receiver, bar0_read(1 - receiver, BAR0_DROP_COUNT, 1));
      wait_both_idle(40000, test_name);
      cycles(100);
    endtask

    // Multi-piece reads both ways whose first piece is answered UR at once while the other
    // pieces are answered late. The entry into one-way mode must wait until every orphan has
    // retired, and nothing from the receiver reaches the sender afterwards.
    task automatic test_oneway_entry_orphan();
      watchdog_cycles = 300000;
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        set_mrrs(p, 0);
        memory[p].ur_align = 2048;
        memory[p].ur_delay = 10;
        memory[p].delay_min = 600;
        memory[p].delay_max = 1800;
      end
      for (int round = 0; round < 4; round++) begin
        int x = round % 2 == 0 ? sender : 1 - sender;
        int y = 1 - x;
        longint failed[2];
        for (int p = 0; p < 2; p++) failed[p] = monitor.ports[p].reader_failed;
        for (int i = 0; i < 3; i++)
          for (int p = 0; p < 2; p++) read(p, 64'h40000 + 64'(2048 * (4 * round + i)), 512, 4'hF, 4'hF, 8);
        cycles(200);
        fork
          set_mode(1, x);
          posted_stream(y, 40);
        join
        for (int p = 0; p < 2; p++)
          if (memory[p].replies.size() != 0 || memory[p].outstanding.size() != 0)
            tb_fail($sformatf("entry finished with %0d completions still owed by the memory behind %s",
                              memory[p].replies.size() + memory[p].outstanding.size(), port_name(p)));
        posted_stream(y, 40);
        posted_stream(x, 40);
        for (int i = 0; i < 4; i++) send(y, window_read(y));
        wait_both_idle(40000, test_name);
        wait_reads(20000);
        for (int p = 0; p < 2; p++)
          if (monitor.ports[p].reader_failed - failed[p] != 3)
            tb_fail($sformatf("%s requester got %0d failed reads in round %0d, expected 3 UR",
                              port_name(p), monitor.ports[p].reader_failed - failed[p], round));
        set_mode(0, x);
        wait_credits_home(x, 20000, "after one-way mode");
      end
      min_tx = 4 * 80;
    endtask

    // The mode switched on with reads outstanding from both sides. The memories hold their
    // answers past the COMMIT write, and every read must end with its data before the flip.
    task automatic test_oneway_reads_outstanding();
      watchdog_cycles = 300000;
      bring_up(layout);
      for (int p = 0; p < 2; p++) set_mrrs(p, $urandom_range(2));
      for (int round = 0; round < 4; round++) begin
        int x = round % 2 == 0 ? sender : 1 - sender;
        int y = 1 - x;
        longint failed[2];
        longint released_at;
        longint live_at;
        for (int p = 0; p < 2; p++) begin
          failed[p] = monitor.ports[p].reader_failed;
          memory[p].hold = 1;
        end
        for (int i = 0; i < 24; i++)
          for (int p = 0; p < 2; p++) begin
            random_read(p, 96, 64);
            if (i % 6 == 0) send(p, window_write(p));
          end
        wait_both_idle(40000, test_name);
        cycles(300);
        fork
          begin
            set_mode(1, x);
            live_at = tb_cycle;
          end
          begin
            cycles(900);
            for (int p = 0; p < 2; p++) memory[p].hold = 0;
            released_at = tb_cycle;
          end
        join
        if (live_at <= released_at)
          tb_fail($sformatf("one-way entry finished in cycle %0d, before the memories answered in %0d",
                            live_at, released_at));
        for (int p = 0; p < 2; p++) begin
          if (reads_open(p) != 0)
            tb_fail($sformatf("%s requester still waits for %0d reads after the flip", port_name(p),
                              reads_open(p)));
          if (monitor.ports[p].reader_failed != failed[p])
            tb_fail($sformatf("%s requester got %0d failed reads at entry, expected none",
                              port_name(p), monitor.ports[p].reader_failed - failed[p]));
        end
        for (int i = 0; i < 8; i++)
          for (int p = 0; p < 2; p++) random_read(p, 32, 64);
        wait_both_idle(40000, test_name);
        wait_reads(20000);
        set_mode(0, x);
      end
      min_tx = 4 * 2 * 24;
    endtask

    // The receiver's partner credits withheld while the sender writes beyond the room, writes
    // and reads its own BAR0 registers, reads its window and sends malformed and unsupported
    // TLPs: its register writes take effect, its errors are reported, drops count on Y only
    task automatic test_oneway_withheld();
      int x = sender;
      int y = 1 - sender;
      int dropped;
      int value;
      longint errors_before;
      int errors_due = 0;
      ipn_tlp tlp;
      watchdog_cycles = 300000;
      bring_up(layout);
      axil.write_reg(REG_CONTAIN_MASK, 0);
      msix_program(x);
      msix_config(x, 1, 0, 1);
      wait_both_idle(40000, test_name);
      set_pacer(16, 256, 8);
      set_mode(1, x);
      for (int c = 0; c < 3; c++) sink[y].withhold[c] = 1;
      cycles(50);
      errors_before = monitor.ports[x].err_reqs;
      for (int i = 0; i < 320; i++) begin
        send(x, window_write(x, 256));
        case (i % 16)
          1: send(x, bar0_write(x, BAR0_SCRATCH + 4 * (i % 16), 32'h5C00_0000 + 32'(i)));
          2: send(x, bar0_read(x, BAR0_SCRATCH + 4 * ((i - 1) % 16), 1));
          3: begin
            send(x, window_read(x));
            errors_due++;
          end
          4: send(x, bar0_write(x, BAR0_DB_MASK, $urandom()));
          5: send(x, bar0_read(x, BAR0_DB_STATUS, 2));
          6: send(x, bar0_write(x, BAR0_MSIX_TABLE + 16 * (i % 32) + 8, $urandom()));
          7: send(x, bar0_read(x, BAR0_MSIX_TABLE + 16 * ((i - 1) % 32) + 8, 1));
          8: begin
            tlp = window_write(x, 64, 4);
            tlp.extra_dws = 1;
            send(x, tlp);
            errors_due++;
          end
          9: begin
            send(x, request(x, FMT_3DW, TYPE_CFG0, 64'h0, 1, 4'hF, 4'h0));
            errors_due++;
          end
          10: begin
            send(x, mem_write(x, 64'h0000_0000_1000_0000, 2, 4'hF, 4'hF));
            errors_due++;
          end
          11: begin
            tlp = window_write(x, 64);
            tlp.ep = 1;
            send(x, tlp);
            errors_due++;
          end
          12: send(x, bar0_read(x, BAR0_MSIX_PBA, 2));
          default: ;
        endcase
      end
      gave_up[x] = 0;
      wait_idle_for(x, 40000, test_name);
      cycles(400);
      if (!gave_up[x] && monitor.ports[x].err_reqs - errors_before != errors_due)
        tb_fail($sformatf("%0d error requests on %s with the receiver withheld, expected %0d",
                          monitor.ports[x].err_reqs - errors_before, port_name(x), errors_due));
      for (int k = 0; k < 16; k++) send(x, bar0_read(x, BAR0_SCRATCH + 4 * k, 1));
      send(x, bar0_read(x, BAR0_DB_STATUS, 2));
      send(x, bar0_read(x, BAR0_MSIX_PBA, 2));
      wait_idle_for(x, 40000, test_name);
      cycles(300);
      settle_drops(y, dropped);
      if (dropped == 0) tb_fail("no write of the sender was dropped while the receiver withheld");
      read_counter(x, CNT_OVERFLOW_DROP, value);
      if (value != 0) tb_fail($sformatf("sender counts %0d overflow drops", value));
      read_counter(x, CNT_OVERFLOW, value);
      if (value != 0) tb_fail($sformatf("sender counts %0d receiver overflows", value));
      set_mode(0, x);
      wait_credits_home(x, 20000, "after one-way mode");
      min_tx = 320 / 16 * 6;
      min_err = errors_due;
    endtask

    // Leaving the mode with a slow receiver after the sender spent none, some or all of the
    // credits the pacer gave it, and after a burst that drained before the pacer released
    // anything. After the flip the sender spends all it holds at once: no overflow, no drop,
    // and every credit comes home.
    task automatic test_oneway_exit();
      int status;
      watchdog_cycles = 500000;
      bring_up(layout);
      for (int round = 0; round < 8; round++) begin
        int x = round < 4 ? sender : 1 - sender;
        int y = 1 - x;
        int spend = round % 4;
        int drops_before;
        int drops_after;
        int value;
        int held;
        set_pacer(4, 64, spend == 0 ? 30000 : 96);
        set_mode(1, x);
        if (spend != 0) sink[y].withhold[CLASS_P] = 1;
        for (int i = 0; i < 64; i++) send(x, window_write(x, 64));
        wait_idle_for(x, 40000, test_name);
        cycles(spend == 0 ? 1500 : 1200);
        held = credits_held(x, 0);
        if (spend == 0 && held != 0)
          tb_fail($sformatf("pacer released %0d headers before its first interval ended", held));
        if (spend == 2) for (int i = 0; i < held / 2; i++) send(x, window_write(x, 64));
        if (spend == 3) for (int i = 0; i < held + 16; i++) send(x, window_write(x, 64));
        cycles(60);
        sink[y].slow_divider = 8;
        axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b0}));
        fork
          commit(status);
          begin
            cycles(700);
            sink[y].withhold[CLASS_P] = 0;
          end
        join
        if (status[1]) tb_fail("commit leaving one-way mode refused");
        cycles(100);
        read_counter(y, CNT_OVERFLOW_DROP, drops_before);
        for (int i = 0; i < 90; i++) send(x, window_write(x, 256));
        wait_idle_for(x, 40000, test_name);
        sink[y].slow_divider = 1;
        wait_credits_home(x, 30000, $sformatf("exit case %0d", spend));
        cycles(300);
        ipn_model_settle(tb_cycle);
        cycles(60);
        read_counter(y, CNT_OVERFLOW_DROP, drops_after);
        if (drops_after != drops_before)
          tb_fail($sformatf("exit case %0d: %0d writes dropped after the flip out of one-way mode",
                            spend, drops_after - drops_before));
        read_counter(x, CNT_OVERFLOW, value);
        if (value != 0) tb_fail($sformatf("exit case %0d: %0d receiver overflows", spend, value));
      end
      min_tx = 8 * 100;
    endtask

    // The receiver writes every scratchpad and rings every doorbell bit, also with writes that
    // only partly cover them: the sender's scratchpads, DB_STATUS and MSI-X show nothing of it
    task automatic test_oneway_dr3();
      for (int round = 0; round < 2; round++) begin
        int x = round == 0 ? sender : 1 - sender;
        int y = 1 - x;
        ipn_tlp tlp;
        if (round == 0) doorbell_bring_up();
        for (int k = 0; k < 16; k++)
          send(x, bar0_write(x, BAR0_SCRATCH + 4 * k, 32'h5C00_0000 + 32'(16 * round + k)));
        wait_both_idle(40000, test_name);
        cycles(100);
        fork
          set_mode(1, x);
          for (int n = 0; n < 8; n++) send(y, bar0_write(y, BAR0_DB_RING, 32'h1 << n));
        join
        wait_both_idle(40000, test_name);
        cycles(400);
        monitor.ports[x].log_tx = 1;
        monitor.ports[x].tx_log_header.delete();
        monitor.ports[x].tx_log_start.delete();
        for (int k = 0; k < 16; k++) send(y, bar0_write(y, BAR0_SCRATCH + 4 * k, 32'hBAD0_0000 + 32'(k)));
        for (int n = 0; n < 32; n++) begin
          send(y, bar0_write(y, BAR0_DB_RING, 32'h1 << n));
          if (n % 8 == 0) send(y, window_write(y));
        end
        send(y, bar0_write2(y, BAR0_DB_RING, 32'hFFFF_FFFF, 32'h0));
        tlp = mem_write(y, bar0_base[y] + 64'(BAR0_SCRATCH - 4), 2, 4'hF, 4'hF);
        send(y, tlp);
        tlp = mem_write(y, bar0_base[y] + 64'(BAR0_DB_MASK), 2, 4'hF, 4'hF);
        tlp.payload[1] = 32'hFFFF_FFFF;
        send(y, tlp);
        send(y, mem_write(y, bar0_base[y] + 64'(BAR0_SCRATCH), 16, 4'hF, 4'hF));
        send(y, bar0_write(y, BAR0_DB_MASK, 32'h0));
        send(y, bar0_write(y, BAR0_DB_STATUS, 32'hFFFF_FFFF));
        wait_both_idle(40000, test_name);
        cycles(500);
        for (int k = 0; k < 16; k++) begin
          send(x, bar0_read(x, BAR0_SCRATCH + 4 * k, 1));
          send(y, bar0_read(y, BAR0_SCRATCH + 4 * k, 1));
        end
        doorbell_reads(x);
        doorbell_reads(y);
        wait_both_idle(40000, test_name);
        cycles(300);
        monitor.ports[x].log_tx = 0;
        foreach (monitor.ports[x].tx_log_header[i]) begin
          bit [31:0] dw0 = monitor.ports[x].tx_log_header[i][31:0];
          if (dw0[30] && dw0[28:24] == 5'b00000)
            tb_fail($sformatf("%s sent a write in cycle %0d while it was the one-way sender",
                              port_name(x), monitor.ports[x].tx_log_start[i]));
        end
        set_mode(0, x);
        cycles(300);
        doorbell_reads(x);
        wait_both_idle(40000, test_name);
        cycles(200);
      end
      min_tx = 2 * 40;
    endtask

    // The receiver's credits withheld and its TX stalled while the sender's reads are answered:
    // the sender's completions and error requests come exactly as with an idle receiver
    task automatic dr5_burst(int x, ipn_tlp burst[$], output longint starts[$],
                             output bit [95:0] headers[$], output longint errors[$]);
      longint base;
      wait_idle_for(x, 40000, test_name);
      wait_credits_home(x, 20000, "before a burst");
      cycles(300);
      monitor.ports[x].tx_log_start.delete();
      monitor.ports[x].tx_log_header.delete();
      monitor.ports[x].err_log.delete();
      monitor.ports[x].log_tx = 1;
      @(negedge mgmt.clk);
      base = tb_cycle;
      foreach (burst[i]) send(x, burst[i]);
      wait_idle_for(x, 40000, test_name);
      cycles(600);
      monitor.ports[x].log_tx = 0;
      starts.delete();
      errors.delete();
      foreach (monitor.ports[x].tx_log_start[i]) starts.push_back(monitor.ports[x].tx_log_start[i] - base);
      headers = monitor.ports[x].tx_log_header;
      foreach (monitor.ports[x].err_log[i]) errors.push_back(monitor.ports[x].err_log[i] - base);
    endtask

    task automatic test_oneway_dr5();
      bring_up(layout);
      for (int round = 0; round < 2; round++) begin
        int x = round == 0 ? sender : 1 - sender;
        int y = 1 - x;
        ipn_tlp burst[$];
        longint starts[2][$];
        bit [95:0] headers[2][$];
        longint errors[2][$];
        set_mode(1, x);
        rx[x].paced = 0;
        for (int i = 0; i < 32; i++)
          case (i % 4)
            0, 1: burst.push_back(window_read(x));
            2: burst.push_back(bar0_read(x, quiet_bar0_offset(), i < 16 ? 1 : 2));
            default: burst.push_back(window_write(x, 64));
          endcase
        for (int phase = 0; phase < 2; phase++) begin
          if (phase == 1) begin
            for (int c = 0; c < 3; c++) sink[y].withhold[c] = 1;
            sink[y].ready_percent = 0;
            for (int i = 0; i < 60; i++) begin
              send(y, window_write(y));
              if (i % 3 == 0) send(y, window_read(y));
              if (i % 5 == 0) send(y, bar0_read(y, quiet_bar0_offset(), 1));
            end
          end
          dr5_burst(x, burst, starts[phase], headers[phase], errors[phase]);
          foreach (starts[phase][i])
            if (starts[phase][i] > 500)
              tb_fail($sformatf("%s completion %0d left %0d cycles after the burst", port_name(x), i,
                                starts[phase][i]));
        end
        if (starts[0].size() != 24)
          tb_fail($sformatf("%0d completions on %s for 24 requests", starts[0].size(), port_name(x)));
        if (starts[0] != starts[1] || headers[0] != headers[1] || errors[0] != errors[1]) begin
          tb_fail($sformatf("%s output differs with the receiver stalled: %0d and %0d TLPs, %0d and %0d error requests",
                            port_name(x), starts[0].size(), starts[1].size(), errors[0].size(),
                            errors[1].size()));
          foreach (starts[0][i])
            if (i < starts[1].size() && (starts[0][i] != starts[1][i] || headers[0][i] != headers[1][i]))
              $display("  TLP %0d: cycle %0d header %h, then cycle %0d header %h", i, starts[0][i],
                       headers[0][i], starts[1][i], headers[1][i]);
        end
        for (int c = 0; c < 3; c++) sink[y].withhold[c] = 0;
        sink[y].ready_percent = 100;
        rx[x].paced = 1;
        wait_both_idle(40000, test_name);
        set_mode(0, x);
        wait_credits_home(x, 20000, "after one-way mode");
      end
      min_tx = 2 * 2 * 24;
      min_err = 2 * 2 * 16;
    endtask

    // Pacer rate against PACER_CREDITS and PACER_INTERVAL, interval 0 and 1 included: a burst
    // beyond the sender's credits, then an idle sender whose owed credits must come home at the
    // programmed rate. The cap changes once while the pacer runs.
    task automatic test_oneway_pacer();
      int headers[7] = '{4, 1, 2, 8, 16, 3, 5};
      int data[7] = '{64, 16, 8, 128, 4, 48, 80};
      int interval[7] = '{256, 0, 1, 64, 7, 100, 33};
      watchdog_cycles = 500000;
      bring_up(layout);
      for (int round = 0; round < 7; round++) begin
        int x = round % 2 == 0 ? sender : 1 - sender;
        int y = 1 - x;
        int period = interval[round] == 0 ? 1 : interval[round];
        int cap_h = headers[round];
        int cap_d = data[round];
        int ticks;
        longint releases_before;
        set_pacer(headers[round], data[round], interval[round]);
        set_mode(1, x);
        releases_before = monitor.ports[x].release_cycles;
        for (int i = 0; i < 90; i++) begin
          send(x, window_write(x));
          if (i % 9 == 0) send(x, window_read(x));
          if (i % 11 == 0) send(x, bar0_read(x, quiet_bar0_offset(), 1));
          if (i % 5 == 0) send(y, window_write(y));
        end
        if (round == 3) begin
          cycles(300);
          cap_h = 2;
          cap_d = 24;
          axil.write_reg(REG_PACER_CREDITS, cap_h | (cap_d << 12));
        end
        wait_idle_for(x, 40000, test_name);
        ticks = (64 + cap_h - 1) / cap_h;
        if ((1024 + cap_d - 1) / cap_d > ticks) ticks = (1024 + cap_d - 1) / cap_d;
        wait_credits_home(x, (ticks + 4) * period + 1000,
                          $sformatf("pacer %0d headers and %0d data every %0d cycles", cap_h, cap_d,
                                    interval[round]));
        if (monitor.ports[x].release_cycles == releases_before)
          tb_fail($sformatf("no posted credits released to %s in one-way mode", port_name(x)));
        set_mode(0, x);
      end
      min_tx = 7 * 80;
    endtask

    // Overflow drops of the sender's writes and rings count on the receiver only: OVERFLOW_DROP,
    // DROP_COUNT and IRQ_STATUS bit 5, while the sender's counters and error requests do not move.
    // Each ring sets its own bit, so the receiver's DB_STATUS tells which rings were dropped.
    task automatic test_oneway_overflow();
      bring_up(layout);
      for (int round = 0; round < 2; round++) begin
        int x = round == 0 ? sender : 1 - sender;
        int y = 1 - x;
        int first[COUNTER_COUNT];
        int last[COUNTER_COUNT];
        int drops_before;
        int dropped;
        int irq;
        longint errors_before;
        longint sent;
        set_pacer(32, 512, 4);
        set_mode(1, x);
        wait_credits_home(x, 20000, "first the overflow");
        for (int i = 0; i < COUNTER_COUNT; i++) read_counter(x, i, first[i]);
        read_counter(y, CNT_OVERFLOW_DROP, drops_before);
        axil.write_reg(REG_IRQ_STATUS, 1 << 5);
        axil.read(REG_IRQ_STATUS, irq);
        if (irq[5]) tb_fail("IRQ_STATUS bit 5 set before any overflow drop");
        errors_before = monitor.ports[x].err_reqs;
        sink[y].withhold[CLASS_P] = 1;
        sent = rx[x].sent_tlps;
        for (int i = 0; i < 240; i++) begin
          send(x, window_write(x, 256));
          if (i % 15 == 7) send(x, bar0_write(x, BAR0_DB_RING, 32'h1 << (16 * round + i / 15)));
        end
        wait_idle_for(x, 20000, test_name);
        sent = rx[x].sent_tlps - sent;
        cycles(200);
        axil.read(REG_IRQ_STATUS, irq);
        if (!irq[5]) tb_fail("IRQ_STATUS bit 5 clear after overflow drops");
        settle_drops(y, dropped);
        for (int i = 0; i < COUNTER_COUNT; i++) read_counter(x, i, last[i]);
        if (dropped - drops_before <= 0) tb_fail("no overflow drop with the receiver withheld");
        if (last[CNT_FWD_POSTED] - first[CNT_FWD_POSTED] + dropped - drops_before > sent ||
            last[CNT_FWD_POSTED] - first[CNT_FWD_POSTED] + dropped - drops_before < sent - 16)
          tb_fail($sformatf("%0d writes forwarded and %0d writes or rings dropped of %0d and 16 rings",
                            last[CNT_FWD_POSTED] - first[CNT_FWD_POSTED], dropped - drops_before,
                            sent - 16));
        for (int i = 0; i < COUNTER_COUNT; i++)
          if (i != CNT_RX_TLP && i != CNT_FWD_POSTED && i != CNT_ERR_SENT && last[i] != first[i])
            tb_fail($sformatf("sender counter %0d moved from %0d to %0d", i, first[i], last[i]));
        if (monitor.ports[x].err_reqs != errors_before)
          tb_fail($sformatf("%0d error requests on the sender for overflow drops",
                            monitor.ports[x].err_reqs - errors_before));
        axil.write_reg(REG_IRQ_STATUS, 1 << 5);
        axil.read(REG_IRQ_STATUS, irq);
        set_mode(0, x);
        wait_credits_home(x, 20000, "last one-way mode");
      end
      min_tx = 2 * 40;
    endtask

    // One reset while the mode is live in mid-traffic, and an access in the first cycle after
    // it ends. which is a port, or 2 for the global reset.
    task automatic test_oneway_reset(int which);
      int data;
      int x = sender;
      int y = 1 - sender;
      // With +reset_state the entry commit runs on under the traffic, and the reset meets it
      bit in_commit = $test$plusargs("reset_state");
      watchdog_cycles = 400000;
      bring_up(layout);
      for (int round = 0; round < 3; round++) begin
        int lost[2] = '{0, 0};
        set_pacer(4 + 4 * round, 64 + 64 * round, 64 << round);
        if (in_commit) begin
          axil.write_reg(REG_MODE, int'({x == PORT_SECURE, 1'b1}));
          commit_start();
        end else begin
          set_mode(1, x);
        end
        posted_stream(x, 120);
        posted_stream(y, 80);
        for (int i = 0; i < 12; i++) begin
          send(x, window_read(x));
          send(y, window_read(y));
          send(x, bar0_read(x, quiet_bar0_offset(), 1));
          send(y, bar0_write(y, BAR0_SCRATCH + 4 * (i % 16), $urandom()));
        end
        reset_point(60, 600);
        if (which == 2) mgmt.rst_n <= 1'b0;
        else vif[which].rst_n <= 1'b0;
        if (round == 1) sink[y].ready_percent = 20;
        cycles($urandom_range(30, 2));
        for (int p = 0; p < 2; p++)
          if (which == 2 || which == p) begin
            lost[p] = rx[p].pending.size();
            rx[p].pending.delete();
            send(p, bar0_read(p, BAR0_DROP_COUNT, 1));
            send(p, window_write(p));
          end
        if (which != 2) send(1 - which, window_write(1 - which));
        if (which == 2) begin
          axil.idle();
          mgmt.rst_n <= 1'b1;
          axil.read(REG_ID, data);
          axil.read(REG_COMMIT_STATUS, data);
          forget_reads(0);
          forget_reads(1);
        end else begin
          vif[which].rst_n <= 1'b1;
          forget_reads(which);
        end
        sink[y].ready_percent = 100;
        if (which == 2) begin
          wait_both_idle(40000, test_name);
          set_layout(layout);
          for (int p = 0; p < 2; p++) program_window(p);
          commit_expect(0);
          set_pacer(4, 64, 64);
          set_mode(1, x);
          // The global reset empties the queues of both controllers, while the paced sender
          // still holds most of its stream, so the TLPs it took are made up with writes
          posted_stream(x, lost[x]);
          posted_stream(y, lost[y]);
        end
        posted_stream(x, 60);
        posted_stream(y, 30);
        for (int i = 0; i < 4; i++) send(x, window_read(x));
        wait_both_idle(40000, test_name);
        wait_credits_home(x, 30000, $sformatf("after the reset of round %0d", round));
        set_mode(0, x);
        posted_stream(x, 20);
        posted_stream(y, 20);
        // A port reset empties its own controller's queue as well. The TLPs it took are made
        // up here, with the mode off, so that no later reset meets them.
        if (which != 2) for (int p = 0; p < 2; p++) posted_stream(p, lost[p]);
        wait_both_idle(40000, test_name);
        cycles(300);
      end
      min_tx = 3 * 60;
      min_rx = 3 * 300;
    endtask

    // The mode switched on, off and between directions under full traffic both ways
    task automatic test_oneway_toggle();
      int modes[12] = '{1, 3, 0, 3, 1, 0, 1, 3, 1, 0, 3, 0};
      int status;
      watchdog_cycles = 600000;
      traffic_done = 0;
      generators = 2;
      bring_up(layout);
      for (int p = 0; p < 2; p++) begin
        sink[p].ready_percent = $urandom_range(100, 60);
        set_mrrs(p, $urandom_range(2));
      end
      fork
        for (int p = 0; p < 2; p++)
          fork
            automatic int port = p;
            begin
              while (!traffic_done) begin
                case ($urandom_range(9))
                  0: random_read(port, 128, 16);
                  1: send(port, bar0_read(port, quiet_bar0_offset(), 1));
                  2: send(port, window_read(port));
                  default: send(port, window_write(port));
                endcase
                while (rx[port].pending.size() > 8) @(negedge mgmt.clk);
              end
              generators--;
            end
          join_none
        begin
          for (int i = 0; i < 12; i++) begin
            cycles($urandom_range(1500, 300));
            if (i % 4 == 2)
              set_pacer($urandom_range(16, 2), $urandom_range(256, 16), $urandom_range(128, 0));
            axil.write_reg(REG_MODE, modes[i]);
            commit(status);
            if (status[1]) tb_fail("one-way commit refused");
          end
          traffic_done = 1;
        end
      join
      while (generators != 0) @(negedge mgmt.clk);
      wait_both_idle(40000, test_name);
      wait_reads(30000);
      for (int p = 0; p < 2; p++) wait_credits_home(p, 30000, "after the last commit");
      min_tx = 1000;
    endtask
    // 256-byte writes both ways through the lookup-table windows at link pace. Every
    // segment is valid with a target below 4 GB, so the pieces carry 3-DW headers as in
    // the direct-window figure.
    task automatic test_perf_throughput_lut();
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
      fork
        for (int i = 0; i < 10000; i++) begin
          send(0, mem_write(0, lut_address(0, 0, 64'(256 * (i % 4096))), 64, 4'hF, 4'hF));
          if (rx[0].pending.size() > 64) @(negedge mgmt.clk);
        end
        for (int i = 0; i < 10000; i++) begin
          send(1, mem_write(1, lut_address(1, 0, 64'(256 * (i % 4096))), 64, 4'hF, 4'hF));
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

    // A partner on port p that overruns its posted credits while the other side withholds its
    // own, so the posted queue toward it fills and the writes after that are receiver
    // overflows. Returns what was sent.
    task automatic overrun(int p, int count, ref ipn_tlp sent[$]);
      sink[1 - p].withhold[CLASS_P] = 1;
      rx[p].ignore_credits = 1;
      for (int i = 0; i < count; i++) begin
        ipn_tlp tlp = window_write(p, 256, 64);
        sent.push_back(tlp);
        send(p, tlp);
      end
      wait_rx_idle(p);
      rx[p].ignore_credits = 0;
    endtask

    task automatic expect_contained(string what, int err_type);
      int data;
      axil.read(REG_CONTAIN_STATUS, data);
      if (data[0] != 1 || data[12:8] != err_type)
        tb_fail($sformatf("%s: CONTAIN_STATUS reads %08h, expected containment by type %0d", what,
                          data, err_type));
    endtask

    // Completion Timeout and Receiver Overflow records, checked by the model. Reads that nobody
    // answers time out one record per issued piece, in issue order, with the header of the piece.
    // Writes beyond the queue's room each write an overflow record in arrival order, one per
    // overflow that OVERFLOW counts, and the overflow adds one containment entry.
    task automatic test_audit_timeout_overflow();
      audit_record_t records[$];
      bring_up(layout);
      axil.write_reg(REG_CONTAIN_MASK, 0);
      set_timeout(50, 10);
      audit_flush();
      for (int round = 0; round < 2; round++)
        for (int y = 0; y < 2; y++) begin
          int x = 1 - y;
          longint pieces = monitor.ports[y].read_pieces;
          memory[y].silent_percent = 100;
          for (int i = 0; i < 4 + 4 * round; i++) begin
            send(x, window_read(x));
            if (round == 1) send(x, window_write(x));
          end
          wait_all_idle();
          cycles(1500);
          memory[y].silent_percent = 0;
          records.delete();
          audit_collect(records, $sformatf("timeouts on port %s", port_name(y)));
          if (monitor.ports[y].read_pieces == pieces)
            tb_fail($sformatf("no read piece issued on port %s", port_name(y)));
          wait_reads(20000);
        end

      for (int p = 0; p < 2; p++) begin
        ipn_tlp sent[$];
        int recorded = 0;
        int overflows;
        axil.write_reg(REG_COUNTERS + 'h80 * p + 4 * CNT_OVERFLOW, 0);
        overrun(p, 120, sent);
        cycles(200);
        records.delete();
        audit_collect(records, $sformatf("overflow on port %s", port_name(p)));
        read_counter(p, CNT_OVERFLOW, overflows);
        foreach (records[i]) if (records[i].word[4][3:0] == 12) recorded++;
        if (overflows == 0 || recorded != overflows)
          tb_fail($sformatf("overflow on port %s: %0d records for %0d overflows", port_name(p),
                            recorded, overflows));
        expect_contained($sformatf("overflow on port %s", port_name(p)), 17);
        sink[1 - p].withhold[CLASS_P] = 0;
        wait_quiet_from_now(300);
        leave_containment();

        // The port's reset restarts its credits. The release of the overflow's own credits
        // is judged by the oneway_after_overflow tests.
        port_reset(p, 10);
        cycles(50);
        fork
          posted_stream(0, 20);
          posted_stream(1, 20);
        join
        wait_all_idle();
        cycles(200);
        records.delete();
        audit_collect(records);
      end
      min_err = 2 * 4;
      min_tx = 2 * 40;
    endtask

    // Containment entered by Completion Timeout, Completer Abort and Receiver Overflow from each
    // port, with writes and reads through the direct windows before it. In containment every
    // new read gets CA, writes are dropped, BAR0 reads are answered and queued writes drain.
    // The lookup-table windows refuse non-posted traffic, so a read through BAR4 gets a CA
    // by rule 8.
    task automatic test_contain_more_causes();
      int types[3] = '{14, 15, 17};
      audit_record_t records[$];
      int data;
      bring_up(layout);
      set_timeout(50, 10);
      for (int side = 0; side < 2; side++) begin
        lut_place(side, 20);
        lut_np[side] = 0;
        fill_segments(side);
        program_lut(side);
      end
      commit_expect(0);
      audit_collect(records);
      for (int round = 0; round < 6; round++) begin
        int p = round % 2;
        int err_type = types[round / 2];
        string what = $sformatf("containment by type %0d from port %s", err_type, port_name(p));
        ipn_tlp sent[$];
        axil.write_reg(REG_CONTAIN_MASK, 1 << err_type);
        records.delete();
        fork
          posted_stream(0, 20);
          posted_stream(1, 20);
          for (int i = 0; i < 6; i++) random_read(0, 256, 64);
          for (int i = 0; i < 6; i++) random_read(1, 256, 64);
        join
        wait_all_idle();
        wait_reads(20000);
        cycles(100);
        case (err_type)
          14: begin
            memory[p].silent_percent = 100;
            send(1 - p, window_read(1 - p));
            wait_all_idle();
            cycles(1200);
            memory[p].silent_percent = 0;
          end
          15: send(p, lut_plain_read(p, $urandom_range(127), segment_offset(p) & ~64'hFFF, 1));
          default: overrun(p, 120, sent);
        endcase
        wait_all_idle();
        cycles(60);
        expect_contained(what, err_type);

        // The overrun port has spent its credits, and the queued writes drain in containment
        sink[1 - p].withhold[CLASS_P] = 0;
        for (int i = 0; i < 4; i++)
          for (int q = 0; q < 2; q++) begin
            send(q, window_write(q));
            send(q, window_read(q));
            send(q, bar0_read(q, 'hC, 1));
          end
        wait_all_idle();
        cycles(200);
        wait_reads(20000);
        wait_quiet_from_now(300);
        expect_contained(what, err_type);
        audit_collect(records, what);

        leave_containment();
        axil.read(REG_CONTAIN_STATUS, data);
        if (data[0] != 0 || data[12:8] != err_type)
          tb_fail($sformatf("%s: CONTAIN_STATUS reads %08h after leaving", what, data));
        if (err_type == 17) begin
          // The port's reset restarts its credits. The release of the overflow's own credits
          // is judged by the oneway_after_overflow tests.
          port_reset(p, 10);
          cycles(50);
        end
        fork
          posted_stream(0, 20);
          posted_stream(1, 20);
          for (int i = 0; i < 4; i++) random_read(0, 256, 64);
          for (int i = 0; i < 4; i++) random_read(1, 256, 64);
        join
        wait_all_idle();
        wait_reads(20000);
        cycles(200);
        axil.write_reg(REG_CONTAIN_MASK, 0);
      end
      min_tx = 6 * 40;
      min_err = 6;
    endtask

    // A receiver overflow in two-way mode, then the overflowing port made the sender of one-way
    // mode. The overflow's credits are owed and leave in order behind the port's queued
    // writes. Unless drained, the receiver withholds its posted credits until after the flip,
    // so they are still owed then and the pacer releases them. Drained, the queue empties in
    // two-way mode first, which releases them before the flip. The model judges every release.
    task automatic test_oneway_after_overflow(bit drained);
      int x = sender;
      int y = 1 - sender;
      int overflows;
      watchdog_cycles = 400000;
      bring_up(layout);
      for (int round = 0; round < 2; round++) begin
        ipn_tlp sent[$];
        axil.write_reg(REG_COUNTERS + 'h80 * x + 4 * CNT_OVERFLOW, 0);
        overrun(x, 120, sent);
        cycles(100);
        read_counter(x, CNT_OVERFLOW, overflows);
        if (overflows == 0) tb_fail($sformatf("round %0d: no receiver overflow", round));
        expect_contained($sformatf("overflow of round %0d", round), 17);
        leave_containment();
        if (drained) begin
          sink[y].withhold[CLASS_P] = 0;
          wait_quiet_from_now(400);
          if (!credits_home(x))
            tb_fail($sformatf("round %0d: %s holds %0d PH and %0d PD credits after the queue drained, expected %0d and %0d",
                              round, port_name(x), credits_held(x, 0), credits_held(x, 1),
                              vif[x].init_ph, vif[x].init_pd));
        end
        set_pacer(2 + 2 * round, 32 + 32 * round, 48 << round);
        set_mode(1, x);
        cycles(300);
        sink[y].withhold[CLASS_P] = 0;
        posted_stream(x, 20);
        posted_stream(y, 10);
        wait_both_idle(40000, test_name);
        wait_credits_home(x, 40000, $sformatf("one-way mode of round %0d", round));
        set_mode(0, x);
        posted_stream(x, 20);
        posted_stream(y, 20);
        wait_both_idle(40000, test_name);
        cycles(300);
      end
      min_tx = 2 * 60;
      min_err = 2;
    endtask
    // Corner cases of the specification, each aimed at one cycle. The completers are played by
    // the test, which answers the pieces it takes from the port monitor.

    // Waits for the next read piece on port y and returns its header and the cycle it was seen
    task automatic next_piece(int y, output bit [127:0] header, output longint issued);
      int waited = 0;
      header = '0;
      while (monitor.ports[y].read_log.size() == 0 && waited < 20000) begin
        @(negedge mgmt.clk);
        waited++;
      end
      issued = tb_cycle;
      if (monitor.ports[y].read_log.size() == 0) tb_fail($sformatf("no piece left port %s", port_name(y)));
      else header = monitor.ports[y].read_log.pop_front();
    endtask

    // The completion of DWs from to from + count - 1 of a piece, with its byte count and lower
    // address. The pieces of these tests enable every byte.
    function automatic ipn_tlp piece_cpl(int y, bit [127:0] header, int from, int count);
      bit [31:0] dw0 = header[31:0];
      bit [31:0] dw1 = header[63:32];
      bit [63:0] addr = dw0[29] ? {header[95:64], header[127:98], 2'b00} :
                                  {32'h0, header[95:66], 2'b00};
      int length = dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
      bit [63:0] here = addr + 64'(4 * from);
      return memory[y].completion(dw1[31:16], dw1[15:8], 0, 4 * (length - from), int'(here[6:0]),
                                  here, count, dw0[22:20], {dw0[18], dw0[13:12]});
    endfunction

    task automatic wait_read_done(int p);
      int waited = 0;
      while (reads_open(p) != 0 && waited < 20000) begin
        @(negedge mgmt.clk);
        waited++;
      end
      if (reads_open(p) != 0) tb_fail($sformatf("%s read without its outcome", port_name(p)));
    endtask

    function automatic void answer_pieces_self(bit on);
      for (int p = 0; p < 2; p++) begin
        memory[p].silent_percent = on ? 100 : 0;
        monitor.ports[p].log_reads = on;
        monitor.ports[p].read_log.delete();
        rx[p].paced = !on;
      end
    endfunction

    // The last of two completions of a piece swept in single cycles across the piece's timeout.
    // A completion that meets the expiry in its cycle wins, so the read that showed the case
    // must end with its data. Every read's outcome must be one the model allows. At 2 cycles per
    // microsecond the timeout is 98 to 100 cycles, and the first completion comes long before the
    // 64 cycles ahead of it in which the model lets the timeout take a completion's place.
    task automatic test_timeout_tie_last_cpl();
      int reads = 0;
      bring_up(layout);
      set_timeout(50, 2);
      answer_pieces_self(1);
      for (int delay = 80; delay <= 124; delay++)
        for (int p = 0; p < 2; p++) begin
          int y = 1 - p;
          int errors = ipn_model_error_count();
          int unsigned ties = ipn_cov_pkg::timeout_tie_last_cpl;
          longint failed = monitor.ports[p].reader_failed;
          longint issued;
          bit [127:0] header;
          read(p, 64'h1000 + 64'h100 * delay, 32, 4'hF, 4'hF, 1);
          next_piece(y, header, issued);
          cycles(4);
          send(y, piece_cpl(y, header, 0, 16));
          while (tb_cycle < issued + delay) @(negedge mgmt.clk);
          send(y, piece_cpl(y, header, 16, 16));
          wait_read_done(p);
          wait_reads(2000);
          cycles(100);
          reads++;
          if (ipn_model_error_count() != errors)
            tb_fail($sformatf("%s read answered %0d cycles after issue: outcome not the model's",
                              port_name(p), delay));
          if (ipn_cov_pkg::timeout_tie_last_cpl != ties && monitor.ports[p].reader_failed != failed)
            tb_fail($sformatf("%s read answered %0d cycles after issue met its timeout and failed",
                              port_name(p), delay));
          if (verbose)
            $display("TIE %s delay %0d: %s%s", port_name(p), delay,
                     monitor.ports[p].reader_failed != failed ? "timed out" : "completed",
                     ipn_cov_pkg::timeout_tie_last_cpl != ties ? ", tie" : "");
        end
      if (ipn_cov_pkg::timeout_tie_last_cpl == 0)
        tb_fail("no last completion met its piece's timeout (timeout_tie_last_cpl is 0)");
      min_tx = 2 * reads;
    endtask

    // A remap requested while a read through the window has 128 of its piece's 2048 bytes. The
    // flip waits for the rest, which follows the old translation, and a read after the flip goes
    // to the new target.
    task automatic test_remap_half_completed();
      int status;
      bring_up(layout);
      set_timeout(50000, 20);
      answer_pieces_self(1);
      for (int p = 0; p < 2; p++) set_mrrs(p, 5);
      for (int round = 0; round < 4; round++) begin
        int side = round % 2;
        int y = 1 - side;
        int unsigned hits = ipn_cov_pkg::remap_half_completed;
        longint issued;
        longint flip_polls;
        bit [127:0] header;
        read(side, 64'h8000 + 64'h1000 * round, 512, 4'hF, 4'hF);
        next_piece(y, header, issued);
        send(y, piece_cpl(y, header, 0, 16));
        send(y, piece_cpl(y, header, 16, 16));
        wait_rx_idle(y);
        cycles(30);
        move_target(side);
        program_window(side);
        fork
          commit(status);
          begin
            cycles(200);
            for (int from = 32; from < 512; from += 16) send(y, piece_cpl(y, header, from, 16));
          end
        join
        if (status[1]) tb_fail("remap refused");
        wait_read_done(side);
        read(side, 64'h20000 + 64'h1000 * round, 16, 4'hF, 4'hF);
        next_piece(y, header, issued);
        send(y, piece_cpl(y, header, 0, 16));
        wait_read_done(side);
        if (ipn_cov_pkg::remap_half_completed == hits)
          tb_fail($sformatf("round %0d: no remap met a half completed piece (remap_half_completed)",
                            round));
      end
      expect_no_failed_reads("remap");
      min_tx = 8;
    endtask

    // A piece times out and its tag comes back from quarantine to a new piece. A completion of
    // the old piece then arrives first and is unexpected, and the new piece's own completion is
    // taken. The old piece asks 8 bytes at offset 8 and the new ones 4 bytes at offset 0, so the
    // stale completion cannot pass for the new one.
    task automatic test_reuse_after_timeout();
      bring_up(layout);
      set_timeout(50, 2);
      answer_pieces_self(1);
      for (int round = 0; round < 4; round++) begin
        int p = round % 2;
        int y = 1 - p;
        int unsigned stale = ipn_cov_pkg::reuse_after_timeout_stale_cpl;
        int unsigned first = ipn_cov_pkg::reuse_after_timeout_first_cpl;
        longint failed;
        longint issued;
        bit [127:0] old_piece;
        bit [127:0] header;
        bit found = 0;
        read(p, 64'h2008 + 64'h100 * round, 2, 4'hF, 4'hF);
        next_piece(y, old_piece, issued);
        wait_read_done(p);
        failed = monitor.ports[p].reader_failed;
        for (int tries = 0; tries < 700 && !found; tries++) begin
          read(p, 64'h3000 + 64'(64 * (tries % 32)), 1, 4'hF, 4'h0);
          next_piece(y, header, issued);
          if (header[47:40] == old_piece[47:40]) begin
            found = 1;
          end else begin
            send(y, piece_cpl(y, header, 0, 1));
            wait_read_done(p);
          end
        end
        if (!found) begin
          tb_fail($sformatf("round %0d: tag %0d never came back from quarantine", round,
                            old_piece[47:40]));
          continue;
        end
        send(y, piece_cpl(y, old_piece, 0, 2));
        cycles(20);
        send(y, piece_cpl(y, header, 0, 1));
        wait_read_done(p);
        if (monitor.ports[p].reader_failed != failed)
          tb_fail($sformatf("round %0d: the read on the reused tag failed", round));
        if (ipn_cov_pkg::reuse_after_timeout_stale_cpl == stale)
          tb_fail($sformatf("round %0d: reuse_after_timeout_stale_cpl not hit", round));
        if (ipn_cov_pkg::reuse_after_timeout_first_cpl == first)
          tb_fail($sformatf("round %0d: reuse_after_timeout_first_cpl not hit", round));
        cycles(50);
      end
      min_tx = 4 * 2;
      min_err = 4 * 2;
    endtask

    // One-way mode switched on while reads of the side about to become the receiver are open. Its
    // pieces are issued on the sender, whose completer holds them. The entry waits until both
    // trackers are empty, and every read ends with its data.
    task automatic test_oneway_entry_reads_open();
      watchdog_cycles = 300000;
      bring_up(layout);
      for (int round = 0; round < 2; round++) begin
        int x = round == 0 ? sender : 1 - sender;
        int y = 1 - x;
        int unsigned hits = ipn_cov_pkg::oneway_entry_reads_open;
        longint failed = monitor.ports[y].reader_failed;
        longint live_at;
        longint released_at;
        memory[x].hold = 1;
        for (int i = 0; i < 8; i++) random_read(y, 64, 64);
        wait_rx_idle(y);
        cycles(300);
        if (reads_open(y) == 0) tb_fail("no read of the receiver open at the entry");
        fork
          begin
            set_mode(1, x);
            live_at = tb_cycle;
          end
          begin
            cycles(600);
            memory[x].hold = 0;
            released_at = tb_cycle;
          end
        join
        if (live_at <= released_at)
          tb_fail($sformatf("one-way entry finished in cycle %0d, before the reads were answered in %0d",
                            live_at, released_at));
        if (reads_open(y) != 0 || monitor.ports[y].reader_failed != failed)
          tb_fail($sformatf("%s requester: %0d reads open and %0d failed after the flip",
                            port_name(y), reads_open(y), monitor.ports[y].reader_failed - failed));
        if (ipn_cov_pkg::oneway_entry_reads_open == hits)
          tb_fail($sformatf("round %0d: oneway_entry_reads_open not hit", round));
        posted_stream(x, 10);
        wait_both_idle(40000, test_name);
        set_mode(0, x);
      end
      min_tx = 2 * 16;
    endtask

    // The egress MPS falls from 256 to 128 bytes while a commit waits for a read through the
    // changed window, with 256-byte writes queued toward that port behind a TX stream that is
    // not ready. Each piece samples MPS at its start, which the model checks piece by piece.
    task automatic test_mps_shrink_commit_queued();
      int status;
      bring_up(layout);
      for (int p = 0; p < 2; p++) memory[p].split_mode = 2;
      for (int round = 0; round < 4; round++) begin
        int side = round % 2;
        int egress = 1 - side;
        int unsigned hits = ipn_cov_pkg::mps_shrink_commit_queued;
        memory[egress].hold = 1;
        read(side, 64'h4000, 64, 4'hF, 4'hF);
        cycles(100);
        sink[egress].ready_percent = 0;
        for (int i = 0; i < 12; i++)
          send(side, mem_write(side, bar2_base[side] + 64'h10000 + 64'(256 * i), 64, 4'hF, 4'hF));
        wait_rx_idle(side);
        cycles(50);
        move_target(side);
        program_window(side);
        commit_start();
        cycles(60);
        set_mps(egress, 0);
        cycles(40);
        sink[egress].ready_percent = 100;
        cycles(300);
        memory[egress].hold = 0;
        commit_wait(status);
        if (status[1]) tb_fail("commit refused");
        wait_all_idle();
        wait_reads(20000);
        cycles(100);
        set_mps(egress, 1);
        cycles(16);
        if (ipn_cov_pkg::mps_shrink_commit_queued == hits)
          tb_fail($sformatf("round %0d: mps_shrink_commit_queued not hit", round));
      end
      min_tx = 4 * 12;
    endtask

    localparam int CNT_CPL_TIMEOUT = 9;

    // RF19: containment with a read open, a completion of the read's piece that fails its commit
    // (one DW beyond its Length, so malformed), and the exit from containment, swept in single
    // cycles around each other and just before the piece's timeout. The model accepts a timeout
    // that may have come before containment landed, so a trial in which the flush and the
    // timeout met is judged here too: the read gets exactly one completion and the completer
    // port no Completion Timeout. The case must have been reached at least once. +lead=N runs
    // the trials of one lead alone.
    task automatic test_rf19();
      int x = sender;
      int y = 1 - sender;
      int trials = 0;
      bit stop = 0;
      int only_lead = -1;
      watchdog_cycles = 3000000;
      bring_up(layout);
      set_timeout(50, 1);
      axil.write_reg(REG_CONTAIN_MASK, 1 << 20);
      answer_pieces_self(1);
      void'($value$plusargs("lead=%d", only_lead));
      for (int lead = 38; lead <= 46 && !stop; lead += 2)
        for (int skew = 0; skew <= 4 && !stop; skew++)
          for (int leave = 5; leave <= 9 && !stop; leave++) begin
            if (only_lead >= 0 && lead != only_lead) continue;
            longint issued;
            longint at;
            bit [127:0] header;
            ipn_tlp bad;
            int errors = ipn_model_error_count();
            int unsigned hits = ipn_cov_pkg::deferred_flush_expiry;
            longint done = monitor.ports[x].reader_done;
            int timeouts;
            int timeouts_after;
            read_counter(y, CNT_CPL_TIMEOUT, timeouts);
            read(x, 64'h6000 + 64'h80 * (trials % 16), 32, 4'hF, 4'hF, 1);
            next_piece(y, header, issued);
            at = issued + lead;
            while (tb_cycle < at) @(negedge mgmt.clk);
            fork
              send(x, mem_read(x, bar2_base[x] + (64'd1 << win_exp[x]), 1, 4'hF, 4'h0));
              begin
                if (skew > 0) cycles(skew);
                bad = piece_cpl(y, header, 0, 32);
                bad.extra_dws = 1;
                send(y, bad);
              end
              begin
                cycles(leave);
                leave_containment();
              end
            join
            wait_read_done(x);
            wait_all_idle();
            cycles(150);
            leave_containment();
            cycles(20);
            read_counter(y, CNT_CPL_TIMEOUT, timeouts_after);
            trials++;
            if (monitor.ports[x].reader_done - done != 1)
              tb_fail($sformatf("lead %0d skew %0d leave %0d: %0d completions ended the read", lead,
                                skew, leave, monitor.ports[x].reader_done - done));
            if (ipn_cov_pkg::deferred_flush_expiry != hits && timeouts_after != timeouts)
              tb_fail($sformatf("lead %0d skew %0d leave %0d: the flushed piece timed out as well",
                                lead, skew, leave));
            if (ipn_model_error_count() != errors) begin
              tb_fail($sformatf("lead %0d skew %0d leave %0d: outcome not the model's", lead, skew,
                                leave));
              stop = 1;
            end
          end
      if (ipn_cov_pkg::deferred_flush_expiry == 0)
        tb_fail($sformatf("%0d trials, no piece flushed and timed out in one cycle (deferred_flush_expiry is 0)",
                          trials));
      min_tx = trials;
    endtask
  endclass

endpackage
