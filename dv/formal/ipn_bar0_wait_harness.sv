// Local completer proof: a BAR0 read samples the registers only once every register write of
// its port that arrived before it has taken effect or been discarded, the writes that the
// walk applies after a reset of the other port included

`include "ipn_defs.vh"

module ipn_bar0_wait_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n,
    input wire oneway_sender,

    // The port's own posted queue
    input wire write_arrives,
    input wire record_retires,
    input wire queue_drop,
    input wire registers_pending,
    input wire registers_walk,

    // The followed register write: its allocation, its record, and its end in the walk
    input wire watch_alloc_in,
    input wire watch_record_in,
    input wire watch_walked_in,
    input wire watch_discard_in,

    // The followed read: its start beat, and its decision
    input wire mark_in,
    input wire choose_in,

    input wire                            np_valid,
    input wire [    `IPN_NP_ACTION_W-1:0] np_action,
    input wire [         `IPN_KIND_W-1:0] np_kind,
    input wire [          `IPN_RID_W-1:0] np_requester_id,
    input wire [      `IPN_REQ_TAG_W-1:0] np_tag,
    input wire [           `IPN_TC_W-1:0] np_tc,
    input wire [         `IPN_ATTR_W-1:0] np_attr,
    input wire [          `IPN_LEN_W-1:0] np_length,
    input wire [           `IPN_BE_W-1:0] np_first_be,
    input wire [           `IPN_BE_W-1:0] np_last_be,
    input wire [         `IPN_ADDR_W-1:0] np_addr,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits,
    input wire [          `IPN_SEQ_W-1:0] np_stamp_in,

    input wire [          63:0] bar0_rd_data,
    input wire [          31:0] drop_count,
    input wire [`IPN_SEQ_W-1:0] return_arrival_count,
    input wire                  cpl_ready
);

  localparam integer SeqW = `IPN_SEQ_W;
  localparam integer Entries = `IPN_PQ_ENTRIES;
  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;
  localparam integer PtrW = $clog2(Depth);
  localparam integer EntryW = 2 + `IPN_CPL_STATUS_W + 1 + `IPN_RID_W + `IPN_REQ_TAG_W +
      `IPN_TC_W + `IPN_ATTR_W + `IPN_BCNT_W + `IPN_LADDR_W + 2 + `IPN_BAR0_OFFSET_W - 2 +
      `IPN_TLP_DATA_CRED_W;
  localparam integer ReadBit = EntryW - 2;

  // Reset: held in the first cycle only. The port's own reset is free and drops its queue.
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire completer_rst_n = rst_n && port_rst_n;

  always @* begin
    if (!port_rst_n) begin
      assume (queue_drop);
      assume (!write_arrives && !np_valid && !mark_in);
    end
  end

  // Queue counts
  // Records retire in arrival order and never while the queue drops, and a drop takes every
  // record allocated up to and in its cycle. The queue's retire count takes a retirement a
  // cycle late, its arrival count at once.
  reg  [SeqW-1:0] arrived_reg;
  reg  [SeqW-1:0] retired_reg;
  reg             retired_late_reg;
  wire [SeqW-1:0] queued = arrived_reg - retired_reg;
  wire [SeqW-1:0] arrived_next = arrived_reg + {{(SeqW - 1) {1'b0}}, write_arrives};

  always @* begin
    if (write_arrives) begin
      assume (queued < Entries);
    end
    if (record_retires) begin
      assume (!queue_drop && (queued != 0));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_reg      <= 0;
      retired_reg      <= 0;
      retired_late_reg <= 1'b0;
    end else begin
      arrived_reg      <= arrived_next;
      retired_reg      <= queue_drop ? arrived_next :
          retired_reg + {{(SeqW - 1) {1'b0}}, record_retires};
      retired_late_reg <= record_retires;
    end
  end

  // Followed register write
  // Chosen at its allocation, once. Its record comes later and keeps the pending flag up from
  // then until it retires at the head, or a reset of the port drops it. The write then sits
  // in the output register for a cycle, with the walk flag up, and the registers hold it from
  // the cycle after. A reset of the other port flushes the entry but not the write. From the
  // cycle after the flush, or the cycle after its record comes in for the flushed entry, it
  // waits for the walk with the pending and walk flags up, until the walk applies it through
  // the output register or discards it as a scratchpad write.
  wire egress_drop = queue_drop && port_rst_n;
  reg            watch_taken_reg;
  reg            watch_alloc_reg;
  reg            watch_flushed_reg;
  reg            watch_queued_reg;
  reg            watch_walk_reg;
  reg            watch_out_reg;
  reg [SeqW-1:0] watch_seq_reg;
  wire watch_live = watch_alloc_reg || watch_queued_reg || watch_walk_reg || watch_out_reg;
  wire watch_at_head = record_retires && (retired_reg == watch_seq_reg);
  wire watch_record_flushed = watch_record_in && watch_flushed_reg;

  always @* begin
    if (watch_alloc_in) begin
      assume (write_arrives && !watch_taken_reg);
    end
    if (watch_record_in) begin
      assume (watch_alloc_reg && port_rst_n);
    end
    assume (!(watch_alloc_reg && watch_at_head));
    assume (!(watch_walk_reg && watch_at_head));
    if (watch_walked_in || watch_discard_in) begin
      assume (watch_walk_reg);
    end
    if (watch_queued_reg || watch_record_in) begin
      assume (registers_pending);
    end
    if (watch_walk_reg || watch_out_reg) begin
      assume (registers_pending && registers_walk);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_taken_reg   <= 1'b0;
      watch_alloc_reg   <= 1'b0;
      watch_flushed_reg <= 1'b0;
      watch_queued_reg  <= 1'b0;
      watch_walk_reg    <= 1'b0;
      watch_out_reg     <= 1'b0;
    end else begin
      if (watch_alloc_in) begin
        watch_taken_reg <= 1'b1;
        watch_seq_reg   <= arrived_reg;
      end
      watch_alloc_reg <= port_rst_n && (watch_alloc_in || (watch_alloc_reg && !watch_record_in));
      watch_flushed_reg <= port_rst_n && (watch_alloc_in ? egress_drop :
          (watch_alloc_reg && !watch_record_in && (watch_flushed_reg || egress_drop)));
      watch_queued_reg <= !queue_drop &&
          ((watch_record_in && !watch_flushed_reg) || (watch_queued_reg && !watch_at_head));
      watch_walk_reg <= port_rst_n && (watch_record_flushed || (watch_queued_reg && egress_drop) ||
          (watch_walk_reg && !watch_walked_in && !watch_discard_in));
      watch_out_reg <= (watch_queued_reg && watch_at_head) || (watch_walk_reg && watch_walked_in);
    end
  end

  // Followed read
  // Its start beat takes the arrival count as the stamp. The translator decides in arrival
  // order, so the records of every write before it are written by its decision.
  wire read_decided = np_valid && (np_action == `IPN_NP_BAR0_READ);
  wire queue_push = np_valid && (np_action != `IPN_NP_FORWARD);
  wire bar0_rd_valid;
  reg mark_live_reg;
  reg [SeqW-1:0] mark_reg;
  reg before_reg;
  reg read_live_reg;
  reg [3:0] ahead_reg;
  reg [3:0] reads_reg;
  wire [SeqW-1:0] np_stamp = choose_in ? mark_reg : np_stamp_in;

  always @* begin
    if (mark_in) begin
      assume (!mark_live_reg && !read_live_reg);
    end
    if (choose_in) begin
      assume (read_decided && mark_live_reg);
      if (before_reg) begin
        assume (!watch_alloc_reg);
      end
    end
    // The decision queue never overflows, as the receive credits keep it
    if (queue_push) begin
      assume ((dut.queue_count_reg < Depth) || dut.queue_pop);
    end
  end

  always @(posedge clk) begin
    if (!completer_rst_n) begin
      mark_live_reg <= 1'b0;
      read_live_reg <= 1'b0;
      reads_reg     <= 0;
    end else begin
      reads_reg <= reads_reg + {3'd0, read_decided} - {3'd0, bar0_rd_valid};
      if (mark_in) begin
        mark_live_reg <= 1'b1;
        mark_reg      <= arrived_reg;
      end else if (choose_in) begin
        mark_live_reg <= 1'b0;
      end
      if (mark_in || watch_alloc_in) begin
        before_reg <= watch_live;
      end
      if (choose_in) begin
        read_live_reg <= 1'b1;
        ahead_reg     <= reads_reg - {3'd0, bar0_rd_valid};
      end else if (read_live_reg && bar0_rd_valid) begin
        if (ahead_reg == 0) begin
          read_live_reg <= 1'b0;
        end else begin
          ahead_reg <= ahead_reg - 1'b1;
        end
      end
    end
  end

  wire read_issued = read_live_reg && (ahead_reg == 0) && bar0_rd_valid;

  // The followed read's slot in the decision queue, and whether it has moved on to the
  // execute stage
  reg [PtrW-1:0] push_ptr_reg;
  reg [PtrW-1:0] read_slot_reg;
  reg            read_exec_reg;

  always @(posedge clk) begin
    if (!completer_rst_n) begin
      push_ptr_reg <= 0;
    end else begin
      push_ptr_reg <= push_ptr_reg + {{(PtrW - 1) {1'b0}}, queue_push};
      if (choose_in) begin
        read_slot_reg <= push_ptr_reg;
        read_exec_reg <= 1'b0;
      end else if (dut.queue_pop && (dut.queue_read_ptr_reg == read_slot_reg)) begin
        read_exec_reg <= 1'b1;
      end
    end
  end

  // Helper invariants
  integer k;
  reg [PtrW-1:0] slot;
  reg [3:0] reads_queued;
  reg [3:0] reads_before;
  wire [PtrW-1:0] read_offset = read_slot_reg - dut.queue_read_ptr_reg;
  wire exec_read = dut.execute_valid_reg && dut.execute_read;

  always @* begin
    reads_queued = 0;
    reads_before = 0;
    for (k = 0; k < Depth; k = k + 1) begin
      slot = dut.queue_read_ptr_reg + k[PtrW-1:0];
      if ((k < dut.queue_count_reg) && dut.queue_entries_reg[slot*EntryW+ReadBit]) begin
        reads_queued = reads_queued + 4'd1;
        if (k < read_offset) begin
          reads_before = reads_before + 4'd1;
        end
      end
    end
  end

  wire [SeqW-1:0] watch_offset = watch_seq_reg - retired_reg;
  wire [SeqW-1:0] mark_offset = mark_reg - retired_reg;
  wire watch_in_queue = (watch_alloc_reg && !watch_flushed_reg) || watch_queued_reg;
  wire queue_ok = (queued <= Entries) &&
      (!watch_live || watch_taken_reg) &&
      (!watch_in_queue || (watch_offset < queued)) &&
      ($countones({watch_alloc_reg, watch_queued_reg, watch_walk_reg, watch_out_reg}) <= 1) &&
      (!watch_queued_reg || !watch_flushed_reg) &&
      (!watch_flushed_reg || watch_alloc_reg);
  wire order_ok = !(before_reg && watch_in_queue && (mark_live_reg || read_live_reg)) ||
      ((watch_offset < mark_offset) && (mark_offset <= queued));
  wire decided_ok = !(read_live_reg && before_reg && watch_alloc_reg);
  wire reads_ok = (push_ptr_reg == dut.queue_write_ptr_reg) &&
      (reads_reg == reads_queued + {3'd0, exec_read}) && (dut.queue_count_reg <= Depth) &&
      (dut.queue_write_ptr_reg - dut.queue_read_ptr_reg == dut.queue_count_reg[PtrW-1:0]) &&
      !(mark_live_reg && read_live_reg);
  wire slot_ok = !read_live_reg || (read_exec_reg ?
      (exec_read && (dut.execute_stamp_reg == mark_reg) && (ahead_reg == 0)) :
      ((read_offset < dut.queue_count_reg) &&
       dut.queue_entries_reg[read_slot_reg*EntryW+ReadBit] &&
       (dut.queue_stamps_reg[read_slot_reg*SeqW+:SeqW] == mark_reg) &&
       (ahead_reg == reads_before + {3'd0, exec_read})));
  wire settled_ok = !(read_live_reg && read_exec_reg && dut.execute_settled_reg && before_reg &&
                      watch_live);

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (queue_ok);
        assert (order_ok);
        assert (decided_ok);
        assert (reads_ok);
        assert (slot_ok);
        assert (settled_ok);
      end
      if (read_issued) begin
        a_read_after_register : assert (!(before_reg && watch_live));
      end
    end
  end

  ipn_local_cpl dut (
      .clk                     (clk),
      .rst_n                   (completer_rst_n),
      .oneway_sender           (oneway_sender),
      .np_valid                (np_valid),
      .np_action               (np_action),
      .np_kind                 (np_kind),
      .np_requester_id         (np_requester_id),
      .np_tag                  (np_tag),
      .np_tc                   (np_tc),
      .np_attr                 (np_attr),
      .np_length               (np_length),
      .np_first_be             (np_first_be),
      .np_last_be              (np_last_be),
      .np_addr                 (np_addr),
      .np_data_credits         (np_data_credits),
      .np_stamp                (np_stamp),
      .posted_registers_pending(registers_pending),
      .posted_registers_walk   (registers_walk),
      .posted_retire_count     (retired_reg - {{(SeqW - 1) {1'b0}}, retired_late_reg}),
      .posted_arrival_count    (arrived_reg),
      .bar0_rd_valid           (bar0_rd_valid),
      .bar0_rd_offset          (),
      .bar0_rd_data            (bar0_rd_data),
      .drop_count              (drop_count),
      .return_arrival_count    (return_arrival_count),
      .cpl_valid               (),
      .cpl_ready               (cpl_ready),
      .cpl_status              (),
      .cpl_byte_count          (),
      .cpl_lower_addr          (),
      .cpl_requester_id        (),
      .cpl_tag                 (),
      .cpl_tc                  (),
      .cpl_attr                (),
      .cpl_length              (),
      .cpl_data                (),
      .cpl_locked              (),
      .cpl_stamp_en            (),
      .cpl_stamp               (),
      .np_release_valid        (),
      .np_release_data_credits ()
  );

endmodule
