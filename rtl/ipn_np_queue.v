// Non-posted queue of one direction: translated reads in arrival order.
// Reads are written into a 32-entry RAM and the oldest one is read ahead into the RAM's
// output register, which the splitter sees as the head. The queue never refuses a push,
// because the 32 non-posted header credits bound what the requester can send. A reset of
// the requester's port empties it at once.

`include "ipn_defs.vh"

module ipn_np_queue (
    input wire clk,
    input wire req_rst_n,

    input wire                      push_valid,
    // addresses are DW aligned, so bits 1:0 are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `IPN_ADDR_W-1:0] push_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `IPN_LEN_W-1:0] push_length,
    input wire [     `IPN_BE_W-1:0] push_first_be,
    input wire [     `IPN_BE_W-1:0] push_last_be,
    input wire [    `IPN_RID_W-1:0] push_requester_id,
    input wire [`IPN_REQ_TAG_W-1:0] push_tag,
    input wire [     `IPN_TC_W-1:0] push_tc,
    input wire [   `IPN_ATTR_W-1:0] push_attr,
    input wire [    `IPN_SEQ_W-1:0] push_stamp,
    input wire                      push_window,
    input wire                      push_epoch,

    output wire                      head_valid,
    output wire [   `IPN_ADDR_W-1:0] head_addr,
    output wire [    `IPN_LEN_W-1:0] head_length,
    output wire [     `IPN_BE_W-1:0] head_first_be,
    output wire [     `IPN_BE_W-1:0] head_last_be,
    output wire [    `IPN_RID_W-1:0] head_requester_id,
    output wire [`IPN_REQ_TAG_W-1:0] head_tag,
    output wire [     `IPN_TC_W-1:0] head_tc,
    output wire [   `IPN_ATTR_W-1:0] head_attr,
    output wire [    `IPN_SEQ_W-1:0] head_stamp,
    output wire                      head_window,
    output wire                      head_epoch,
    input  wire                      head_pop,

    output wire [`IPN_WINDOWS-1:0] window_busy,
    output wire [`IPN_NPQ_IDX_W:0] count
);

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;
  localparam integer PointerWidth = `IPN_NPQ_IDX_W;
  localparam integer CountWidth = `IPN_NPQ_IDX_W + 1;
  localparam integer AddrStored = `IPN_ADDR_W - 2;
  localparam integer EntryWidth = AddrStored + `IPN_LEN_W + 2 * `IPN_BE_W + `IPN_RID_W +
      `IPN_REQ_TAG_W + `IPN_TC_W + `IPN_ATTR_W + `IPN_SEQ_W + 2;

  // Entry RAM
  wire                    write_enable;
  wire [  EntryWidth-1:0] write_word;
  wire                    read_enable;
  wire [PointerWidth-1:0] read_addr;
  wire [  EntryWidth-1:0] read_word;

  reg  [PointerWidth-1:0] write_ptr_reg;
  reg  [PointerWidth-1:0] read_ptr_reg;

  assign write_enable = push_valid && req_rst_n;
  assign write_word = {
    push_addr[`IPN_ADDR_W-1:2],
    push_length,
    push_first_be,
    push_last_be,
    push_requester_id,
    push_tag,
    push_tc,
    push_attr,
    push_stamp,
    push_window,
    push_epoch
  };

  ipn_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(EntryWidth)
  ) u_entries (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_ptr_reg),
      .wr_data(write_word),
      .rd_en  (read_enable),
      .rd_addr(read_addr),
      .rd_data(read_word)
  );

  // Read ahead into the head
  // Only entries written in an earlier cycle are read, so a read never meets its own write.
  reg  [CountWidth-1:0] stored_count_reg;
  reg                   head_valid_reg;
  wire                  head_taken;

  assign head_taken  = head_pop && head_valid_reg;
  assign read_enable = req_rst_n && (stored_count_reg != 0) && (!head_valid_reg || head_taken);
  assign read_addr   = read_ptr_reg;

  always @(posedge clk) begin
    if (!req_rst_n) begin
      write_ptr_reg    <= {PointerWidth{1'b0}};
      read_ptr_reg     <= {PointerWidth{1'b0}};
      stored_count_reg <= {CountWidth{1'b0}};
      head_valid_reg   <= 1'b0;
    end else begin
      if (write_enable) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (read_enable) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (write_enable && !read_enable) begin
        stored_count_reg <= stored_count_reg + 1'b1;
      end else if (!write_enable && read_enable) begin
        stored_count_reg <= stored_count_reg - 1'b1;
      end
      if (read_enable) begin
        head_valid_reg <= 1'b1;
      end else if (head_taken) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  wire [AddrStored-1:0] head_addr_stored;

  assign {head_addr_stored, head_length, head_first_be, head_last_be, head_requester_id, head_tag,
          head_tc, head_attr, head_stamp, head_window, head_epoch} = read_word;

  assign head_addr = {head_addr_stored, 2'b00};
  assign head_valid = head_valid_reg;

  // Reads queued per window, head included
  genvar window;
  generate
    for (window = 0; window < `IPN_WINDOWS; window = window + 1) begin : g_window
      localparam reg [0:0] Id = window;

      reg  [CountWidth-1:0] window_count_reg;
      wire                  enter;
      wire                  leave;

      assign enter = write_enable && (push_window == Id);
      assign leave = head_taken && (head_window == Id);

      always @(posedge clk) begin
        if (!req_rst_n) begin
          window_count_reg <= {CountWidth{1'b0}};
        end else if (enter && !leave) begin
          window_count_reg <= window_count_reg + 1'b1;
        end else if (!enter && leave) begin
          window_count_reg <= window_count_reg - 1'b1;
        end
      end

      assign window_busy[window] = window_count_reg != 0;
    end
  endgenerate

  assign count = stored_count_reg + {{(CountWidth - 1) {1'b0}}, head_valid_reg};

endmodule
