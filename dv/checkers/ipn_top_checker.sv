// Assertions on the BAR0 register writes of one port, which pass through the port's outbound
// posted queue and come back to its doorbell unit

`include "ipn_defs.vh"

module ipn_top_checker #(
    parameter integer SIDE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic oneway_live,
    input logic oneway_dir_live,
    input logic port_rst_n,
    input logic egress_rst_n,

    // translator writes and queue writes at the port's doorbell unit
    input logic xlate_reg_wr_valid,
    input logic queue_reg_wr_valid,

    // parser records of the port, in arrival order
    input logic                   req_valid,
    input logic                   req_posted,
    input logic                   req_np_overflow,
    input logic [`IPN_KIND_W-1:0] req_kind,
    input logic [ `IPN_SEQ_W-1:0] req_stamp,

    // the port's outbound queue
    input logic                        alloc_fire,
    input logic [      `IPN_SEQ_W-1:0] arrival_count,
    input logic                        rec_wr_valid,
    input logic [`IPN_PREC_KIND_W-1:0] rec_wr_kind,
    input logic [      `IPN_SEQ_W-1:0] rec_wr_seq,
    input logic [`IPN_BAR0_OFFSET_W-3:0] rec_wr_offset,
    input logic                        rec_fire,
    input logic                        queue_dropping,
    input logic                        registers_pending,

    // non-posted decisions and BAR0 reads of the port
    input logic                        np_valid,
    input logic [`IPN_NP_ACTION_W-1:0] np_action,
    input logic                        read_executed
);

  // The two sources of the port's register writes never meet
  a_register_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xlate_reg_wr_valid && queue_reg_wr_valid));

  // No register record is written into, left in or taken from the queue while the live set
  // has one-way mode on
  a_no_register_while_oneway :
  assert property (@(posedge clk) disable iff (!rst_n) oneway_live |-> !registers_pending);
  a_no_queue_write_while_oneway :
  assert property (@(posedge clk) disable iff (!rst_n) oneway_live |-> !queue_reg_wr_valid);

  // In the cycle the live set turns one-way with this port as the sender, its queue holds no
  // register record, and none is on its way there
  logic oneway_live_past;

  always_ff @(posedge clk) oneway_live_past <= rst_n && oneway_live;

  a_sender_clear_at_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      oneway_live && !oneway_live_past && (oneway_dir_live == SIDE[0]) |-> !registers_pending);

  // A BAR0 read executes only once every register write of its port that arrived before it
  // and waited as a record is in the registers, or has been discarded. A reset of the port
  // discards them all. A reset of the other port discards only the scratchpad writes among
  // them that were not fresh, and the others still leave the queue in arrival order, a cycle
  // after each has been decided. A scratchpad write is fresh when its start beat came after
  // the first cycle of the other port's last reset, so that it was allocated after the cycle
  // after that first cycle, and no further reset of the other port has started since.
  // Posted TLPs are numbered from reset without wrapping, and a record or a read takes the
  // number that its 8-bit sequence or stamp stands for among the last 256 arrivals.
  localparam int OffsetW = `IPN_BAR0_OFFSET_W - 2;
  localparam int ScratchFirstDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;
  localparam longint NoneFresh = longint'(1) << 62;

  typedef struct {
    longint mark;
    logic   flushed;
    logic   scratch;
    logic   fresh;
  } register_rec_t;

  longint arrivals;
  register_rec_t queued_registers[$];
  longint request_marks[$];
  longint read_marks[$];
  longint oldest_register;
  logic   register_waits;
  longint fresh_from;
  logic   egress_low_past;
  logic   egress_start_past;
  wire    egress_start = !egress_rst_n && !egress_low_past;

  // The distance back from the arrival count is taken in IPN_SEQ_W bits first, because a
  // cast would widen the subtraction and a wrapped count would come out negative
  function automatic longint unwrap(input logic [`IPN_SEQ_W-1:0] number);
    logic [`IPN_SEQ_W-1:0] behind;
    behind = arrival_count - number;
    return arrivals - longint'(behind);
  endfunction

  wire register_arrives = rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER);
  wire arriving_scratch = (rec_wr_offset >= ScratchFirstDw[OffsetW-1:0]) &&
      (rec_wr_offset < ScratchFirstDw[OffsetW-1:0] + `IPN_SCRATCHPADS);

  // First arrival that is fresh, known from the cycle after the first cycle of the reset
  always_ff @(posedge clk) begin
    egress_low_past   <= rst_n && !egress_rst_n;
    egress_start_past <= rst_n && egress_start;
    if (!rst_n) fresh_from <= 0;
    else if (egress_start) fresh_from <= NoneFresh;
    else if (egress_start_past) fresh_from <= arrivals + longint'(alloc_fire);
  end

  always_ff @(posedge clk) begin
    longint mark;
    if (!rst_n) begin
      arrivals <= 0;
      queued_registers.delete();
    end else begin
      arrivals <= arrivals + longint'(alloc_fire);
      if (queue_reg_wr_valid && (queued_registers.size() != 0)) begin
        void'(queued_registers.pop_front());
      end
      if (!port_rst_n) begin
        queued_registers.delete();
      end else begin
        if (queue_dropping) begin
          foreach (queued_registers[index]) queued_registers[index].flushed = 1'b1;
        end
        if (egress_start) begin
          foreach (queued_registers[index]) queued_registers[index].fresh = 1'b0;
        end
        if (register_arrives) begin
          mark = unwrap(rec_wr_seq);
          queued_registers.push_back('{mark, !rec_fire, arriving_scratch,
                                       (mark >= fresh_from) && !egress_start});
        end
      end
      while ((queued_registers.size() != 0) && queued_registers[0].flushed &&
             queued_registers[0].scratch && !queued_registers[0].fresh) begin
        void'(queued_registers.pop_front());
      end
    end
  end

  always_comb begin
    register_waits  = queued_registers.size() != 0;
    oldest_register = register_waits ? queued_registers[0].mark : 0;
  end

  // Non-posted requests are decided in arrival order, except receiver overflows and reserved
  // types, which are never decided
  always_ff @(posedge clk) begin
    if (!rst_n || !port_rst_n) begin
      request_marks.delete();
      read_marks.delete();
    end else begin
      if (read_executed && (read_marks.size() != 0)) begin
        void'(read_marks.pop_front());
      end
      if (np_valid && (request_marks.size() != 0)) begin
        if (np_action == `IPN_NP_BAR0_READ) begin
          read_marks.push_back(request_marks[0]);
        end
        void'(request_marks.pop_front());
      end
      if (req_valid && !req_posted && !req_np_overflow && (req_kind != `IPN_KIND_RESERVED)) begin
        request_marks.push_back(unwrap(req_stamp));
      end
    end
  end

  a_request_seen :
  assert property (@(posedge clk) disable iff (!rst_n || !port_rst_n)
      np_valid |-> request_marks.size() != 0);

  a_read_decided :
  assert property (@(posedge clk) disable iff (!rst_n || !port_rst_n)
      read_executed |-> read_marks.size() != 0);

  a_read_after_registers :
  assert property (@(posedge clk) disable iff (!rst_n || !port_rst_n)
      read_executed && (read_marks.size() != 0) && register_waits |->
      oldest_register >= read_marks[0]);

endmodule
