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

  // Registers
  localparam bit [15:0] COMMIT = 16'h0010;
  localparam bit [15:0] COMMIT_STATUS = 16'h0014;
  localparam bit [15:0] PACER_CREDITS = 16'h0028;
  localparam bit [15:0] PACER_INTERVAL = 16'h002C;
  localparam bit [15:0] CONTAIN_STATUS = 16'h0030;
  localparam bit [15:0] CONTAIN_MASK = 16'h0034;
  localparam bit [15:0] IRQ_STATUS = 16'h0040;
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

  virtual ipn_port_if host_vif, secure_vif;
  iso_agent x_agent, y_agent;
  iso_rng mix_rng;
  int reset_until;
  int next_change;

  // Counts taken at the divergence cycle
  int x_posted_at_div, x_np_at_div, x_ca_at_div, x_sc_at_div, x_sent_at_div, y_posted_at_div;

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

  task automatic read_counters();
    bit [31:0] value;
    string line = $sformatf("cycle %0d:", cycle);
    bit [15:0] x_base = counter_base(x_is_host);
    bit [15:0] y_base = counter_base(!x_is_host);
    axi_read(y_base + 16'h2C, value);
    line = {line, $sformatf(" y.OVERFLOW_DROP=%0d", value)};
    axi_read(y_base + 16'h04, value);
    line = {line, $sformatf(" y.FWD_POSTED=%0d", value)};
    axi_read(y_base + 16'h0C, value);
    line = {line, $sformatf(" y.DROP_POSTED=%0d", value)};
    axi_read(x_base + 16'h00, value);
    line = {line, $sformatf(" x.RX_TLP=%0d", value)};
    axi_read(x_base + 16'h04, value);
    line = {line, $sformatf(" x.FWD_POSTED=%0d", value)};
    axi_read(x_base + 16'h14, value);
    line = {line, $sformatf(" x.CA=%0d", value)};
    axi_read(x_base + 16'h28, value);
    line = {line, $sformatf(" x.OVERFLOW=%0d", value)};
    axi_read(CONTAIN_STATUS, value);
    line = {line, $sformatf(" CONTAIN_STATUS=0x%0h", value)};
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
    bit [31:0] value;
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
    // Only Unexpected Completion contains, and only the receiver sends completions. With the
    // reset mask X's own malformed TLPs would keep the bridge contained, and X's writes would
    // never fill the queue toward Y.
    at(RESET_END + 4);
    axi_write(CONTAIN_MASK, 32'h0001_0000);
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
    axi_write(COMMIT, 32'h1);
    $display("cycle %0d: one-way commit written", cycle);

    at(T_STATUS);
    check_commits(2);
    axi_read(LIVE + MODE, value);
    if (value != mode_value) fail($sformatf("live MODE 0x%0h, expected 0x%0h", value, mode_value));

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
      if (remap_next) begin
        automatic bit [63:0] target = direct_target(x_is_host, 1'b1);
        at(T_REMAP_STATUS);
        check_commits(3);
        axi_read(LIVE + shadow_base(x_is_host) + 16'h08, value);
        if (value != target[31:0]) fail($sformatf("live direct target 0x%08h after the remap", value));
      end
    end
  end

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
    case (mix_rng.range(0, 5))
      0: y_agent.vif.cfg_bus_master_en <= !y_agent.vif.cfg_bus_master_en;
      1: y_agent.vif.cfg_msix_en <= !y_agent.vif.cfg_msix_en;
      2: y_agent.vif.cfg_msix_mask <= !y_agent.vif.cfg_msix_mask;
      3: y_agent.vif.cfg_mps <= 3'(mix_rng.range(0, 5));
      4: y_agent.vif.cfg_bus <= 8'(mix_rng.next());
      default: y_agent.vif.cfg_mrrs <= 3'(mix_rng.range(0, 5));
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
      set_sender_weights(1'b0);
      x_agent.traffic_on = 1'b1;
    end
    if (cycle == T_X_FULL) set_sender_weights(1'b1);
    if (cycle == T_Y_TRAFFIC) begin
      y_agent.weight[K_WRITE_DIRECT] = 40;
      y_agent.weight[K_WRITE_LUT] = 30;
      y_agent.weight[K_RING] = 5;
      y_agent.weight[K_SCRATCH] = 5;
      y_agent.weight[K_BAR0_READ] = 10;
      y_agent.weight[K_BAR0_WRITE] = 5;
      y_agent.traffic_on = 1'b1;
    end
    if (cycle == T_Y_QUIET) y_agent.traffic_on = 1'b0;
    if (cycle == T_DIV) begin
      x_posted_at_div = x_agent.received_posted;
      x_np_at_div = x_agent.received_np;
      x_ca_at_div = x_agent.received_ca;
      x_sc_at_div = x_agent.received_sc;
      x_sent_at_div = x_agent.sent_posted;
      y_posted_at_div = y_agent.received_posted;
      start_variant();
    end
    if (cycle >= T_DIV) run_variant();

    x_agent.step(cycle, mgmt.rst_n);
    y_agent.step(cycle, mgmt.rst_n);
  end

  // Trace of X's outputs

  function automatic void write_trace_header();
    $fdisplay(trace_file, "# isolation trace");
    $fdisplay(trace_file, "# x %s", side);
    $fdisplay(trace_file, "# variant %0d", variant);
    $fdisplay(trace_file, "# t_div %0d", T_DIV);
    $fdisplay(trace_file, "# t_end %0d", T_END);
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
    if (cycle == T_END) begin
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
    if (variant < 0 || variant > 7) $fatal(1, "+variant must be 0 to 7");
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
