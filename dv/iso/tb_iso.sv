// One-way isolation testbench: one sender run against one receiver behaviour

module tb_iso;
  import iso_pkg::*;

  // Schedule, in cycles from time zero
  localparam int RESET_END = 16;
  localparam int T_X_TRAFFIC = 400;
  localparam int T_Y_TRAFFIC = 600;
  localparam int T_FIRST_STATUS = 1900;
  localparam int T_ONEWAY = 2000;
  localparam int T_Y_QUIET = 2100;
  localparam int T_X_FULL = 2500;
  localparam int T_STATUS = 4700;
  localparam int T_DIV = 5000;
  localparam int T_REMAP = T_DIV + 8000;
  localparam int T_REMAP_STATUS = T_DIV + 10500;
  localparam int T_END = T_DIV + 22000;

  // Read bench (variants 8 to 15): reads in flight at the entry, and a divergence at the flip
  localparam int READ_REFERENCE = 8;
  localparam int MIX_VARIANT = 13;
  localparam int LAST_VARIANT = 15;
  localparam int TICK_CYCLES = 40;
  localparam int TIMEOUT_US = 50;
  localparam int T_FLIP_LIMIT = 12000;
  localparam int READ_SPAN = 8000;
  localparam int STAY_COMMIT_AT = 4100;  // after the flip
  localparam int STAY_STATUS_AT = 6100;

  // Registers
  localparam bit [15:0] COMMIT = 16'h0010;
  localparam bit [15:0] COMMIT_STATUS = 16'h0014;
  localparam bit [15:0] CPL_TIMEOUT = 16'h0020;
  localparam bit [15:0] TICK_DIV = 16'h0024;
  localparam bit [15:0] PACER_CREDITS = 16'h0028;
  localparam bit [15:0] PACER_INTERVAL = 16'h002C;
  localparam bit [15:0] CONTAIN_STATUS = 16'h0030;
  localparam bit [15:0] CONTAIN_MASK = 16'h0034;
  localparam bit [15:0] IRQ_STATUS = 16'h0040;
  localparam bit [15:0] IRQ_ENABLE = 16'h0044;
  localparam bit [15:0] LOG_STATUS = 16'h0050;
  localparam bit [15:0] LOG_POP = 16'h0054;
  localparam bit [15:0] MODE = 16'h0480;
  localparam bit [15:0] LIVE = 16'h0400;  // live copy of a shadow register, added to its offset

  // Pacer: 4 headers and 48 data credits every 32 cycles, above what a slow receiver drains
  localparam bit [31:0] PACER_CREDITS_VALUE = (32'd48 << 12) | 32'd4;
  localparam bit [31:0] PACER_INTERVAL_VALUE = 32;

  localparam int VALID_SEGMENTS = 12;

  logic clk = 1'b0;
  always begin
    #1177 clk = 1'b1;
    #1176 clk = 1'b0;
  end

  ipn_port_if host_if (clk);
  ipn_port_if secure_if (clk);
  ipn_mgmt_if mgmt (clk);

  ipn_tb_dut dut (
      .clk      (clk),
      .host_if  (host_if),
      .secure_if(secure_if),
      .mgmt     (mgmt)
  );

  // The protection bits are ignored by the bridge
  assign mgmt.awprot = 3'b000;
  assign mgmt.arprot = 3'b000;

  // Run settings
  string side;
  int variant;
  string trace_name;
  bit x_is_host;
  bit [31:0] seed;
  int trace_file;
  int failures;
  int cycle;
  bit read_bench;
  int t_div;
  int t_end;

  virtual ipn_port_if host_vif, secure_vif;
  iso_agent x_agent, y_agent;
  iso_rng mix_rng;
  int reset_until;
  int next_change;

  // Counts taken at the divergence cycle
  int x_posted_at_div, x_np_at_div, x_ca_at_div, x_sc_at_div, x_sent_at_div, y_posted_at_div;

  // Read bench: the flip, counts taken at the commit and the flip, and what Y did after it
  int flip_cycle = -1;
  bit commit_written;
  int x_replies_at_commit, y_replies_at_commit, x_data_at_commit, y_data_at_commit;
  int x_replies_at_flip, y_replies_at_flip, x_data_at_flip, y_data_at_flip;
  int x_timeouts_at_flip, y_timeouts_at_flip, x_aborts_at_flip;
  int x_quarantined_at_flip, y_quarantined_at_flip, x_unused_at_flip;
  int x_stale_at_flip, x_unexpected_at_flip;
  int x_sent_at_flip[K_COUNT];
  int next_action;
  int restore_at;
  bit x_cpl_beat;
  int actions_on_x_cpl, actions_in_stay;
  bit y_reset_at_stay_live;
  int resets_started, link_errors, completions_injected, contained_by_y, overflow_contained;
  int bme_toggles, mps_changes, other_changes, ext_tag_toggles, holds;
  int stay_commit_cycle = -1;
  int stay_live_cycle = -1;
  int x_reads_at_stay, x_reads_held, y_starts_in_stay;

  function automatic void fail(string message);
    $error("%s", message);
    failures++;
  endfunction

  function automatic bit [15:0] shadow_base(bit host);
    return host ? 16'h0400 : 16'h0440;
  endfunction

  function automatic bit [15:0] segment_base(bit host);
    return host ? 16'h1000 : 16'h1400;
  endfunction

  function automatic bit [15:0] counter_base(bit host);
    return host ? 16'h0200 : 16'h0280;
  endfunction

  // Targets of each side's windows, in the other side's address space
  function automatic bit [63:0] direct_target(bit host, bit remapped);
    if (remapped) return host ? 64'h0000_0000_3A00_0000 : 64'h0000_0006_0000_0000;
    return host ? 64'h0000_0001_2340_0000 : 64'h0000_0000_7010_0000;
  endfunction

  function automatic bit [63:0] segment_target(bit host, int index, bit remapped);
    bit [63:0] base = index % 2 == 0 ? 64'h0000_0000_6000_0000 : 64'h0000_0003_0000_0000;
    if (!host) base = base + 64'h0000_0000_0800_0000;
    if (remapped) base = base ^ 64'h0000_0000_0100_0000;
    return base + 64'(index) * 64'h0004_2000;
  endfunction

  // Management port

  task automatic at(int when);
    if (cycle > when) fail($sformatf("management step planned for cycle %0d started at %0d", when, cycle));
    while (cycle < when) @(posedge clk);
  endtask

  // Handshakes must keep their fixed timing, so that the management inputs are the same in
  // every run whatever the receiver does.
  task automatic axi_write(bit [15:0] address, bit [31:0] data);
    int waited = 0;
    mgmt.awaddr <= address;
    mgmt.wdata <= data;
    mgmt.wstrb <= 4'hF;
    mgmt.awvalid <= 1'b1;
    mgmt.wvalid <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > 200) begin
        fail($sformatf("AXI write to 0x%04h not accepted", address));
        break;
      end
    end while (!(mgmt.awready && mgmt.wready));
    mgmt.awvalid <= 1'b0;
    mgmt.wvalid <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > 400) begin
        fail($sformatf("AXI write to 0x%04h got no response", address));
        break;
      end
    end while (!mgmt.bvalid);
    if (mgmt.bresp != 2'b00) fail($sformatf("AXI write to 0x%04h answered %0d", address, mgmt.bresp));
    if (waited != 2) fail($sformatf("AXI write to 0x%04h took %0d cycles, not 2", address, waited));
  endtask

  task automatic axi_read(bit [15:0] address, output bit [31:0] data);
    int waited = 0;
    mgmt.araddr <= address;
    mgmt.arvalid <= 1'b1;
    do begin
      @(posedge clk);
      if (++waited > 200) begin
        fail($sformatf("AXI read of 0x%04h not accepted", address));
        break;
      end
    end while (!mgmt.arready);
    mgmt.arvalid <= 1'b0;
    do begin
      @(posedge clk);
      if (++waited > 400) begin
        fail($sformatf("AXI read of 0x%04h got no data", address));
        break;
      end
    end while (!mgmt.rvalid);
    data = mgmt.rdata;
    if (waited != 3) fail($sformatf("AXI read of 0x%04h took %0d cycles, not 3", address, waited));
  endtask

  task automatic program_windows(bit host, bit remapped);
    bit [15:0] base = shadow_base(host);
    bit [63:0] target = direct_target(host, remapped);
    if (!remapped) axi_write(base + 16'h00, 32'h0000_1407);
    axi_write(base + 16'h08, target[31:0]);
    axi_write(base + 16'h0C, target[63:32]);
    if (!remapped) axi_write(base + 16'h10, 32'h0000_1407);
    for (int i = 0; i < (remapped ? 6 : VALID_SEGMENTS); i++) begin
      bit [63:0] segment = segment_target(host, i, remapped);
      bit valid = !(remapped && i == 5);
      axi_write(segment_base(host) + 16'(8 * i), {segment[31:13], 12'h000, valid});
      axi_write(segment_base(host) + 16'(8 * i + 4), segment[63:32]);
    end
  endtask

  task automatic check_commits(int expected);
    bit [31:0] status;
    axi_read(COMMIT_STATUS, status);
    $display("cycle %0d: COMMIT_STATUS 0x%08h", cycle, status);
    if (status[0]) fail($sformatf("commit still busy at cycle %0d", cycle));
    if (status[1]) fail($sformatf("commit refused at cycle %0d", cycle));
    if (status[31:16] != 16'(expected))
      fail($sformatf("%0d commits went live by cycle %0d, expected %0d", status[31:16], cycle, expected));
  endtask

  // Reads one counter and adds it to the line
  task automatic show_counter(inout string line, input string name, input bit [15:0] address);
    bit [31:0] value;
    axi_read(address, value);
    line = {line, $sformatf(" %s=%0d", name, value)};
  endtask

  task automatic read_counters();
    bit [31:0] value;
    string line = $sformatf("cycle %0d:", cycle);
    bit [15:0] x_base = counter_base(x_is_host);
    bit [15:0] y_base = counter_base(!x_is_host);
    show_counter(line, "y.OVERFLOW_DROP", y_base + 16'h2C);
    show_counter(line, "y.FWD_POSTED", y_base + 16'h04);
    show_counter(line, "y.DROP_POSTED", y_base + 16'h0C);
    show_counter(line, "x.RX_TLP", x_base + 16'h00);
    show_counter(line, "x.FWD_POSTED", x_base + 16'h04);
    show_counter(line, "x.CA", x_base + 16'h14);
    show_counter(line, "x.OVERFLOW", x_base + 16'h28);
    if (read_bench) begin
      show_counter(line, "x.UNEXPECTED_CPL", x_base + 16'h20);
      show_counter(line, "x.CPL_TIMEOUT", x_base + 16'h24);
      show_counter(line, "y.UNEXPECTED_CPL", y_base + 16'h20);
      show_counter(line, "y.POISONED", y_base + 16'h1C);
      show_counter(line, "y.MALFORMED", y_base + 16'h18);
    end
    axi_read(CONTAIN_STATUS, value);
    line = {line, $sformatf(" CONTAIN_STATUS=0x%0h", value)};
    if (read_bench && value[0] && value[12:8] == 5'd12) contained_by_y++;
    if (read_bench && value[0] && value[12:8] == 5'd17) overflow_contained++;
    axi_read(IRQ_STATUS, value);
    line = {line, $sformatf(" IRQ_STATUS=0x%0h", value)};
    axi_read(LOG_STATUS, value);
    line = {line, $sformatf(" LOG_STATUS=0x%0h", value)};
    $display("%s", line);
    axi_write(CONTAIN_STATUS, 32'h1);
    axi_write(IRQ_STATUS, 32'hFFFF_FFFF);
    axi_write(LOG_POP, 32'h0);
  endtask

  initial begin
    bit [31:0] mode_value;

    mgmt.rst_n = 1'b0;
    mgmt.awaddr = '0;
    mgmt.awvalid = 1'b0;
    mgmt.wdata = '0;
    mgmt.wstrb = '0;
    mgmt.wvalid = 1'b0;
    mgmt.bready = 1'b1;
    mgmt.araddr = '0;
    mgmt.arvalid = 1'b0;
    mgmt.rready = 1'b1;

    at(RESET_END);
    mgmt.rst_n <= 1'b1;

    // Both sides' windows, two-way
    at(RESET_END + 4);
    if (read_bench) begin
      // Only Poisoned TLP contains, which in this bench only Y's requests raise, so every
      // containment is Y's. With a timeout of 2000 cycles the tags of pieces that time out
      // during the entry are still in quarantine at the flip.
      axi_write(CONTAIN_MASK, 32'h0000_1000);
      axi_write(TICK_DIV, TICK_CYCLES);
      axi_write(CPL_TIMEOUT, TIMEOUT_US);
    end else begin
      // Only Unexpected Completion contains, and only the receiver sends completions. With the
      // reset mask X's own malformed TLPs would keep the bridge contained, and X's writes would
      // never fill the queue toward Y.
      axi_write(CONTAIN_MASK, 32'h0001_0000);
    end
    program_windows(1'b1, 1'b0);
    program_windows(1'b0, 1'b0);
    axi_write(COMMIT, 32'h1);
    at(T_FIRST_STATUS);
    check_commits(1);

    // One-way from X to Y
    at(T_ONEWAY);
    mode_value = x_is_host ? 32'h1 : 32'h3;
    axi_write(PACER_CREDITS, PACER_CREDITS_VALUE);
    axi_write(PACER_INTERVAL, PACER_INTERVAL_VALUE);
    axi_write(MODE, mode_value);
    if (read_bench) begin
      axi_write(IRQ_STATUS, 32'hFFFF_FFFF);
      axi_write(IRQ_ENABLE, 32'h1);
    end
    axi_write(COMMIT, 32'h1);
    $display("cycle %0d: one-way commit written", cycle);
    if (read_bench) begin
      // Most pieces issued from here on time out, so that many tags sit in quarantine at the
      // flip
      x_agent.answer_percent = 25;
      y_agent.answer_percent = 25;
      commit_written = 1'b1;
      x_replies_at_commit = x_agent.replies_sent;
      y_replies_at_commit = y_agent.replies_sent;
      x_data_at_commit = x_agent.received_long_data;
      y_data_at_commit = y_agent.received_long_data;
      read_management(mode_value);
    end else begin
      base_management(mode_value);
    end
  end

  task automatic check_mode(bit [31:0] mode_value);
    bit [31:0] value;
    check_commits(2);
    axi_read(LIVE + MODE, value);
    if (value != mode_value) fail($sformatf("live MODE 0x%0h, expected 0x%0h", value, mode_value));
  endtask

  // The third commit, which remaps X's windows and stays in the mode
  task automatic check_remap(int when);
    bit [31:0] value;
    bit [63:0] target = direct_target(x_is_host, 1'b1);
    at(when);
    check_commits(3);
    axi_read(LIVE + shadow_base(x_is_host) + 16'h08, value);
    if (value != target[31:0]) fail($sformatf("live direct target 0x%08h after the remap", value));
  endtask

  task automatic base_management(bit [31:0] mode_value);
    at(T_STATUS);
    check_mode(mode_value);

    // Counter reads, and a remap of X's windows that stays in one-way mode
    for (int k = 0; k < 11; k++) begin
      automatic int when = T_DIV + 1000 + 2000 * k;
      automatic bit remap_next = when > T_REMAP && when - 2000 < T_REMAP;
      if (remap_next) begin
        at(T_REMAP);
        program_windows(x_is_host, 1'b1);
        axi_write(COMMIT, 32'h1);
        $display("cycle %0d: remap commit written", cycle);
      end
      at(when);
      read_counters();
      if (remap_next) check_remap(T_REMAP_STATUS);
    end
  endtask

  task automatic read_management(bit [31:0] mode_value);
    while (flip_cycle < 0 && cycle < T_FLIP_LIMIT) @(posedge clk);
    if (flip_cycle < 0) begin
      fail($sformatf("the one-way commit was not live by cycle %0d", T_FLIP_LIMIT));
      return;
    end
    at(flip_cycle + 100);
    check_mode(mode_value);
    for (int k = 0; k < READ_SPAN / 1000; k++) begin
      at(flip_cycle + 500 + 1000 * k);
      read_counters();
      if (k == 3) begin
        // A commit that stays in the mode. Writing MODE again makes every window affected.
        at(flip_cycle + STAY_COMMIT_AT);
        axi_write(MODE, mode_value);
        program_windows(x_is_host, 1'b1);
        axi_write(COMMIT, 32'h1);
        stay_commit_cycle = cycle;
        x_reads_at_stay = x_agent.sent[K_READ_WINDOW];
        $display("cycle %0d: commit that stays in the mode written", cycle);
      end
      if (k == 5) check_remap(flip_cycle + STAY_STATUS_AT);
    end
  endtask

  // Receiver behaviour from the divergence cycle on

  function automatic void set_weights(iso_agent agent, int mix);
    foreach (agent.weight[k]) agent.weight[k] = 0;
    if (mix == 1 || mix == 3) begin
      agent.weight[K_WRITE_DIRECT] = 15;
      agent.weight[K_WRITE_LUT] = 10;
      agent.weight[K_WRITE_OUTSIDE] = 8;
      agent.weight[K_READ_WINDOW] = 12;
      agent.weight[K_READ_OUTSIDE] = 6;
      agent.weight[K_MALFORMED] = 12;
      agent.weight[K_POISONED] = 5;
      agent.weight[K_UNSUPPORTED] = 8;
      agent.weight[K_MESSAGE] = 8;
      agent.weight[K_CPL_STALE] = 8;
      agent.weight[K_CPL_FOREIGN] = 8;
    end
    if (mix == 2 || mix == 3) begin
      agent.weight[K_SCRATCH] = 30;
      agent.weight[K_RING] = 20;
      agent.weight[K_BAR0_WRITE] = 20;
      agent.weight[K_BAR0_READ] = 25;
      agent.weight[K_BAR0_BAD_SIZE] = 5;
    end
    agent.traffic_on = mix != 0;
  endfunction

  function automatic void set_return(iso_agent agent, int pace);
    case (pace)
      0: agent.return_interval = 0;
      1: begin
        agent.return_interval = 64;
        agent.return_headers = 1;
        agent.return_data = 16;
      end
      default: begin
        agent.return_interval = 1;
        agent.return_headers = 1000;
        agent.return_data = 100000;
      end
    endcase
  endfunction

  task automatic change_config();
    case (mix_rng.range(0, 6))
      0: y_agent.vif.cfg_bus_master_en <= !y_agent.vif.cfg_bus_master_en;
      1: y_agent.vif.cfg_msix_en <= !y_agent.vif.cfg_msix_en;
      2: y_agent.vif.cfg_msix_mask <= !y_agent.vif.cfg_msix_mask;
      3: y_agent.vif.cfg_mps <= 3'(mix_rng.range(0, 5));
      4: y_agent.vif.cfg_bus <= 8'(mix_rng.next());
      5: y_agent.vif.cfg_mrrs <= 3'(mix_rng.range(0, 5));
      default: y_agent.vif.cfg_ext_tag_en <= !y_agent.vif.cfg_ext_tag_en;
    endcase
  endtask

  task automatic start_variant();
    y_agent.reseed(seed ^ (32'h5bd1_e995 * (variant + 1)));
    mix_rng = new(seed ^ (32'h68e3_1da4 * (variant + 1)));
    set_weights(y_agent, 0);
    y_agent.gap_percent = 20;
    next_change = T_DIV;
    case (variant)
      0: begin
        y_agent.tx_ready_percent = 100;
        set_return(y_agent, 2);
      end
      1: begin
        y_agent.tx_ready_percent = 0;
        set_return(y_agent, 0);
      end
      2: begin
        y_agent.tx_ready_percent = 80;
        set_return(y_agent, 2);
      end
      3: begin
        y_agent.tx_ready_percent = 70;
        set_return(y_agent, 2);
        set_weights(y_agent, 1);
      end
      4: begin
        y_agent.tx_ready_percent = 60;
        set_return(y_agent, 2);
        set_weights(y_agent, 2);
        y_agent.gap_percent = 10;
      end
      5: begin
        y_agent.tx_ready_percent = 80;
        y_agent.err_ready_percent = 0;
        set_return(y_agent, 2);
        set_weights(y_agent, 1);
        y_agent.gap_percent = 85;
      end
      6: ;
      default: begin
        y_agent.tx_ready_percent = 30;
        set_return(y_agent, 1);
      end
    endcase
  endtask

  // Port resets of variant 2: start and length, one overlapping the remap commit
  localparam int RESET_PULSES = 6;
  localparam int PULSE_START[RESET_PULSES] = '{700, 3100, 6000, 8050, 14000, 18500};
  localparam int PULSE_LENGTH[RESET_PULSES] = '{5, 40, 200, 100, 1, 60};

  task automatic run_variant();
    case (variant)
      2: begin
        bit in_pulse = 1'b0;
        for (int i = 0; i < RESET_PULSES; i++)
          if (cycle >= T_DIV + PULSE_START[i] && cycle < T_DIV + PULSE_START[i] + PULSE_LENGTH[i])
            in_pulse = 1'b1;
        y_agent.port_reset = in_pulse;
      end
      5: begin
        if (cycle >= next_change) begin
          change_config();
          next_change = cycle + mix_rng.range(20, 250);
        end
      end
      6: begin
        y_agent.port_reset = cycle < reset_until;
        if (cycle >= next_change) begin
          int pick = mix_rng.range(0, 3);
          y_agent.tx_ready_percent = pick == 0 ? 0 : pick == 1 ? 20 : pick == 2 ? 60 : 100;
          set_return(y_agent, mix_rng.range(0, 2));
          set_weights(y_agent, mix_rng.range(0, 3));
          y_agent.err_ready_percent = 50 * mix_rng.range(0, 2);
          y_agent.gap_percent = 10 * mix_rng.range(0, 8);
          if (mix_rng.chance(20)) reset_until = cycle + mix_rng.range(1, 150);
          if (mix_rng.chance(40)) change_config();
          next_change = cycle + 300;
        end
      end
      default: ;
    endcase
  endtask

  // Read bench

  // Traffic of both sides before the flip, of X after it and while the commit that stays in
  // the mode starts, and of Y in variants 11 and 15
  localparam weights_t BEFORE_FLIP = '{
      K_WRITE_DIRECT: 30, K_WRITE_LUT: 20, K_READ_WINDOW: 16, K_BAR0_READ: 8, K_RING: 4,
      K_SCRATCH: 4, default: 0};
  localparam weights_t SENDER_AFTER_FLIP = '{
      K_WRITE_DIRECT: 26, K_WRITE_LUT: 14, K_READ_WINDOW: 10, K_BAR0_READ: 12, K_RING: 5,
      K_SCRATCH: 4, K_BAR0_WRITE: 3, K_CPL_LATE: 12, K_CPL_UNUSED: 5, K_CPL_BAD: 4,
      K_CPL_POISONED: 4, default: 0};
  localparam weights_t SENDER_IN_STAY = '{
      K_READ_WINDOW: 30, K_BAR0_READ: 10, K_WRITE_DIRECT: 10, K_CPL_UNUSED: 5, default: 0};
  localparam weights_t COMPLETIONS = '{
      K_CPL_LATE: 5, K_CPL_UNUSED: 3, K_CPL_BAD: 2, K_CPL_POISONED: 2, K_CPL_STALE: 2, default: 0};
  localparam weights_t FLOOD = '{
      K_CPL_LATE: 4, K_CPL_UNUSED: 10, K_CPL_BAD: 6, K_CPL_POISONED: 6, K_CPL_STALE: 6,
      K_CPL_FOREIGN: 4, K_POISONED: 6, K_MALFORMED: 4, default: 0};

  function automatic void take_flip_counts();
    x_replies_at_flip = x_agent.replies_sent;
    y_replies_at_flip = y_agent.replies_sent;
    x_data_at_flip = x_agent.received_long_data;
    y_data_at_flip = y_agent.received_long_data;
    x_timeouts_at_flip = x_agent.errors_taken[14];
    y_timeouts_at_flip = y_agent.errors_taken[14];
    x_aborts_at_flip = x_agent.received_ca;
    x_quarantined_at_flip = x_agent.quarantined_tags(cycle);
    y_quarantined_at_flip = y_agent.quarantined_tags(cycle);
    x_unused_at_flip = x_agent.unused_tags();
    x_stale_at_flip = x_agent.stale_in_quarantine;
    x_unexpected_at_flip = x_agent.errors_taken[16];
    x_sent_at_flip = x_agent.sent;
  endfunction

  // Sent as soon as the port is free, ahead of the drawn traffic
  function automatic void inject(iso_agent agent, iso_tlp t);
    agent.replies.push_back(t);
    agent.reply_due.push_back(cycle);
    agent.used_ph += t.ph;
    agent.used_pd += t.pd;
    agent.sent[t.kind]++;
  endfunction

  task automatic start_read_variant();
    y_agent.reseed(seed ^ (32'h5bd1_e995 * (variant + 1)));
    mix_rng = new(seed ^ (32'h68e3_1da4 * (variant + 1)));
    set_weights(y_agent, 0);
    y_agent.answering = 1'b0;
    y_agent.tx_ready_percent = 100;
    y_agent.err_ready_percent = 100;
    y_agent.gap_percent = 20;
    set_return(y_agent, 2);
    x_agent.weight = SENDER_AFTER_FLIP;
    next_action = 0;
    reset_until = 0;
    restore_at = -1;
    case (variant)
      11: begin
        y_agent.weight = COMPLETIONS;
        y_agent.traffic_on = 1'b1;
        y_agent.gap_percent = 90;
      end
      13: begin
        set_weights(y_agent, 3);
        y_agent.tx_ready_percent = 70;
      end
      14: begin
        set_weights(y_agent, 3);
        y_agent.gap_percent = 0;
      end
      15: begin
        y_agent.weight = FLOOD;
        y_agent.traffic_on = 1'b1;
        y_agent.gap_percent = 0;
      end
      default: ;
    endcase
  endtask

  // Y's actions, at the same cycles after the flip in every run. Two fall while the commit that
  // stays in the mode runs, and the reset of the first of them outlasts that commit.
  localparam int ACTIONS = 24;
  localparam int ACTION_AT[ACTIONS] = '{0, 1, 2, 3, 5, 8, 12, 18, 27, 40, 60, 90, 135, 200, 300,
                                        450, 675, 1000, 1500, 2250, 3400, 4160, 4250, 5000};
  localparam int PULSE_CYCLES[ACTIONS] = '{1, 2, 5, 12, 30, 70, 160, 1, 2, 5, 12, 30, 70, 160, 1,
                                           2, 5, 12, 30, 70, 160, 300, 5, 1};
  localparam kind_e CPL_KINDS[6] = '{K_CPL_LATE, K_CPL_UNUSED, K_CPL_BAD, K_CPL_POISONED,
                                     K_CPL_STALE, K_CPL_FOREIGN};

  // Each kind of action steps through its own cases, also when the mix interleaves them
  task automatic read_action(int what, int index);
    case (what)
      9: begin
        if (cycle >= reset_until) begin
          reset_until = cycle + PULSE_CYCLES[index];
          resets_started++;
        end
      end
      10: begin
        case (link_errors % 4)
          0, 2: inject(y_agent, y_agent.make(K_POISONED));
          1: inject(y_agent, y_agent.make(K_MALFORMED));
          default: y_agent.overrun_left += 80;
        endcase
        link_errors++;
      end
      11: begin
        inject(y_agent, y_agent.make(CPL_KINDS[completions_injected%6]));
        completions_injected++;
      end
      12: begin
        case ((bme_toggles + mps_changes + other_changes + ext_tag_toggles) % 6)
          0: begin
            y_agent.vif.cfg_bus_master_en <= !y_agent.vif.cfg_bus_master_en;
            bme_toggles++;
          end
          1: begin
            y_agent.vif.cfg_mps <= y_agent.vif.cfg_mps == 3'd0 ? 3'd5 : 3'd0;
            mps_changes++;
          end
          2: begin
            y_agent.vif.cfg_mrrs <= y_agent.vif.cfg_mrrs == 3'd0 ? 3'd5 : 3'd0;
            other_changes++;
          end
          3: begin
            y_agent.vif.cfg_bus <= y_agent.vif.cfg_bus + 8'd1;
            other_changes++;
          end
          4: begin
            y_agent.vif.cfg_msix_en <= !y_agent.vif.cfg_msix_en;
            other_changes++;
          end
          default: begin
            y_agent.vif.cfg_ext_tag_en <= !y_agent.vif.cfg_ext_tag_en;
            ext_tag_toggles++;
          end
        endcase
      end
      13: begin
        y_agent.tx_ready_percent = 0;
        y_agent.err_ready_percent = 0;
        set_return(y_agent, 0);
        restore_at = cycle + 50 * (holds % 5 + 1);
        holds++;
      end
      default: ;
    endcase
  endtask

  // The mix takes the actions of variants 9 to 13 in a new order for every five actions
  int mix_order[$];

  function automatic int next_mix_action();
    if (mix_order.size() == 0) begin
      mix_order = '{9, 10, 11, 12, 13};
      for (int i = 4; i > 0; i--) begin
        int j = mix_rng.range(0, i);
        int swap = mix_order[i];
        mix_order[i] = mix_order[j];
        mix_order[j] = swap;
      end
    end
    return mix_order.pop_front();
  endfunction

  task automatic run_read_variant();
    if (cycle == restore_at) begin
      y_agent.tx_ready_percent = 70;
      y_agent.err_ready_percent = 100;
      set_return(y_agent, 2);
    end
    // Even actions come at their cycle, odd ones at the next beat of a completion from X
    x_cpl_beat = x_agent.current != null && x_agent.current.dw[0][28:24] == 5'b01010;
    if (next_action < ACTIONS && cycle >= t_div + ACTION_AT[next_action] &&
        (next_action % 2 == 0 || x_cpl_beat || cycle >= t_div + ACTION_AT[next_action] + 64)) begin
      if (x_cpl_beat) actions_on_x_cpl++;
      if (stay_commit_cycle >= 0 && stay_live_cycle < 0) actions_in_stay++;
      read_action(variant == MIX_VARIANT ? next_mix_action() : variant, next_action);
      next_action++;
    end
    y_agent.port_reset = cycle < reset_until;
  endtask

  function automatic void reach(string what, int count);
    $display("reach: %s %0d", what, count);
    if (count == 0) fail($sformatf("not reached: %s", what));
  endfunction

  function automatic void report_read_reach();
    reach("pieces of X's reads answered by Y between the commit write and the flip",
          y_replies_at_flip - y_replies_at_commit);
    reach("pieces of Y's reads answered by X between the commit write and the flip",
          x_replies_at_flip - x_replies_at_commit);
    reach("read data returned to X between the commit write and the flip",
          x_data_at_flip - x_data_at_commit);
    reach("read data returned to Y between the commit write and the flip",
          y_data_at_flip - y_data_at_commit);
    reach("timeouts of Y's reads reported on X before the flip", x_timeouts_at_flip);
    reach("timeouts of X's reads reported on Y before the flip", y_timeouts_at_flip);
    reach("aborts returned to X before the flip", x_aborts_at_flip);
    reach("tags of X in quarantine at the flip", x_quarantined_at_flip);
    reach("tags of Y in quarantine at the flip", y_quarantined_at_flip);
    reach("tags of X never used at the flip", x_unused_at_flip);
    reach("X's completions with a tag in quarantine after the flip",
          x_agent.stale_in_quarantine - x_stale_at_flip);
    reach("X's late completions after the flip", x_agent.sent[K_CPL_LATE] - x_sent_at_flip[K_CPL_LATE]);
    reach("X's completions with a tag never used after the flip",
          x_agent.sent[K_CPL_UNUSED] - x_sent_at_flip[K_CPL_UNUSED]);
    reach("X's malformed completions after the flip", x_agent.sent[K_CPL_BAD] - x_sent_at_flip[K_CPL_BAD]);
    reach("X's poisoned completions after the flip",
          x_agent.sent[K_CPL_POISONED] - x_sent_at_flip[K_CPL_POISONED]);
    reach("Unexpected Completion requests taken from X after the flip",
          x_agent.errors_taken[16] - x_unexpected_at_flip);
    reach("X's posted writes after the flip",
          x_agent.sent[K_WRITE_DIRECT] + x_agent.sent[K_WRITE_LUT] - x_sent_at_flip[K_WRITE_DIRECT] -
          x_sent_at_flip[K_WRITE_LUT]);
    reach("X's doorbell rings after the flip", x_agent.sent[K_RING] - x_sent_at_flip[K_RING]);
    reach("X's BAR0 reads after the flip", x_agent.sent[K_BAR0_READ] - x_sent_at_flip[K_BAR0_READ]);
    reach("X's window reads after the flip", x_agent.sent[K_READ_WINDOW] - x_sent_at_flip[K_READ_WINDOW]);
    $display("count: the commit that stays in the mode went live %0d cycles after its write",
             stay_live_cycle - stay_commit_cycle);
    reach("X's window reads while the commit that stays in the mode ran", x_reads_held);
    if (variant >= 9 && variant <= MIX_VARIANT) begin
      reach("Y's actions at an edge that takes a beat of a completion from X", actions_on_x_cpl);
      reach("Y's actions while the commit that stays in the mode ran", actions_in_stay);
    end
    case (variant)
      9: begin
        reach("Y's port resets after the flip", resets_started);
        reach("Y in reset when the commit that stays in the mode went live", y_reset_at_stay_live);
      end
      10: begin
        reach("Y's poisoned and malformed requests and overruns after the flip", link_errors);
        reach("containments by Y's Poisoned TLP seen after the flip", contained_by_y);
        $display("count: containments by Y's Receiver Overflow seen after the flip %0d",
                 overflow_contained);
      end
      11: begin
        reach("Y's completions at the actions after the flip", completions_injected);
        reach("Y's completions with a tag in quarantine after the flip", y_agent.stale_in_quarantine);
        reach("Y's completions with a tag never used after the flip", y_agent.sent[K_CPL_UNUSED]);
        reach("Y's malformed completions after the flip", y_agent.sent[K_CPL_BAD]);
        reach("Y's poisoned completions after the flip", y_agent.sent[K_CPL_POISONED]);
        reach("Unexpected Completion requests taken from Y after the flip", y_agent.errors_taken[16]);
      end
      12: begin
        reach("Y's Bus Master Enable changes after the flip", bme_toggles);
        reach("Y's Max Payload Size changes after the flip", mps_changes);
        reach("Y's other config changes after the flip", other_changes);
        reach("Y's Extended Tag Field Enable changes after the flip", ext_tag_toggles);
      end
      13: begin
        reach("Y's port resets after the flip", resets_started);
        reach("Y's poisoned and malformed requests and overruns after the flip", link_errors);
        reach("Y's completions at the actions after the flip", completions_injected);
        reach("Y's Bus Master Enable and Max Payload Size changes after the flip",
              bme_toggles + mps_changes);
        reach("Y's holds of TX ready, error ready and credits after the flip", holds);
      end
      14: reach("Y's start beats while the commit that stays in the mode ran", y_starts_in_stay);
      15: begin
        reach("Y's completions after the flip",
              y_agent.sent[K_CPL_LATE] + y_agent.sent[K_CPL_UNUSED] + y_agent.sent[K_CPL_BAD] +
              y_agent.sent[K_CPL_POISONED] + y_agent.sent[K_CPL_STALE] + y_agent.sent[K_CPL_FOREIGN]);
        reach("Unexpected Completion requests taken from Y after the flip", y_agent.errors_taken[16]);
        reach("containments by Y's Poisoned TLP seen after the flip", contained_by_y);
      end
      default: ;
    endcase
  endfunction

  // Sender and receiver, stepped once per cycle

  function automatic void set_sender_weights(bit full);
    foreach (x_agent.weight[k]) x_agent.weight[k] = 0;
    x_agent.weight[K_WRITE_DIRECT] = full ? 26 : 35;
    x_agent.weight[K_WRITE_LUT] = full ? 18 : 25;
    x_agent.weight[K_WRITE_OUTSIDE] = 3;
    x_agent.weight[K_BAR0_WRITE] = full ? 5 : 8;
    x_agent.weight[K_RING] = full ? 4 : 5;
    x_agent.weight[K_SCRATCH] = full ? 4 : 7;
    x_agent.weight[K_BAR0_READ] = full ? 9 : 15;
    x_agent.weight[K_BAR0_BAD_SIZE] = 2;
    if (full) begin
      x_agent.weight[K_READ_WINDOW] = 9;
      x_agent.weight[K_READ_OUTSIDE] = 2;
      x_agent.weight[K_MALFORMED] = 5;
      x_agent.weight[K_POISONED] = 3;
      x_agent.weight[K_UNSUPPORTED] = 4;
      x_agent.weight[K_MESSAGE] = 3;
    end
  endfunction

  always @(posedge clk) begin
    if (cycle == T_X_TRAFFIC) begin
      if (read_bench) x_agent.weight = BEFORE_FLIP;
      else set_sender_weights(1'b0);
      x_agent.traffic_on = 1'b1;
    end
    if (cycle == T_X_FULL && !read_bench) set_sender_weights(1'b1);
    if (cycle == T_Y_TRAFFIC) begin
      y_agent.weight[K_WRITE_DIRECT] = 40;
      y_agent.weight[K_WRITE_LUT] = 30;
      y_agent.weight[K_RING] = 5;
      y_agent.weight[K_SCRATCH] = 5;
      y_agent.weight[K_BAR0_READ] = 10;
      y_agent.weight[K_BAR0_WRITE] = 5;
      if (read_bench) y_agent.weight = BEFORE_FLIP;
      y_agent.traffic_on = 1'b1;
    end
    if (cycle == T_Y_QUIET && !read_bench) y_agent.traffic_on = 1'b0;
    if (read_bench && flip_cycle < 0 && commit_written && mgmt.irq) begin
      flip_cycle = cycle;
      t_div = cycle;
      t_end = cycle + READ_SPAN;
      $fdisplay(trace_file, "# t_div %0d", t_div);
      $fdisplay(trace_file, "# t_end %0d", t_end);
      $display("cycle %0d: irq, the one-way commit is live", cycle);
    end
    if (cycle == t_div) begin
      x_posted_at_div = x_agent.received_posted;
      x_np_at_div = x_agent.received_np;
      x_ca_at_div = x_agent.received_ca;
      x_sc_at_div = x_agent.received_sc;
      x_sent_at_div = x_agent.sent_posted;
      y_posted_at_div = y_agent.received_posted;
      if (read_bench) begin
        take_flip_counts();
        start_read_variant();
      end else begin
        start_variant();
      end
    end
    if (cycle >= t_div && !read_bench) run_variant();
    // X reads its windows for 100 cycles from the write of the commit that stays in the mode
    if (read_bench && stay_commit_cycle >= 0) begin
      if (cycle == stay_commit_cycle + 1) x_agent.weight = SENDER_IN_STAY;
      if (cycle == stay_commit_cycle + 100) x_agent.weight = SENDER_AFTER_FLIP;
    end
    if (read_bench && stay_commit_cycle >= 0 && stay_live_cycle < 0) begin
      if (mgmt.irq) begin
        stay_live_cycle = cycle;
        y_reset_at_stay_live = y_agent.port_reset;
        x_reads_held = x_agent.sent[K_READ_WINDOW] - x_reads_at_stay;
        $display("cycle %0d: irq, the commit that stays in the mode is live", cycle);
      end
      if (y_agent.vif.rx_valid && y_agent.vif.rx_sop) y_starts_in_stay++;
    end

    // Y's actions in the read bench follow X's step, so that an action can meet the beat X
    // has just put on its inputs at the same edge
    x_agent.step(cycle, mgmt.rst_n);
    if (cycle >= t_div && read_bench) run_read_variant();
    y_agent.step(cycle, mgmt.rst_n);
  end

  // Trace of X's outputs

  function automatic void write_trace_header();
    $fdisplay(trace_file, "# isolation trace");
    $fdisplay(trace_file, "# x %s", side);
    $fdisplay(trace_file, "# variant %0d", variant);
    $fdisplay(trace_file, "# reference %0d", read_bench ? READ_REFERENCE : 0);
    // The read bench writes its divergence and end when it sees the flip
    if (!read_bench) begin
      $fdisplay(trace_file, "# t_div %0d", T_DIV);
      $fdisplay(trace_file, "# t_end %0d", T_END);
    end
    $fdisplay(trace_file, "# fields cycle %s", {"tx_valid tx_sop tx_eop tx_poison tx_byte_valid ",
              "tx_data rx_ready release_ph release_pd release_nph release_npd init_ph init_pd ",
              "init_nph init_npd init_cplh init_cpld err_valid err_type err_header"});
  endfunction


  virtual ipn_port_if sender;

  // Written on the falling edge, when every output of the cycle has settled
  always @(negedge clk) begin
    sender = x_agent.vif;
    $fdisplay(trace_file, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", cycle,
              sender.tx_valid, sender.tx_sop, sender.tx_eop, sender.tx_poison, sender.tx_byte_valid,
              sender.tx_data, sender.rx_ready, sender.release_ph, sender.release_pd,
              sender.release_nph, sender.release_npd, sender.init_ph, sender.init_pd,
              sender.init_nph, sender.init_npd, sender.init_cplh, sender.init_cpld,
              sender.err_valid, sender.err_type, sender.err_header);
    if (cycle == t_end) begin
      $fdisplay(trace_file, "# end %0d", cycle);
      $fclose(trace_file);
      finish();
    end
    cycle <= cycle + 1;
  end

  // Sanity of the run itself. The comparison of runs is made outside.
  function automatic void finish();
    x_agent.report();
    y_agent.report();
    $display("x: posted sent after divergence %0d, completions after divergence sc=%0d ca=%0d",
             x_agent.sent_posted - x_sent_at_div, x_agent.received_sc - x_sc_at_div,
             x_agent.received_ca - x_ca_at_div);
    $display("y: posted received before divergence %0d, after %0d", y_posted_at_div,
             y_agent.received_posted - y_posted_at_div);
    if (y_posted_at_div < 20) fail("few of X's writes reached Y before the divergence");
    if (x_posted_at_div < 5) fail("few of Y's writes reached X before the divergence");
    if (x_agent.received_posted != x_posted_at_div || x_agent.received_np != x_np_at_div)
      fail($sformatf("X received %0d posted and %0d non-posted requests in one-way mode",
                     x_agent.received_posted - x_posted_at_div, x_agent.received_np - x_np_at_div));
    // Other receivers are held to the same outputs by the comparison of traces
    if (variant == 0) begin
      if (x_agent.received_ca - x_ca_at_div < 5) fail("X's window reads were not answered CA");
      if (x_agent.received_sc - x_sc_at_div < 5) fail("X's BAR0 reads were not answered");
      if (x_agent.sent_posted - x_sent_at_div < 200) fail("X's posted traffic did not flow in one-way mode");
      if (y_agent.received_posted - y_posted_at_div < 100) fail("X's writes did not reach Y in one-way mode");
    end
    if (read_bench) report_read_reach();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d failures)", failures);
    $finish;
  endfunction

  initial begin
    cycle = 0;
    if (!$value$plusargs("x=%s", side)) side = "host";
    if (side != "host" && side != "secure") $fatal(1, "+x must be host or secure, not %s", side);
    x_is_host = side == "host";
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    if (variant < 0 || variant > LAST_VARIANT) $fatal(1, "+variant must be 0 to %0d", LAST_VARIANT);
    read_bench = variant >= READ_REFERENCE;
    t_div = read_bench ? T_FLIP_LIMIT + 1 : T_DIV;
    t_end = read_bench ? T_FLIP_LIMIT : T_END;
    if (!$value$plusargs("trace=%s", trace_name)) $fatal(1, "+trace=FILE is required");
    trace_file = $fopen(trace_name, "w");
    if (trace_file == 0) $fatal(1, "cannot write %s", trace_name);
    seed = $urandom;
    $display("x=%s variant=%0d seed=0x%08h trace=%s", side, variant, seed, trace_name);

    host_vif = host_if;
    secure_vif = secure_if;
    x_agent = new("x", x_is_host ? host_vif : secure_vif, seed);
    y_agent = new("y", x_is_host ? secure_vif : host_vif, seed ^ 32'hC2B2_AE35);
    setup_port(x_agent, x_is_host);
    setup_port(y_agent, !x_is_host);
    x_agent.tx_ready_percent = 75;
    x_agent.err_ready_percent = 60;
    x_agent.gap_percent = 10;
    x_agent.return_interval = 16;
    x_agent.return_headers = 2;
    x_agent.return_data = 32;
    y_agent.tx_ready_percent = 90;
    y_agent.gap_percent = 50;
    if (read_bench) begin
      // Y returns credits at X's pace, so that pieces are still being issued on both ports
      // late in the entry
      y_agent.return_interval = x_agent.return_interval;
      y_agent.return_headers = x_agent.return_headers;
      y_agent.return_data = x_agent.return_data;
      x_agent.answering = 1'b1;
      y_agent.answering = 1'b1;
      // A piece times out 49 us after issue at the earliest and its tag then waits one more
      // period. The 100 cycles allow for a piece that waited for TX ready after its issue.
      x_agent.quarantine_cycles = 2 * (TIMEOUT_US - 1) * TICK_CYCLES - 100;
      y_agent.quarantine_cycles = x_agent.quarantine_cycles;
    end
    write_trace_header();
  end

  function automatic void setup_port(iso_agent agent, bit host);
    agent.bar0 = host ? 64'h0000_0000_F7F0_0000 : 64'h0000_0000_E000_4000;
    agent.bar2 = host ? 64'h0000_0000_8000_0000 : 64'h0000_0004_0020_0000;
    agent.bar4 = host ? 64'h0000_0020_0000_0000 : 64'h0000_0000_9010_0000;
    agent.requester = host ? 16'h0100 : 16'h0208;
    agent.valid_segments = VALID_SEGMENTS;
    agent.drive_defaults(host ? 8'h12 : 8'h34, host ? 5'd3 : 5'd0);
  endfunction
endmodule
