// Programming helpers of the commit, lookup-table windows, doorbells and MSI-X, audit log and
// one-way mode
class ipn_env extends ipn_env_base;
  // Commits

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

  // Commits both direct windows while the port's posted credits come back delay cycles in
  task automatic commit_releasing(int port, int delay, output int status);
    fork
      begin
        program_window(0);
        program_window(1);
        commit(status);
      end
      begin
        cycles(delay);
        sink[port].withhold[CLASS_P] = 0;
      end
    join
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

  // Stop flag and count of the traffic processes of the random commit and toggle tests.
  // They are members, because Verilator gives processes forked inside a loop their own
  // copy of the task's variables, and the processes never saw the flag.
  bit traffic_done;
  int generators;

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
    return aligned_offset(segment_bytes(port));
  endfunction

  // A legal write into one segment, at most the ingress MPS and inside its page
  function automatic ipn_tlp lut_write(int port, int index, bit [63:0] offset, int length = 0);
    bit [63:0] addr = lut_address(port, index, offset);
    int room = page_room(addr);
    return write_at(port, addr, mps_bytes(port) / 4 < room ? mps_bytes(port) / 4 : room, length);
  endfunction

  function automatic ipn_tlp lut_plain_read(int port, int index, bit [63:0] offset, int length);
    return read_at(port, lut_address(port, index, offset), length);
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
    tlp.tag = next_reader_tag(port);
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

  // Throughput figures

  // Bring-up with the partner credits and TX readiness of a Gen4 x8 link
  task automatic link_pace_up();
    watchdog_cycles = 400000;
    set_layout(2);
    bring_up(2);
    for (int p = 0; p < 2; p++) begin
      sink[p].advertised = '{64, 1024, 16, 64, 0, 0};
      sink[p].ready_percent = 100;
    end
    global_reset(10);
  endtask

  function automatic bit [63:0] burst_address(int port, bit through_lut, int index);
    bit [63:0] offset = 64'(256 * (index % 4096));
    return through_lut ? lut_address(port, 0, offset) : bar2_base[port] + offset;
  endfunction

  // 10,000 writes of 256 bytes from each port to 1 MB of the direct window or of segment 0,
  // then the payload rate of each egress
  task automatic throughput_burst(bit through_lut);
    real seconds;
    real rate[2];
    fork
      for (int i = 0; i < 10000; i++) begin
        send(0, mem_write(0, burst_address(0, through_lut, i), 64, 4'hF, 4'hF));
        if (rx[0].pending.size() > 64) @(negedge mgmt.clk);
      end
      for (int i = 0; i < 10000; i++) begin
        send(1, mem_write(1, burst_address(1, through_lut, i), 64, 4'hF, 4'hF));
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

  // Doorbells, scratchpads and MSI-X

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

  // Audit log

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

  // One-way mode

  task automatic set_mode(bit on, int from);
    axil.write_reg(REG_MODE, int'({from == PORT_SECURE, on}));
    commit_expect(0);
  endtask

  // Switches one-way mode on from x while the completers held behind the ports set in ports
  // are let go delay cycles later, and returns the cycles in which each happened
  task automatic mode_releasing(int x, int delay, bit [1:0] ports, output longint live_at,
                                output longint released_at);
    fork
      begin
        set_mode(1, x);
        live_at = tb_cycle;
      end
      begin
        cycles(delay);
        for (int p = 0; p < 2; p++) if (ports[p]) memory[p].hold = 0;
        released_at = tb_cycle;
      end
    join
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

  // Tests that play the completer themselves, with the pieces they take from the port monitor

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
    return memory[y].completion(dw1[31:16], header_tag(dw0, dw1), 0, 4 * (length - from),
                                int'(here[6:0]), here, count, dw0[22:20], {dw0[18], dw0[13:12]});
  endfunction

  task automatic wait_read_done(int p);
    int waited = 0;
    while (reads_open(p) != 0 && waited < 20000) begin
      @(negedge mgmt.clk);
      waited++;
    end
    if (reads_open(p) != 0) tb_fail($sformatf("%s read without its outcome", port_name(p)));
  endtask

  // Posted writes and BAR0 reads told apart in the TX word log

  int probe_count;

  function automatic bit [63:0] direct_target(int port, bit [63:0] addr);
    bit [63:0] low = (64'd1 << win_exp[port]) - 1;
    return (win_target[port] & ~low) | (addr & low);
  endfunction

  // A 64-byte write through the direct window that leaves as one piece
  function automatic ipn_tlp block_write(int port);
    bit [63:0] addr = bar2_base[port] + (window_offset(port) & ~64'hFF);
    return mem_write(port, addr, 16, 4'hF, 4'hF);
  endfunction

  // A BAR0 read whose completion can be told apart from every other one of the test
  function automatic ipn_tlp probe(int port, int offset, int length = 1);
    ipn_tlp tlp = bar0_read(port, offset, length);
    tlp.rid = 16'hC0DE;
    tlp.tag = 10'(probe_count++);
    return tlp;
  endfunction

  function automatic void log_words(bit on);
    for (int p = 0; p < 2; p++) begin
      monitor.ports[p].log_words = on;
      monitor.ports[p].word_start.delete();
      monitor.ports[p].word_end.delete();
      monitor.ports[p].word_head.delete();
    end
  endfunction

  // Entry of the posted write to target in the port's TX word log, -1 if none left
  function automatic int write_index(int port, bit [63:0] target);
    ipn_port_monitor out = monitor.ports[port];
    foreach (out.word_head[i]) begin
      bit [127:0] head = out.word_head[i];
      bit [31:0] dw0 = head[31:0];
      bit [63:0] addr = dw0[29] ? {head[95:64], head[127:96]} : {32'h0, head[95:64]};
      if (dw0[31:30] == 2'b01 && dw0[28:24] == 5'b00000 && (addr & ~64'h3) == target) return i;
    end
    return -1;
  endfunction

  // Cycle of the last beat of the posted write to target on the port's TX, -1 if none left
  function automatic longint write_left(int port, bit [63:0] target);
    int index = write_index(port, target);
    return (index < 0) ? -1 : monitor.ports[port].word_end[index];
  endfunction

  // Cycle of the first beat of the posted write to target on the port's TX, -1 if none left
  function automatic longint write_started(int port, bit [63:0] target);
    int index = write_index(port, target);
    return (index < 0) ? -1 : monitor.ports[port].word_start[index];
  endfunction

  // Cycle of the first beat of the probe's completion on its port's TX, -1 if none came
  function automatic longint answered(ipn_tlp tlp, int port, output bit [31:0] data);
    ipn_port_monitor out = monitor.ports[port];
    data = 0;
    foreach (out.word_head[i]) begin
      bit [127:0] head = out.word_head[i];
      if (head[28:24] == 5'b01010 && head[95:80] == tlp.rid &&
          header_tag(head[31:0], head[95:64]) == tlp.tag) begin
        data = head[127:96];
        return out.word_start[i];
      end
    end
    return -1;
  endfunction

  function automatic void answer_pieces_self(bit on);
    for (int p = 0; p < 2; p++) begin
      memory[p].silent_percent = on ? 100 : 0;
      monitor.ports[p].log_reads = on;
      monitor.ports[p].read_log.delete();
      rx[p].paced = !on;
    end
  endfunction
endclass
