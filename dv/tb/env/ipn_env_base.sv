// Components, bring-up, resets, watchdog and end checks of the top-level testbench
class ipn_env_base;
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
  bit cfg_ext_tag_en[2];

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

  // Called once, right after new(), by the dispatcher of the tests package
  function void connect(virtual ipn_port_if host, virtual ipn_port_if secure,
                        virtual ipn_mgmt_if mgmt);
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
    vif[port].cfg_ext_tag_en <= cfg_ext_tag_en[port];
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
      cfg_ext_tag_en[p] = 1;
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

  // Both direct windows as the members hold them, committed
  task automatic commit_windows();
    program_window(0);
    program_window(1);
    commit_expect(0);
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
    tlp.tag = random_tag();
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

  // A random offset below size, aligned to 256, 64 or 4 bytes
  function automatic bit [63:0] aligned_offset(bit [63:0] size);
    bit [63:0] offset = urandom64() & (size - 1);
    case ($urandom_range(3))
      0: offset &= ~64'hFF;
      1: offset &= ~64'h3F;
      default: offset &= ~64'h3;
    endcase
    return offset;
  endfunction

  function automatic bit [63:0] window_offset(int port);
    return aligned_offset(64'd1 << win_exp[port]);
  endfunction

  // DWs from addr to the end of its page
  function automatic int page_room(bit [63:0] addr);
    return (4096 - int'(addr[11:0])) / 4;
  endfunction

  // A write of the given length, or of a random one up to max_dws, with random byte enables
  function automatic ipn_tlp write_at(int port, bit [63:0] addr, int max_dws, int length);
    bit [3:0] first_be;
    bit [3:0] last_be;
    if (length == 0 || length > max_dws) length = pick_length(max_dws);
    random_be(length, first_be, last_be);
    return mem_write(port, addr, length, first_be, last_be);
  endfunction

  function automatic ipn_tlp read_at(int port, bit [63:0] addr, int length);
    bit [3:0] first_be;
    bit [3:0] last_be;
    random_be(length, first_be, last_be);
    return mem_read(port, addr, length, first_be, last_be);
  endfunction

  // A legal write through the direct window, at most max_bytes long (0: the ingress MPS)
  function automatic ipn_tlp window_write(int port, int max_bytes = 0, int length = 0);
    bit [63:0] addr = bar2_base[port] + window_offset(port);
    int limit = max_bytes == 0 || max_bytes > mps_bytes(port) ? mps_bytes(port) : max_bytes;
    int room = page_room(addr);
    return write_at(port, addr, limit / 4 < room ? limit / 4 : room, length);
  endfunction

  function automatic ipn_tlp window_read(int port);
    bit [63:0] addr = bar2_base[port] + window_offset(port);
    int room = page_room(addr);
    return read_at(port, addr, pick_length(room < 64 ? room : 64));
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


  function automatic bit [9:0] random_tag();
    return 10'($urandom());
  endfunction

  // Readers

  static function automatic int reader_rid(int port);
    return port == 0 ? 'hA100 : 'hB208;
  endfunction

  // Reader tags step through Tag[9:8] with every read and repeat only after 1024 reads
  function automatic bit [9:0] next_reader_tag(int port);
    int count = reader_tag[port]++;
    return {2'(count), 8'(count >> 2)};
  endfunction

  function automatic ipn_tlp reader_read(int port, bit [63:0] offset, int length,
                                         bit [3:0] first_be, bit [3:0] last_be);
    ipn_tlp tlp = mem_read(port, bar2_base[port] + offset, length, first_be,
                           length == 1 ? 4'h0 : last_be);
    tlp.rid = 16'(reader_rid(port));
    tlp.tag = next_reader_tag(port);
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
    int room = page_room(offset);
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

  // The same traffic from both ports at once
  task automatic posted_both(int count);
    fork
      posted_stream(0, count);
      posted_stream(1, count);
    join
  endtask

  task automatic reads_both(int count, int max_dws, int limit);
    fork
      for (int i = 0; i < count; i++) random_read(0, max_dws, limit);
      for (int i = 0; i < count; i++) random_read(1, max_dws, limit);
    join
  endtask

  // A window write, a window read and a BAR0 read from each port, rounds times
  task automatic requests_both(int rounds);
    for (int i = 0; i < rounds; i++)
      for (int p = 0; p < 2; p++) begin
        send(p, window_write(p));
        send(p, window_read(p));
        send(p, bar0_read(p, 'hC, 1));
      end
  endtask

  task automatic traffic_both(int writes, int reads, int max_dws, int limit);
    fork
      posted_stream(0, writes);
      posted_stream(1, writes);
      for (int i = 0; i < reads; i++) random_read(0, max_dws, limit);
      for (int i = 0; i < reads; i++) random_read(1, max_dws, limit);
    join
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

  // Test run

  task automatic run();
    int lut_en = 1;
    int doorbell_en = 1;
    int read_path_en = 1;
    int doorbell_model = 0;
    int tx_ready;
    test_name = plusarg_test();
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
    run_test(test_name);
    finish_test();
  endtask

  // +test= name, posted_basic when none is given
  static function string plusarg_test();
    string name = "posted_basic";
    void'($value$plusargs("test=%s", name));
    return name;
  endfunction

  // Each feature's class runs the names it owns and leaves the rest to this one
  virtual task automatic run_test(string name);
    $display("unknown test %s", name);
    $display("TEST FAILED");
    $error("unknown test");
    $finish;
  endtask
endclass
