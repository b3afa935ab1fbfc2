// Commits that make a port the one-way sender, as the management side sees them

// Follows the shadow and live MODE through the AXI writes and tells, per port, whether a commit
// that makes that port the sender is pending. The flip is the first cycle with irq high when
// IRQ_ENABLE was exactly 1 and irq low at the COMMIT write. Otherwise only a COMMIT_STATUS read
// that shows busy 0, or the next COMMIT write that is taken, ends the commit.
module ipn_tb_entry_watch (
    input logic clk,
    ipn_mgmt_if mgmt,
    output logic [1:0] entry_pending
);
  localparam logic [15:0] ADDR_COMMIT = 16'h0010;
  localparam logic [15:0] ADDR_COMMIT_STATUS = 16'h0014;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0044;
  localparam logic [15:0] ADDR_MODE = 16'h0480;

  logic [1:0] shadow_mode = 2'b00;
  logic [1:0] live_mode = 2'b00;
  logic [7:0] irq_enable = 8'h00;

  // The commit in progress, the MODE it commits and the port it makes the sender
  logic running = 1'b0;
  logic [1:0] running_mode = 2'b00;
  logic [1:0] running_entry = 2'b00;
  logic flip_on_irq = 1'b0;

  // The write and the read whose responses are still to come
  logic write_open = 1'b0;
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic read_open = 1'b0;
  logic [15:0] read_addr;

  logic write_accept;
  logic read_accept;
  logic write_okay;
  logic status_idle;

  assign write_accept = mgmt.awvalid && mgmt.awready && mgmt.wvalid && mgmt.wready;
  assign read_accept = mgmt.arvalid && mgmt.arready;
  assign write_okay = write_open && mgmt.bvalid && mgmt.bready && mgmt.bresp == 2'b00 &&
      write_strb == 4'hF;
  assign status_idle = read_open && mgmt.rvalid && mgmt.rready && mgmt.rresp == 2'b00 &&
      {read_addr[15:2], 2'b00} == ADDR_COMMIT_STATUS && !mgmt.rdata[0];

  // The flip cycle itself shows irq high, and ready must be high again in it
  assign entry_pending = running && !(flip_on_irq && mgmt.irq === 1'b1) ? running_entry : 2'b00;

  function automatic logic [1:0] entered_by(logic [1:0] shadow, logic [1:0] live);
    if (!shadow[0]) return 2'b00;
    if (live[0] && live[1] == shadow[1]) return 2'b00;
    return shadow[1] ? 2'b10 : 2'b01;
  endfunction

  always @(posedge clk) begin
    if (!mgmt.rst_n) begin
      shadow_mode <= 2'b00;
      live_mode <= 2'b00;
      irq_enable <= 8'h00;
      running <= 1'b0;
      running_entry <= 2'b00;
      flip_on_irq <= 1'b0;
      write_open <= 1'b0;
      read_open <= 1'b0;
    end else begin
      logic [1:0] live_now;
      logic done;

      live_now = live_mode;
      done = 1'b0;

      // End of the running commit
      if (running && flip_on_irq && mgmt.irq === 1'b1) begin
        live_now = running_mode;
        done = 1'b1;
      end else if (running && status_idle) begin
        if (!mgmt.rdata[1]) live_now = running_mode;
        done = 1'b1;
      end

      if (write_okay) begin
        case ({write_addr[15:2], 2'b00})
          ADDR_MODE: shadow_mode <= write_data[1:0];
          ADDR_IRQ_ENABLE: begin
            irq_enable <= write_data[7:0];
            if (write_data[7:0] != 8'h01) flip_on_irq <= 1'b0;
          end
          ADDR_COMMIT:
          if (write_data[0]) begin
            // A COMMIT write is taken only once the commit before it has ended. When no read
            // showed whether that one was refused, it is taken to have gone live.
            if (running && !done) live_now = running_mode;
            done = 1'b0;
            running <= 1'b1;
            running_mode <= shadow_mode;
            running_entry <= entered_by(shadow_mode, live_now);
            flip_on_irq <= irq_enable == 8'h01 && mgmt.irq !== 1'b1;
          end
          default: ;
        endcase
      end
      if (done) begin
        running <= 1'b0;
        running_entry <= 2'b00;
      end
      live_mode <= live_now;

      if (mgmt.bvalid && mgmt.bready) write_open <= 1'b0;
      if (write_accept) begin
        write_open <= 1'b1;
        write_addr <= mgmt.awaddr;
        write_data <= mgmt.wdata;
        write_strb <= mgmt.wstrb;
      end
      if (mgmt.rvalid && mgmt.rready) read_open <= 1'b0;
      if (read_accept) begin
        read_open <= 1'b1;
        read_addr <= mgmt.araddr;
      end
    end
  end
endmodule
