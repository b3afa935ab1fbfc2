// Unit testbench of both sides' doorbells and MSI-X and the shared scratchpads

`include "ipn_defs.vh"

module tb;

  import doorbell_model_pkg::*;

  localparam int Host = 0;
  localparam int Secure = 1;
  localparam int OffsetWidth = `IPN_BAR0_OFFSET_W - 2;
  localparam int IndexWidth = $clog2(`IPN_SCRATCHPADS);
  localparam int RingDw = `IPN_BAR0_DB_RING / 4;
  localparam int DropCountDw = `IPN_BAR0_DROP_COUNT / 4;

  // Clock and resets
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic port_rst_n[2] = '{1'b1, 1'b1};
  wire side_rst_n[2];

  always #2 clk = ~clk;

  assign side_rst_n[Host]   = rst_n & port_rst_n[Host];
  assign side_rst_n[Secure] = rst_n & port_rst_n[Secure];

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals, index 0 for port H and 1 for port S
  logic                           reg_wr_valid     [2];
  logic [        OffsetWidth-1:0] reg_wr_offset    [2];
  logic [                   63:0] reg_wr_data      [2];
  logic [                    7:0] reg_wr_be        [2];
  logic                           ring_valid       [2];
  logic [     `IPN_DOORBELLS-1:0] ring_bits        [2];
  logic                           bar0_rd_valid    [2];
  logic [        OffsetWidth-1:0] bar0_rd_offset   [2];
  wire  [                   63:0] bar0_rd_data     [2];
  wire                            scratch_wr_valid [2];
  wire  [         IndexWidth-1:0] scratch_wr_index [2];
  wire  [                   63:0] scratch_wr_data  [2];
  wire  [                    7:0] scratch_wr_be    [2];
  wire  [`IPN_SCRATCHPADS*32-1:0] scratch_rd_data;
  logic                           cfg_msix_en      [2];
  logic                           cfg_msix_mask    [2];
  logic                           cfg_bus_master_en[2];
  logic                           oneway_blocked   [2];
  wire                            msix_valid       [2];
  logic                           msix_ready       [2];
  wire  [        `IPN_ADDR_W-1:0] msix_addr        [2];
  wire  [                   31:0] msix_data        [2];

  ipn_doorbell #(
      .SIDE(`IPN_SIDE_ID_HOST)
  ) u_host (
      .clk              (clk),
      .rst_n            (side_rst_n[Host]),
      .reg_wr_valid     (reg_wr_valid[Host]),
      .reg_wr_offset    (reg_wr_offset[Host]),
      .reg_wr_data      (reg_wr_data[Host]),
      .reg_wr_be        (reg_wr_be[Host]),
      .ring_valid       (ring_valid[Host]),
      .ring_bits        (ring_bits[Host]),
      .bar0_rd_valid    (bar0_rd_valid[Host]),
      .bar0_rd_offset   (bar0_rd_offset[Host]),
      .bar0_rd_data     (bar0_rd_data[Host]),
      .scratch_wr_valid (scratch_wr_valid[Host]),
      .scratch_wr_index (scratch_wr_index[Host]),
      .scratch_wr_data  (scratch_wr_data[Host]),
      .scratch_wr_be    (scratch_wr_be[Host]),
      .scratch_rd_data  (scratch_rd_data),
      .cfg_msix_en      (cfg_msix_en[Host]),
      .cfg_msix_mask    (cfg_msix_mask[Host]),
      .cfg_bus_master_en(cfg_bus_master_en[Host]),
      .oneway_blocked   (oneway_blocked[Host]),
      .msix_valid       (msix_valid[Host]),
      .msix_ready       (msix_ready[Host]),
      .msix_addr        (msix_addr[Host]),
      .msix_data        (msix_data[Host])
  );

  ipn_doorbell #(
      .SIDE(`IPN_SIDE_ID_SECURE)
  ) u_secure (
      .clk              (clk),
      .rst_n            (side_rst_n[Secure]),
      .reg_wr_valid     (reg_wr_valid[Secure]),
      .reg_wr_offset    (reg_wr_offset[Secure]),
      .reg_wr_data      (reg_wr_data[Secure]),
      .reg_wr_be        (reg_wr_be[Secure]),
      .ring_valid       (ring_valid[Secure]),
      .ring_bits        (ring_bits[Secure]),
      .bar0_rd_valid    (bar0_rd_valid[Secure]),
      .bar0_rd_offset   (bar0_rd_offset[Secure]),
      .bar0_rd_data     (bar0_rd_data[Secure]),
      .scratch_wr_valid (scratch_wr_valid[Secure]),
      .scratch_wr_index (scratch_wr_index[Secure]),
      .scratch_wr_data  (scratch_wr_data[Secure]),
      .scratch_wr_be    (scratch_wr_be[Secure]),
      .scratch_rd_data  (scratch_rd_data),
      .cfg_msix_en      (cfg_msix_en[Secure]),
      .cfg_msix_mask    (cfg_msix_mask[Secure]),
      .cfg_bus_master_en(cfg_bus_master_en[Secure]),
      .oneway_blocked   (oneway_blocked[Secure]),
      .msix_valid       (msix_valid[Secure]),
      .msix_ready       (msix_ready[Secure]),
      .msix_addr        (msix_addr[Secure]),
      .msix_data        (msix_data[Secure])
  );

  ipn_scratchpad u_scratchpad (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_scratch_wr_valid  (scratch_wr_valid[Host]),
      .host_scratch_wr_index  (scratch_wr_index[Host]),
      .host_scratch_wr_data   (scratch_wr_data[Host]),
      .host_scratch_wr_be     (scratch_wr_be[Host]),
      .secure_scratch_wr_valid(scratch_wr_valid[Secure]),
      .secure_scratch_wr_index(scratch_wr_index[Secure]),
      .secure_scratch_wr_data (scratch_wr_data[Secure]),
      .secure_scratch_wr_be   (scratch_wr_be[Secure]),
      .scratch_rd_data        (scratch_rd_data)
  );

  // ------------------------------------------------------------------
  // Reference models and comparison

  side_model    models              [2];
  scratch_model scratch;

  int           errors = 0;
  int           checks = 0;
  int           accepted            [2] [Vectors];
  int           both_wrote_byte = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  initial begin
    models[Host] = new("H");
    models[Secure] = new("S");
    scratch = new();
    scratch.reset();
  end

  // Outputs are compared with the models before each edge, then the models take the edge.
  // The first edge is a reset edge, and the outputs before it are the random start state.
  bit started = 1'b0;

  always @(posedge clk) begin
    bit [Scratchpads*32-1:0] scratch_before;

    for (int s = 0; s < 2 && started; s++) begin
      automatic side_model model = models[s];
      checks++;
      if (msix_valid[s] !== model.msix_valid) begin
        fail($sformatf("side %0d msix_valid %b, model %b", s, msix_valid[s], model.msix_valid));
      end else if (model.msix_valid && (msix_addr[s] !== model.msix_addr ||
                                          msix_data[s] !== model.msix_data)) begin
        fail($sformatf(
             "side %0d vector %0d message 0x%0h/0x%0h, model 0x%0h/0x%0h",
             s,
             model.msix_vector,
             msix_addr[s],
             msix_data[s],
             model.msix_addr,
             model.msix_data
             ));
      end
      if (model.read_valid) begin
        checks++;
        if (bar0_rd_data[s] !== model.read_data) begin
          fail($sformatf(
               "side %0d read data 0x%016h, model 0x%016h", s, bar0_rd_data[s], model.read_data));
        end
      end
      if (side_rst_n[s] && model.msix_valid && msix_ready[s]) begin
        accepted[s][model.msix_vector]++;
      end
    end
    checks++;
    if (started && scratch_rd_data !== scratch.flat()) begin
      fail($sformatf("scratchpads 0x%0h, model 0x%0h", scratch_rd_data, scratch.flat()));
    end

    scratch_before = scratch.flat();
    if (!rst_n) begin
      scratch.reset();
    end else begin
      if (reg_wr_valid[Host] && reg_wr_valid[Secure] &&
          reg_wr_offset[Host] == reg_wr_offset[Secure] &&
          (reg_wr_be[Host] & reg_wr_be[Secure]) != 0 &&
          reg_wr_offset[Host] >= ScratchDw && reg_wr_offset[Host] < ScratchDw + Scratchpads) begin
        both_wrote_byte++;
      end
      scratch.apply(side_rst_n[Host] && reg_wr_valid[Host], reg_wr_offset[Host], reg_wr_data[Host],
                    reg_wr_be[Host], side_rst_n[Secure] && reg_wr_valid[Secure],
                    reg_wr_offset[Secure], reg_wr_data[Secure], reg_wr_be[Secure]);
    end
    for (int s = 0; s < 2; s++) begin
      models[s].step(!side_rst_n[s], reg_wr_valid[s], reg_wr_offset[s], reg_wr_data[s],
                     reg_wr_be[s], ring_valid[s], ring_bits[s], bar0_rd_valid[s], bar0_rd_offset[s],
                     scratch_before, cfg_msix_en[s], cfg_msix_mask[s], cfg_bus_master_en[s],
                     oneway_blocked[s], msix_ready[s]);
    end
    started = 1'b1;
  end

  // ------------------------------------------------------------------
  // Drivers

  int ready_percent[2] = '{100, 100};

  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) msix_ready[s] = ($urandom_range(99) < ready_percent[s]);
  end

  // Fields of idle inputs are scrambled, so a unit that looks at them without valid fails
  task automatic idle_inputs();
    for (int s = 0; s < 2; s++) begin
      reg_wr_valid[s]   = 1'b0;
      reg_wr_offset[s]  = $urandom();
      reg_wr_data[s]    = {$urandom(), $urandom()};
      reg_wr_be[s]      = $urandom();
      ring_valid[s]     = 1'b0;
      ring_bits[s]      = $urandom();
      bar0_rd_valid[s]  = 1'b0;
      bar0_rd_offset[s] = $urandom();
    end
  endtask

  task automatic tick(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  function automatic void set_write(input int s, input int offset, input bit [63:0] data,
                                    input bit [7:0] be);
    reg_wr_valid[s]  = 1'b1;
    reg_wr_offset[s] = offset;
    reg_wr_data[s]   = data;
    reg_wr_be[s]     = be;
  endfunction

  function automatic void set_read(input int s, input int offset);
    bar0_rd_valid[s]  = 1'b1;
    bar0_rd_offset[s] = offset;
  endfunction

  function automatic void set_ring(input int s, input bit [31:0] bits);
    ring_valid[s] = 1'b1;
    ring_bits[s]  = bits;
  endfunction

  task automatic write(input int s, input int offset, input bit [63:0] data,
                       input bit [7:0] be = 8'h0F);
    set_write(s, offset, data, be);
    tick();
  endtask

  task automatic read(input int s, input int offset);
    set_read(s, offset);
    tick();
  endtask

  task automatic ring(input int s, input bit [31:0] bits);
    set_ring(s, bits);
    tick();
  endtask

  task automatic enable_port(input int s, input bit enable);
    cfg_msix_en[s] = enable;
    cfg_msix_mask[s] = !enable;
    cfg_bus_master_en[s] = enable;
    oneway_blocked[s] = 1'b0;
  endtask

  // Every entry gets an address and data that name the side and vector
  task automatic program_table(input int s, input bit unmask);
    for (int v = 0; v < Vectors; v++) begin
      write(s, TableDw + 4 * v, {32'hA000_0000 | (s << 16) | v, 32'hFEE0_0000 | (v << 4)}, 8'hFF);
      write(s, TableDw + 4 * v + 2, {31'd0, !unmask, 32'h5000_0000 | (s << 8) | v}, 8'hFF);
    end
  endtask

  task automatic read_all(input int s);
    read(s, StatusDw);
    read(s, MaskDw);
    read(s, PbaDw);
    read(s, PbaDw + 1);
  endtask

  task automatic expect_count(input string what, input int got, input int want);
    checks++;
    if (got != want) fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  task automatic clear_counts();
    foreach (accepted[s, v]) accepted[s][v] = 0;
  endtask

  // ------------------------------------------------------------------
  // Directed tests

  // Each bit rung with its doorbell unmasked, then rung masked and unmasked by software
  task automatic test_every_doorbell();
    for (int s = 0; s < 2; s++) begin
      enable_port(s, 1);
      program_table(s, 1);
      write(s, MaskDw, 0);
      tick(4);
      clear_counts();
      for (int n = 0; n < Doorbells; n++) begin
        ring(s, 32'd1 << n);
        tick($urandom_range(2));
      end
      tick(10);
      read_all(s);
      write(s, StatusDw, 32'hFFFF_FFFF);
      write(s, MaskDw, 32'hFFFF_FFFF);
      for (int n = 0; n < Doorbells; n++) ring(s, 32'd1 << n);
      tick(4);
      read_all(s);
      for (int n = 0; n < Doorbells; n++) begin
        write(s, MaskDw, 32'(64'hFFFF_FFFF << (n + 1)), 8'h0F);
      end
      tick(80);
      for (int v = 0; v < Vectors; v++) begin
        expect_count($sformatf("side %0d vector %0d messages", s, v), accepted[s][v], 2);
      end
      write(s, StatusDw, 32'hFFFF_FFFF);
      read_all(s);
    end
  endtask

  // A ring and a clear of the same bit meet, with the doorbell masked and unmasked
  task automatic test_ring_clear_same_cycle();
    for (int s = 0; s < 2; s++) begin
      for (int round = 0; round < 16; round++) begin
        bit [31:0] bits = $urandom();
        write(s, MaskDw, $urandom());
        set_ring(s, bits);
        set_write(s, StatusDw, {$urandom(), bits | $urandom()}, 8'h0F);
        tick();
        read(s, StatusDw);
        // a ring that meets the unmask of its own bit
        write(s, MaskDw, 32'hFFFF_FFFF);
        set_ring(s, bits);
        set_write(s, MaskDw, {$urandom(), ~bits}, 8'h0F);
        tick();
        read(s, StatusDw);
        write(s, StatusDw, 32'hFFFF_FFFF);
        // the unmask and the status clear in one two-DW write
        write(s, MaskDw, 32'hFFFF_FFFF);
        ring(s, bits);
        write(s, StatusDw, {~bits, bits & $urandom()}, 8'hFF);
        tick(40);
        read_all(s);
        write(s, StatusDw, 32'hFFFF_FFFF);
      end
    end
  endtask

  task automatic test_scratch_both_sides();
    for (int round = 0; round < 200; round++) begin
      int word = $urandom_range(Scratchpads - 1);
      bit pair = ($urandom_range(2) == 0);
      int offset = ScratchDw + (pair ? (word & ~1) : word);
      bit [7:0] host_be = pair ? {4'($urandom_range(
          1, 15
      )), 4'($urandom_range(
          1, 15
      ))} : {4'd0, 4'($urandom())};
      bit [7:0] secure_be = pair ? {4'($urandom_range(
          1, 15
      )), 4'($urandom_range(
          1, 15
      ))} : {4'd0, 4'($urandom())};
      set_write(Host, offset, {$urandom(), $urandom()}, host_be);
      set_write(Secure, offset + ((!pair && $urandom_range(3) == 0) ? 1 : 0), {
                $urandom(), $urandom()}, secure_be);
      set_read(Host, ScratchDw + $urandom_range(Scratchpads - 1));
      tick();
      set_read(Secure, offset);
      set_read(Host, offset + 1);
      tick();
    end
  endtask

  // Rings on a masked vector leave one message once it is unmasked
  task automatic test_masked_then_unmasked();
    for (int s = 0; s < 2; s++) begin
      enable_port(s, 1);
      program_table(s, 1);
      write(s, MaskDw, 0);
      tick(4);
      for (int round = 0; round < 8; round++) begin
        int v = $urandom_range(Vectors - 1);
        clear_counts();
        write(s, TableDw + 4 * v + 3, 1);
        repeat ($urandom_range(
            1, 4
        )) begin
          ring(s, 32'd1 << v);
          tick($urandom_range(3));
        end
        tick(6);
        read(s, PbaDw);
        read(s, TableDw + 4 * v + 2);
        expect_count("messages of a masked vector", accepted[s][v], 0);
        write(s, TableDw + 4 * v + 3, 0);
        tick(10);
        read(s, PbaDw);
        expect_count("messages after the unmask", accepted[s][v], 1);
        write(s, StatusDw, 32'hFFFF_FFFF);
      end
      // a mask write and a ring in one cycle decide on the old mask
      for (int round = 0; round < 8; round++) begin
        int v = $urandom_range(Vectors - 1);
        bit old_mask = round[0];
        write(s, TableDw + 4 * v + 3, old_mask);
        tick(4);
        clear_counts();
        set_write(s, TableDw + 4 * v + 2, {31'd0, !old_mask, $urandom()}, 8'h1F);
        set_ring(s, 32'd1 << v);
        tick();
        tick(6);
        read(s, PbaDw);
        write(s, TableDw + 4 * v + 3, 0);
        tick(6);
        expect_count("messages after a mask write met a ring", accepted[s][v], 1);
        write(s, StatusDw, 32'hFFFF_FFFF);
      end
    end
  endtask

  // Vectors left pending by each port condition go once it is restored, lowest first
  task automatic test_port_conditions();
    for (int s = 0; s < 2; s++) begin
      enable_port(s, 1);
      program_table(s, 1);
      write(s, MaskDw, 0);
      tick(4);
      for (int condition = 0; condition < 4; condition++) begin
        bit [31:0] bits = $urandom() | 32'h8000_0001;
        bit [31:0] early = $urandom() & ~bits;
        clear_counts();

        // vectors already pending behind their own mask when the port condition drops
        for (int v = 0; v < Vectors; v++) begin
          if (early[v]) write(s, TableDw + 4 * v + 3, 1);
        end
        ring(s, early);
        tick(4);
        case (condition)
          0: cfg_msix_mask[s] = 1'b1;
          1: cfg_msix_en[s] = 1'b0;
          2: cfg_bus_master_en[s] = 1'b0;
          default: oneway_blocked[s] = 1'b1;
        endcase
        tick();
        if (condition == 3) begin
          // a blocked side takes no ring, so unmask events make the vectors owed
          write(s, MaskDw, 32'hFFFF_FFFF);
          ring(s, bits);
          oneway_blocked[s] = 1'b0;
          ring(s, bits);
          oneway_blocked[s] = 1'b1;
          write(s, MaskDw, 0);
        end else begin
          ring(s, bits);
          ring(s, bits);
        end
        for (int v = 0; v < Vectors; v++) begin
          if (early[v]) write(s, TableDw + 4 * v + 3, 0);
        end
        tick(10);
        read_all(s);
        for (int v = 0; v < Vectors; v++) begin
          expect_count("messages while blocked", accepted[s][v], 0);
        end
        enable_port(s, 1);
        tick(90);
        read_all(s);
        for (int v = 0; v < Vectors; v++) begin
          expect_count($sformatf("messages after condition %0d, vector %0d", condition, v),
                       accepted[s][v], bits[v] | early[v]);
        end
        write(s, StatusDw, 32'hFFFF_FFFF);
      end
    end
  endtask

  // Every table DW and pair written and read back with random byte enables
  task automatic test_table_widths();
    for (int s = 0; s < 2; s++) begin
      for (int offset = TableDw; offset < TableDw + 4 * Vectors; offset++) begin
        write(s, offset, {$urandom(), $urandom()}, {4'd0, 4'($urandom())});
        read(s, offset);
        if (offset % 2 == 0) begin
          write(s, offset, {$urandom(), $urandom()}, {
                4'($urandom_range(1, 15)), 4'($urandom_range(1, 15))});
          read(s, offset);
          read(s, offset + 1);
        end
      end
      for (int offset = TableDw - 2; offset < TableDw + 4 * Vectors + 2; offset++) begin
        set_read(s, offset);
        set_read(1 - s, $urandom_range(TableDw, TableDw + 4 * Vectors - 1));
        tick();
      end
      // read-only and unmapped DWs
      for (int i = 0; i < 8; i++) begin
        int offset;
        case (i)
          0: offset = RingDw;
          1: offset = DropCountDw;
          2: offset = PbaDw;
          3: offset = PbaDw + 1;
          4: offset = PbaDw + 2;
          5: offset = TableDw + 4 * Vectors;
          6: offset = ScratchDw + Scratchpads;
          default: offset = (1 << OffsetWidth) - 2;
        endcase
        write(s, offset, {$urandom(), $urandom()}, 8'hFF);
        write(s, offset, {$urandom(), $urandom()}, 8'h0F);
        read(s, offset);
        read(s, offset + 1);
      end
      program_table(s, 1);
    end
  endtask

  // Many owed vectors drained through a slow and then a stopped egress
  task automatic test_backpressure();
    for (int s = 0; s < 2; s++) begin
      enable_port(s, 1);
      write(s, MaskDw, 0);
      ready_percent[s] = 10;
      for (int round = 0; round < 40; round++) begin
        ring(s, $urandom() & $urandom());
        tick($urandom_range(6));
        if ($urandom_range(3) == 0) write(s, StatusDw, $urandom());
      end
      ready_percent[s] = 0;
      for (int round = 0; round < 20; round++) begin
        ring(s, $urandom());
        if ($urandom_range(3) == 0)
          write(s, TableDw + 4 * $urandom_range(Vectors - 1) + 3, $urandom());
      end
      tick(30);
      read_all(s);
      ready_percent[s] = 100;
      for (int v = 0; v < Vectors; v++) write(s, TableDw + 4 * v + 3, 0);
      tick(120);
      write(s, StatusDw, 32'hFFFF_FFFF);
    end
  endtask

  // A port reset with rings, owed vectors and a held message, and accesses right after it
  task automatic test_port_reset();
    for (int s = 0; s < 2; s++) begin
      for (int round = 0; round < 4; round++) begin
        bit [31:0] scratch_value = $urandom();
        enable_port(0, 1);
        enable_port(1, 1);
        program_table(s, 1);
        write(s, MaskDw, 0);
        write(s, ScratchDw + round, scratch_value, 8'h0F);
        write(s, TableDw + 4 * 3 + 3, 1);
        ready_percent[s] = 0;
        ring(s, $urandom() | 32'h0000_000F);
        set_ring(1 - s, $urandom());
        ring(s, $urandom());
        tick(3);
        // traffic on both sides while the reset starts
        repeat ($urandom_range(
            1, 3
        )) begin
          set_ring(s, $urandom());
          set_ring(1 - s, $urandom());
          set_write(1 - s, ScratchDw + $urandom_range(Scratchpads - 1), $urandom(), 8'h0F);
          tick();
        end
        port_rst_n[s] = 1'b0;
        set_write(1 - s, MaskDw, 0, 8'h0F);
        set_ring(1 - s, $urandom());
        tick($urandom_range(1, 5));
        port_rst_n[s] = 1'b1;
        ready_percent[s] = 100;
        case (round)
          0: set_read(s, PbaDw);
          1: set_read(s, TableDw + 4 * $urandom_range(Vectors - 1) + 3);
          2: set_write(s, MaskDw, 0, 8'h0F);
          default: set_ring(s, 32'hFFFF_FFFF);
        endcase
        set_read(1 - s, ScratchDw + round);
        tick();
        read_all(s);
        read(s, ScratchDw + round);
        tick(40);
        write(s, StatusDw, 32'hFFFF_FFFF);
        write(1 - s, StatusDw, 32'hFFFF_FFFF);
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Random traffic

  typedef struct {
    int        due;
    bit [31:0] bits;
  } ring_t;

  ring_t ring_queue[2][$];

  function automatic int random_offset();
    int draw = $urandom_range(99);
    if (draw < 30) return $urandom_range(3);
    if (draw < 55) return ScratchDw + $urandom_range(Scratchpads - 1);
    if (draw < 85) return TableDw + $urandom_range(4 * Vectors - 1);
    if (draw < 92) return PbaDw + $urandom_range(1);
    return $urandom_range((1 << OffsetWidth) - 1);
  endfunction

  function automatic bit [7:0] random_be(input bit pair);
    if (pair) return {4'($urandom_range(1, 15)), 4'($urandom_range(1, 15))};
    return {4'd0, ($urandom_range(9) == 0) ? 4'd0 : 4'($urandom_range(1, 15))};
  endfunction

  task automatic test_random(input int cycles);
    int reset_left[2] = '{0, 0};
    for (int s = 0; s < 2; s++) begin
      enable_port(s, 1);
      program_table(s, 1);
      ring_queue[s].delete();
    end
    for (int count = 0; count < cycles; count++) begin
      for (int s = 0; s < 2; s++) begin
        int other = 1 - s;
        bit first_after_reset = 1'b0;

        // port resets
        if (reset_left[s] > 0) begin
          reset_left[s]--;
          if (reset_left[s] == 0) begin
            port_rst_n[s] = 1'b1;
            first_after_reset = 1'b1;
          end
        end else if ($urandom_range(1999) == 0) begin
          port_rst_n[s] = 1'b0;
          reset_left[s] = $urandom_range(1, 6);
          ring_queue[s].delete();
        end
        if (!port_rst_n[s]) continue;

        // port conditions
        if ($urandom_range(59) == 0) cfg_msix_mask[s] = ($urandom_range(3) == 0);
        if ($urandom_range(79) == 0) cfg_msix_en[s] = ($urandom_range(4) != 0);
        if ($urandom_range(79) == 0) cfg_bus_master_en[s] = ($urandom_range(4) != 0);
        if ($urandom_range(149) == 0) oneway_blocked[s] = ($urandom_range(5) == 0);
        if ($urandom_range(99) == 0)
          ready_percent[s] = $urandom_range(3) == 0 ? 0 : $urandom_range(10, 100);

        // register writes, with rings toward the other side
        if (first_after_reset || $urandom_range(99) < 35) begin
          int offset = random_offset();
          bit pair = (offset % 2 == 0) && ($urandom_range(2) == 0);
          bit [63:0] data = {$urandom(), $urandom()};
          bit [7:0] be = random_be(pair);
          if (offset == MaskDw || offset == StatusDw) data &= {$urandom(), $urandom()};
          // vector control DWs mostly unmask, so that messages flow
          if (offset >= TableDw && offset < TableDw + 4 * Vectors && offset % 4 == 3) begin
            data[0] = ($urandom_range(3) == 0);
          end
          if (pair && offset >= TableDw && offset < TableDw + 4 * Vectors && offset % 4 == 2) begin
            data[32] = ($urandom_range(3) == 0);
          end
          set_write(s, offset, data, be);
          if (offset == RingDw && port_rst_n[other]) begin
            ring_t item;
            item.due  = count + $urandom_range(2, 12);
            item.bits = data[31:0] & bytes_of(be[3:0]);
            ring_queue[other].push_back(item);
          end
        end

        // rings from the other side, queued or random
        if (ring_queue[s].size() != 0 && ring_queue[s][0].due <= count) begin
          set_ring(s, ring_queue[s].pop_front().bits);
        end else if ($urandom_range(99) < 12) begin
          set_ring(s, ($urandom_range(3) == 0) ? $urandom() : 32'd1 << $urandom_range(31));
        end

        if (first_after_reset || $urandom_range(99) < 40) begin
          set_read(s, random_offset());
        end
      end
      tick();
    end
    port_rst_n[Host]   = 1'b1;
    port_rst_n[Secure] = 1'b1;
    for (int s = 0; s < 2; s++) begin
      enable_port(s, 1);
      ready_percent[s] = 100;
    end
    tick(100);
  endtask

  // ------------------------------------------------------------------
  // Sequence

  int random_cycles = 40000;

  initial begin
    void'($value$plusargs("cycles=%d", random_cycles));
    for (int s = 0; s < 2; s++) enable_port(s, 0);
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle_inputs();

    $display("-- reset values at cycle %0d", cycle);
    read_all(Host);
    read_all(Secure);
    for (int offset = TableDw; offset < TableDw + 4 * Vectors; offset += 2) begin
      set_read(Host, offset);
      set_read(Secure, offset);
      tick();
    end

    $display("-- every doorbell at cycle %0d", cycle);
    test_every_doorbell();
    $display("-- ring and clear in one cycle at cycle %0d", cycle);
    test_ring_clear_same_cycle();
    $display("-- scratchpads from both sides at cycle %0d", cycle);
    test_scratch_both_sides();
    $display("-- masked then unmasked at cycle %0d", cycle);
    test_masked_then_unmasked();
    $display("-- port conditions at cycle %0d", cycle);
    test_port_conditions();
    $display("-- table widths at cycle %0d", cycle);
    test_table_widths();
    $display("-- backpressure at cycle %0d", cycle);
    test_backpressure();
    $display("-- port reset at cycle %0d", cycle);
    test_port_reset();
    $display("-- random at cycle %0d", cycle);
    test_random(random_cycles / 2);

    // a global reset clears the scratchpads too
    rst_n = 1'b0;
    tick(2);
    rst_n = 1'b1;
    read(Host, ScratchDw);
    $display("-- random after a global reset at cycle %0d", cycle);
    test_random(random_cycles / 2);

    report();
    $finish;
  end

  task automatic report();
    int covered = 1;
    for (int s = 0; s < 2; s++) begin
      side_model model = models[s];
      $display("side %0d: %0d events, %0d blocked, %0d sent, %0d after pending, %0d held cycles",
               s, model.events, model.events_pending, model.sent, model.sent_after_pending,
               model.held_cycles);
      $display("side %0d: %0d ring+clear, %0d unmask events, %0d ring+unmask, %0d mask write+event",
               s, model.ring_clear_same_cycle, model.unmask_events, model.ring_unmask_same_cycle,
               model.table_mask_event_same_cycle);
      if (model.events == 0 || model.events_pending == 0 || model.sent_after_pending == 0 ||
          model.held_cycles == 0 || model.ring_clear_same_cycle == 0 ||
          model.unmask_events == 0 || model.ring_unmask_same_cycle == 0 ||
          model.table_mask_event_same_cycle == 0) begin
        covered = 0;
      end
    end
    $display("both sides wrote one scratchpad byte %0d times", both_wrote_byte);
    if (both_wrote_byte == 0) covered = 0;
    if (!covered) fail("a scenario was never reached");
    if (errors == 0 && checks > 10000) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
  endtask

  initial begin
    #20_000_000;
    $display("TEST FAILED (time-out at cycle %0d)", cycle);
    $finish;
  end

endmodule
