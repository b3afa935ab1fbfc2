// Translator's one-way roles on one copy: the receiver queues nothing toward the sender,
// neither side forwards a read, register writes wait as records only outside the rule that
// applies them at once, and a posted BAR0 write holds the entry's flip

`include "ipn_defs.vh"

module ipn_xlate_role_harness #(
    // 0: host, 1: secure
    parameter integer SIDE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                            req_valid,
    input wire                            req_posted,
    input wire [         `IPN_KIND_W-1:0] req_kind,
    input wire [          `IPN_HDR_W-1:0] req_header,
    input wire [         `IPN_ADDR_W-1:0] req_addr,
    input wire [          `IPN_LEN_W-1:0] req_length,
    input wire [           `IPN_BE_W-1:0] req_first_be,
    input wire [           `IPN_BE_W-1:0] req_last_be,
    input wire [          `IPN_RID_W-1:0] req_requester_id,
    input wire [      `IPN_REQ_TAG_W-1:0] req_tag,
    input wire [           `IPN_TC_W-1:0] req_tc,
    input wire [         `IPN_ATTR_W-1:0] req_attr,
    input wire [                     1:0] req_at,
    input wire [      `IPN_BAR_HIT_W-1:0] req_bar_hit,
    input wire [                    63:0] req_immediate,
    input wire                            req_poisoned,
    input wire                            req_malformed,
    input wire                            req_np_overflow,
    input wire                            req_has_entry,
    input wire                            req_sender_full,
    input wire                            req_sender,
    input wire [          `IPN_SEQ_W-1:0] req_seq,
    input wire [          `IPN_SEQ_W-1:0] req_stamp,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits,

    input wire                                        live_epoch,
    input wire [                                 1:0] dwin_enable,
    input wire [                                 1:0] dwin_allow_posted,
    input wire [                                 1:0] dwin_allow_np,
    input wire [               2*`IPN_WIN_SIZE_W-1:0] dwin_size,
    input wire [                   2*`IPN_ADDR_W-1:0] dwin_target,
    input wire [                                 1:0] lwin_enable,
    input wire [                                 1:0] lwin_allow_posted,
    input wire [                                 1:0] lwin_allow_np,
    input wire [               2*`IPN_WIN_SIZE_W-1:0] lwin_size,
    input wire [                                 1:0] oneway_enable,
    input wire [                                 1:0] oneway_dir,
    input wire [            2*`IPN_SECURE_RANGES-1:0] secure_range_enable,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_base,
    input wire [2*`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] secure_range_limit,
    input wire                                        lock,
    input wire                                        containment,
    input wire                                        posted_filter,
    input wire                                        peer_posted_filter,
    input wire                                        seg_lookup_valid,
    input wire [               `IPN_SEG_TARGET_W-1:0] seg_lookup_target,
    input wire [                     `IPN_ADDR_W-1:0] cfg_bar2_base,
    input wire [                     `IPN_ADDR_W-1:0] cfg_bar4_base,
    input wire                                        dest_in_reset,
    input wire                                        dest_bus_master_en,
    input wire                                        records_clear
);

  localparam integer ScratchDw = {18'd0, `IPN_BAR0_SCRATCH} >> 2;
  localparam integer OffsetWidth = `IPN_BAR0_OFFSET_W - 2;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // The parser marks a posted request sender-full only when it started as the live sender
  always @* begin
    if (req_sender_full) begin
      assume (req_sender);
    end
  end

  // Role of each request as it enters, carried along the four stages of the translator. The
  // receiver-to-be's posted requests are decided as the receiver's while the entry filters.
  wire entry_enable = oneway_enable[live_epoch];
  wire entry_sender = entry_enable && (oneway_dir[live_epoch] == SIDE[0]);
  wire entry_receiver = (entry_enable && (oneway_dir[live_epoch] != SIDE[0])) ||
      (posted_filter && req_posted);

  // Register writes take effect when decided while the live set has one-way mode on, whatever
  // epoch the request sampled, for a posted request whose start beat came while its port was
  // the live sender, or while either side's entry filter is up and nothing of the port is
  // ahead in its queue. The start-beat role rides along with the request to its check stage.
  reg [2:0] start_role_reg;
  wire check_started = start_role_reg[2];
  wire decide_registers_now = oneway_enable[live_epoch] || check_started ||
      ((posted_filter || peer_posted_filter) && records_clear);

  reg [3:0] sender_reg;
  reg [3:0] receiver_reg;
  reg       registers_now_reg;
  reg [2:0] bar0_pending_reg;
  wire      bar0_write_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      sender_reg        <= 4'd0;
      receiver_reg      <= 4'd0;
      start_role_reg    <= 3'd0;
      registers_now_reg <= 1'b0;
      bar0_pending_reg  <= 3'd0;
    end else begin
      sender_reg        <= {sender_reg[2:0], req_valid && entry_sender};
      receiver_reg      <= {receiver_reg[2:0], req_valid && entry_receiver};
      start_role_reg    <= {start_role_reg[1:0], req_valid && req_posted && req_sender};
      registers_now_reg <= decide_registers_now;
      bar0_pending_reg  <= {bar0_pending_reg[1:0], bar0_write_pending};
    end
  end

  wire                          rec_wr_valid;
  wire [  `IPN_PREC_KIND_W-1:0] rec_wr_kind;
  wire                          reg_wr_valid;
  wire [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset;
  wire                          np_valid;
  wire [  `IPN_NP_ACTION_W-1:0] np_action;
  wire                          ev_valid;
  wire [   `IPN_ERR_TYPE_W-1:0] ev_err_type;
  wire [     `IPN_REASON_W-1:0] ev_reason;

  wire [       OffsetWidth-1:0] scratch_rel = reg_wr_offset - ScratchDw[OffsetWidth-1:0];

  always @(posedge clk) begin
    if (rst_n) begin
      if (receiver_reg[3]) begin
        a_receiver_quiet :
        assert ((!rec_wr_valid || (rec_wr_kind == `IPN_PREC_SKIP) ||
                 (rec_wr_kind == `IPN_PREC_REGISTER)) &&
                                   !(np_valid && (np_action == `IPN_NP_FORWARD)) &&
                                   !(ev_valid && (ev_reason == `IPN_REASON_OVERFLOW) &&
                                     (ev_err_type == `IPN_ERR_NONE)) &&
                                   !(reg_wr_valid && (scratch_rel < `IPN_SCRATCHPADS)));
      end
      if (sender_reg[3]) begin
        a_sender_no_read : assert (!(np_valid && (np_action == `IPN_NP_FORWARD)));
      end
      if (registers_now_reg) begin
        a_oneway_no_register : assert (!(rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER)));
      end
      if (x.check_valid_reg) begin
        a_registers_now_rule : assert (x.decide_registers_now == decide_registers_now);
      end
      // The flip follows its condition by two cycles, so a register write decided now was
      // flagged in each of the three cycles before
      if (reg_wr_valid || (rec_wr_valid && (rec_wr_kind == `IPN_PREC_REGISTER))) begin
        a_bar0_write_covered : assert (bar0_pending_reg == 3'b111);
      end
    end
  end

  ipn_xlate #(
      .SIDE(SIDE)
  ) x (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (req_valid),
      .req_posted         (req_posted),
      .req_kind           (req_kind),
      .req_header         (req_header),
      .req_addr           (req_addr),
      .req_length         (req_length),
      .req_first_be       (req_first_be),
      .req_last_be        (req_last_be),
      .req_requester_id   (req_requester_id),
      .req_tag            (req_tag),
      .req_tc             (req_tc),
      .req_attr           (req_attr),
      .req_at             (req_at),
      .req_bar_hit        (req_bar_hit),
      .req_immediate      (req_immediate),
      .req_poisoned       (req_poisoned),
      .req_malformed      (req_malformed),
      .req_np_overflow    (req_np_overflow),
      .req_has_entry      (req_has_entry),
      .req_sender_full    (req_sender_full),
      .req_sender         (req_sender),
      .req_seq            (req_seq),
      .req_stamp          (req_stamp),
      .req_data_credits   (req_data_credits),
      .live_epoch         (live_epoch),
      .dwin_enable        (dwin_enable),
      .dwin_allow_posted  (dwin_allow_posted),
      .dwin_allow_np      (dwin_allow_np),
      .dwin_size          (dwin_size),
      .dwin_target        (dwin_target),
      .lwin_enable        (lwin_enable),
      .lwin_allow_posted  (lwin_allow_posted),
      .lwin_allow_np      (lwin_allow_np),
      .lwin_size          (lwin_size),
      .seg_lookup_en      (),
      .seg_lookup_addr    (),
      .seg_lookup_valid   (seg_lookup_valid),
      .seg_lookup_target  (seg_lookup_target),
      .oneway_enable      (oneway_enable),
      .oneway_dir         (oneway_dir),
      .secure_range_enable(secure_range_enable),
      .secure_range_base  (secure_range_base),
      .secure_range_limit (secure_range_limit),
      .lock               (lock),
      .containment        (containment),
      .posted_filter      (posted_filter),
      .peer_posted_filter (peer_posted_filter),
      .records_clear      (records_clear),
      .bar0_write_pending (bar0_write_pending),
      .cfg_bar2_base      (cfg_bar2_base),
      .cfg_bar4_base      (cfg_bar4_base),
      .dest_in_reset      (dest_in_reset),
      .dest_bus_master_en (dest_bus_master_en),
      .rec_wr_valid       (rec_wr_valid),
      .rec_wr_seq         (),
      .rec_wr_kind        (rec_wr_kind),
      .rec_wr_addr        (),
      .rec_wr_length      (),
      .rec_wr_first_be    (),
      .rec_wr_last_be     (),
      .rec_wr_tc          (),
      .rec_wr_attr        (),
      .rec_wr_offset      (),
      .reg_wr_valid       (reg_wr_valid),
      .reg_wr_offset      (reg_wr_offset),
      .reg_wr_data        (),
      .reg_wr_be          (),
      .np_valid           (np_valid),
      .np_action          (np_action),
      .np_kind            (),
      .np_requester_id    (),
      .np_tag             (),
      .np_tc              (),
      .np_attr            (),
      .np_length          (),
      .np_first_be        (),
      .np_last_be         (),
      .np_addr            (),
      .np_data_credits    (),
      .np_stamp           (),
      .np_window          (),
      .np_epoch           (),
      .ev_valid           (ev_valid),
      .ev_err_type        (ev_err_type),
      .ev_reason          (ev_reason),
      .ev_posted          (),
      .ev_forwarded       (),
      .ev_header          (),
      .ev_epoch           ()
  );

endmodule
