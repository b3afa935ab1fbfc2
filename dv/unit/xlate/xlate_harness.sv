// Translator and local completer of one side, with stimulus, model and scoreboard

`include "ipn_defs.vh"

module xlate_harness #(
    parameter integer SIDE        = 0,
    parameter integer LUT_WINDOW_EN = 1,
    parameter integer DOORBELL_EN = 1,
    parameter integer READ_PATH_EN = 1,
    parameter integer PHASES      = 40
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int NpLimit = 32;

  // ------------------------------------------------------------------
  // Types

  // The sender bit, the overflow flag and the tag's T9 and T8 stand first, where they move
  // no other field. With the flag between sender_full and seq, or the tag widened in place,
  // the build of this bench under Verilator gave local completions a lower address one DW
  // off the model's, while the simulator passed.
  typedef struct packed {
    logic        sender;
    logic [1:0]  tag_high;
    logic        np_overflow;
    logic        posted;
    logic [3:0]  kind;
    logic [127:0] header;
    logic [63:0] addr;
    logic [9:0]  length;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [2:0]  tc;
    logic [2:0]  attr;
    logic [1:0]  at;
    logic [2:0]  bar_hit;
    logic [63:0] immediate;
    logic        poisoned;
    logic        malformed;
    logic        has_entry;
    logic        sender_full;
    logic [7:0]  seq;
    logic [8:0]  data_credits;
  } request_t;

  typedef struct packed {
    logic                 window_enable;
    logic                 allow_posted;
    logic                 allow_np;
    logic [5:0]           size;
    logic [63:0]          target;
    logic                 oneway_enable;
    logic                 oneway_dir;
    logic [3:0]           range_enable;
    logic [3:0][51:0]     range_base;
    logic [3:0][51:0]     range_limit;
    logic                 lwin_enable;
    logic                 lwin_allow_posted;
    logic                 lwin_allow_np;
    logic [5:0]           lwin_size;
  } bank_t;

  typedef struct packed {
    logic [4:0]  err_type;
    logic [3:0]  reason;
    logic        forwarded;
    logic        rec_valid;
    logic [1:0]  rec_kind;
    logic [63:0] rec_addr;
    logic        reg_valid;
    logic        register_choice;
    logic        np_valid;
    logic [2:0]  np_action;
  } outcome_t;

  typedef struct packed {
    logic [4:0]   err_type;
    logic [3:0]   reason;
    logic         posted;
    logic         forwarded;
    logic [127:0] header;
    logic         epoch;
  } event_t;

  typedef struct packed {
    logic [7:0]  seq;
    logic [1:0]  kind;
    logic [63:0] addr;
    logic        check_addr;
    logic [11:0] offset;
    logic [9:0]  length;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [2:0]  tc;
    logic [2:0]  attr;
    logic        choice;
    logic        sender;
  } record_t;

  // A register write whose choice is set is either a register record or written at once.
  // It is written at once when its TLP started while the port was the live sender, or when
  // the live mode, or a filter with the port's records clear, allows it at its decision.
  typedef struct packed {
    logic [11:0] offset;
    logic [63:0] data;
    logic [7:0]  be;
    logic        choice;
    logic        sender;
    logic [7:0]  seq;
  } register_write_t;

  typedef struct packed {
    logic [2:0]  action;
    logic [3:0]  kind;
    logic [15:0] requester_id;
    logic [9:0]  tag;
    logic [2:0]  tc;
    logic [2:0]  attr;
    logic [9:0]  length;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [63:0] addr;
    logic [8:0]  data_credits;
  } decision_t;

  typedef struct packed {
    logic [2:0]  status;
    logic [11:0] byte_count;
    logic [6:0]  lower_addr;
    logic [15:0] requester_id;
    logic [9:0]  tag;
    logic [2:0]  tc;
    logic [2:0]  attr;
    logic [1:0]  length;
    logic        locked;
    logic [11:0] offset;
    decision_t   decision;
  } completion_t;

  typedef struct packed {
    logic [11:0] offset;
    logic        stamp_en;
    logic [7:0]  stamp;
  } execution_t;

  // A BAR0 read from its decision to its execution, whether the port's register writes ahead
  // of it were seen settled in that time, and whether a walk alone held it back
  typedef struct packed {
    logic [7:0] stamp;
    logic       settled;
    logic       waited;
    logic       walk_held;
  } waiting_read_t;

  // ------------------------------------------------------------------
  // DUT signals

  logic         rst_n;
  logic         req_valid;
  request_t     req;
  logic         live_epoch;
  bank_t  [1:0] bank;
  logic         lock;
  logic         containment;
  logic         posted_filter;
  logic         peer_posted_filter;
  logic         records_clear;
  logic         bar0_write_pending;
  logic [7:0]   req_stamp;
  logic [63:0]  bar2_base;
  logic [63:0]  bar4_base;
  logic         dest_in_reset;
  logic         dest_bus_master_en;

  logic         rec_wr_valid;
  logic [7:0]   rec_wr_seq;
  logic [1:0]   rec_wr_kind;
  logic [63:0]  rec_wr_addr;
  logic [9:0]   rec_wr_length;
  logic [3:0]   rec_wr_first_be;
  logic [3:0]   rec_wr_last_be;
  logic [2:0]   rec_wr_tc;
  logic [2:0]   rec_wr_attr;
  logic [11:0]  rec_wr_offset;
  logic         reg_wr_valid;
  logic [11:0]  reg_wr_offset;
  logic [63:0]  reg_wr_data;
  logic [7:0]   reg_wr_be;
  logic         np_valid;
  logic [2:0]   np_action;
  logic [3:0]   np_kind;
  logic [15:0]  np_requester_id;
  logic [9:0]   np_tag;
  logic [2:0]   np_tc;
  logic [2:0]   np_attr;
  logic [9:0]   np_length;
  logic [3:0]   np_first_be;
  logic [3:0]   np_last_be;
  logic [63:0]  np_addr;
  logic [8:0]   np_data_credits;
  logic         np_window;
  logic         np_epoch;
  logic         ev_valid;
  logic [4:0]   ev_err_type;
  logic [3:0]   ev_reason;
  logic         ev_posted;
  logic         ev_forwarded;
  logic [127:0] ev_header;
  logic         ev_epoch;

  logic         oneway_sender;
  logic         bar0_rd_valid;
  logic [11:0]  bar0_rd_offset;
  logic [63:0]  bar0_rd_data;
  logic [31:0]  drop_count;
  logic [7:0]   return_arrival_count;
  logic [7:0]   np_stamp;
  logic         registers_pending;
  logic         registers_walk;
  logic [7:0]   posted_arrivals;
  logic [7:0]   posted_retires;
  logic         cpl_valid;
  logic         cpl_ready;
  logic [2:0]   cpl_status;
  logic [11:0]  cpl_byte_count;
  logic [6:0]   cpl_lower_addr;
  logic [15:0]  cpl_requester_id;
  logic [9:0]   cpl_tag;
  logic [2:0]   cpl_tc;
  logic [2:0]   cpl_attr;
  logic [1:0]   cpl_length;
  logic [63:0]  cpl_data;
  logic         cpl_locked;
  logic         cpl_stamp_en;
  logic [7:0]   cpl_stamp;
  logic         np_release_valid;
  logic [8:0]   np_release_data_credits;

  logic [  2*`IPN_WIN_SIZE_W-1:0] dwin_size;
  logic [      2*`IPN_ADDR_W-1:0] dwin_target;
  logic [  2*`IPN_WIN_SIZE_W-1:0] lwin_size;

  // segment tables of both epochs, read through a registered port
  logic                           seg_valid_table [2][`IPN_SEGMENTS];
  logic [`IPN_SEG_TARGET_W-1:0]   seg_target_table[2][`IPN_SEGMENTS];
  logic                           seg_lookup_en;
  logic [  `IPN_SEG_ADDR_W-1:0]   seg_lookup_addr;
  logic                           seg_lookup_valid;
  logic [`IPN_SEG_TARGET_W-1:0]   seg_lookup_target;
  int                             seg_lookups;
  logic [                    7:0] range_enable;
  logic [2*4*`IPN_PAGE_W-1:0]     range_base;
  logic [2*4*`IPN_PAGE_W-1:0]     range_limit;

  assign dwin_size   = {bank[1].size, bank[0].size};
  assign dwin_target = {bank[1].target, bank[0].target};
  assign lwin_size   = {bank[1].lwin_size, bank[0].lwin_size};

  assign range_enable = {bank[1].range_enable, bank[0].range_enable};

  // Lookups address {epoch, segment}. The output holds between reads, as the RAM's does.
  always @(posedge clk) begin
    if (seg_lookup_en) begin
      seg_lookup_valid <= seg_valid_table[seg_lookup_addr[`IPN_SEGMENT_W]][seg_lookup_addr[`IPN_SEGMENT_W-1:0]];
      seg_lookup_target <= seg_target_table[seg_lookup_addr[`IPN_SEGMENT_W]][seg_lookup_addr[`IPN_SEGMENT_W-1:0]];
      seg_lookups++;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 4; r++) begin
        range_base[(b*4+r)*52+:52]  = bank[b].range_base[r];
        range_limit[(b*4+r)*52+:52] = bank[b].range_limit[r];
      end
    end
  end

  ipn_xlate #(
      .SIDE         (SIDE),
      .LUT_WINDOW_EN(LUT_WINDOW_EN),
      .DOORBELL_EN  (DOORBELL_EN),
      .READ_PATH_EN (READ_PATH_EN)
  ) u_xlate (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (req_valid),
      .req_posted         (req.posted),
      .req_kind           (req.kind),
      .req_header         (req.header),
      .req_addr           (req.addr),
      .req_length         (req.length),
      .req_first_be       (req.first_be),
      .req_last_be        (req.last_be),
      .req_requester_id   (req.requester_id),
      .req_tag            ({req.tag_high, req.tag}),
      .req_tc             (req.tc),
      .req_attr           (req.attr),
      .req_at             (req.at),
      .req_bar_hit        (req.bar_hit),
      .req_immediate      (req.immediate),
      .req_poisoned       (req.poisoned),
      .req_malformed      (req.malformed),
      .req_has_entry      (req.has_entry),
      .req_sender_full    (req.sender_full),
      .req_sender         (req.sender),
      .req_np_overflow    (req.np_overflow),
      .req_seq            (req.seq),
      .req_data_credits   (req.data_credits),
      .live_epoch         (live_epoch),
      .dwin_enable        ({bank[1].window_enable, bank[0].window_enable}),
      .dwin_allow_posted  ({bank[1].allow_posted, bank[0].allow_posted}),
      .dwin_allow_np      ({bank[1].allow_np, bank[0].allow_np}),
      .dwin_size          (dwin_size),
      .dwin_target        (dwin_target),
      .lwin_enable        ({bank[1].lwin_enable, bank[0].lwin_enable}),
      .lwin_allow_posted  ({bank[1].lwin_allow_posted, bank[0].lwin_allow_posted}),
      .lwin_allow_np      ({bank[1].lwin_allow_np, bank[0].lwin_allow_np}),
      .lwin_size          (lwin_size),
      .seg_lookup_en      (seg_lookup_en),
      .seg_lookup_addr    (seg_lookup_addr),
      .seg_lookup_valid   (seg_lookup_valid),
      .seg_lookup_target  (seg_lookup_target),
      .req_stamp          (req_stamp),
      .np_stamp           (np_stamp),
      .np_window          (np_window),
      .np_epoch           (np_epoch),
      .oneway_enable      ({bank[1].oneway_enable, bank[0].oneway_enable}),
      .oneway_dir         ({bank[1].oneway_dir, bank[0].oneway_dir}),
      .secure_range_enable(range_enable),
      .secure_range_base  (range_base),
      .secure_range_limit (range_limit),
      .lock               (lock),
      .containment        (containment),
      .posted_filter      (posted_filter),
      .peer_posted_filter (peer_posted_filter),
      .records_clear      (records_clear),
      .bar0_write_pending (bar0_write_pending),
      .cfg_bar2_base      (bar2_base),
      .cfg_bar4_base      (bar4_base),
      .dest_in_reset      (dest_in_reset),
      .dest_bus_master_en (dest_bus_master_en),
      .rec_wr_valid       (rec_wr_valid),
      .rec_wr_seq         (rec_wr_seq),
      .rec_wr_kind        (rec_wr_kind),
      .rec_wr_addr        (rec_wr_addr),
      .rec_wr_length      (rec_wr_length),
      .rec_wr_first_be    (rec_wr_first_be),
      .rec_wr_last_be     (rec_wr_last_be),
      .rec_wr_tc          (rec_wr_tc),
      .rec_wr_attr        (rec_wr_attr),
      .rec_wr_offset      (rec_wr_offset),
      .reg_wr_valid       (reg_wr_valid),
      .reg_wr_offset      (reg_wr_offset),
      .reg_wr_data        (reg_wr_data),
      .reg_wr_be          (reg_wr_be),
      .np_valid           (np_valid),
      .np_action          (np_action),
      .np_kind            (np_kind),
      .np_requester_id    (np_requester_id),
      .np_tag             (np_tag),
      .np_tc              (np_tc),
      .np_attr            (np_attr),
      .np_length          (np_length),
      .np_first_be        (np_first_be),
      .np_last_be         (np_last_be),
      .np_addr            (np_addr),
      .np_data_credits    (np_data_credits),
      .ev_valid           (ev_valid),
      .ev_err_type        (ev_err_type),
      .ev_reason          (ev_reason),
      .ev_posted          (ev_posted),
      .ev_forwarded       (ev_forwarded),
      .ev_header          (ev_header),
      .ev_epoch           (ev_epoch)
  );

  ipn_local_cpl u_local_cpl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .oneway_sender          (oneway_sender),
      .np_valid               (np_valid),
      .np_action              (np_action),
      .np_kind                (np_kind),
      .np_requester_id        (np_requester_id),
      .np_tag                 (np_tag),
      .np_tc                  (np_tc),
      .np_attr                (np_attr),
      .np_length              (np_length),
      .np_first_be            (np_first_be),
      .np_last_be             (np_last_be),
      .np_addr                (np_addr),
      .np_data_credits        (np_data_credits),
      .np_stamp               (np_stamp),
      .posted_registers_pending(registers_pending),
      .posted_registers_walk  (registers_walk),
      .posted_retire_count    (posted_retires),
      .posted_arrival_count   (posted_arrivals),
      .bar0_rd_valid          (bar0_rd_valid),
      .bar0_rd_offset         (bar0_rd_offset),
      .bar0_rd_data           (bar0_rd_data),
      .drop_count             (drop_count),
      .return_arrival_count   (return_arrival_count),
      .cpl_valid              (cpl_valid),
      .cpl_ready              (cpl_ready),
      .cpl_status             (cpl_status),
      .cpl_byte_count         (cpl_byte_count),
      .cpl_lower_addr         (cpl_lower_addr),
      .cpl_requester_id       (cpl_requester_id),
      .cpl_tag                (cpl_tag),
      .cpl_tc                 (cpl_tc),
      .cpl_attr               (cpl_attr),
      .cpl_length             (cpl_length),
      .cpl_data               (cpl_data),
      .cpl_locked             (cpl_locked),
      .cpl_stamp_en           (cpl_stamp_en),
      .cpl_stamp              (cpl_stamp),
      .np_release_valid       (np_release_valid),
      .np_release_data_credits(np_release_data_credits)
  );

  // ------------------------------------------------------------------
  // Helpers

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [31:0] register_value(logic [11:0] dw, logic [31:0] salt);
    return {dw, 20'h5a5a5} ^ (salt * 32'h9e3779b1) ^ {20'd0, dw} * 32'h01000193;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  // ------------------------------------------------------------------
  // Reference model of the decision table

  // Every BAR0 DW that a write covers, compared against the ring and the scratchpads
  function automatic bit reaches_peer(request_t r);
    int dws = (r.length == 0) ? 1024 : int'(r.length);
    for (int i = 0; i < dws; i++) begin
      int offset = int'(r.addr[13:0]) + 4 * i;
      if (offset == 'h008) return 1;
      if (offset >= 'h100 && offset < 'h140) return 1;
    end
    return 0;
  endfunction

  function automatic bit window_size_ok(logic [5:0] size);
    return size >= 20 && size <= 36;
  endfunction

  function automatic outcome_t decide_table(request_t r, bank_t b, logic epoch, logic filter,
                                            logic peer_filter);
    outcome_t o;
    bit forwardable;
    bit sender;
    bit receiver;
    bit hit;
    bit in_secure;
    bit allow_posted;
    bit allow_np;
    logic [63:0] low_mask;
    logic [63:0] translated;
    logic [51:0] page;

    o = '0;
    o.rec_valid = r.posted && r.has_entry;
    o.rec_kind = `IPN_PREC_SKIP;
    o.np_valid = !r.posted && (r.kind != `IPN_KIND_RESERVED) && !r.np_overflow;
    o.np_action = `IPN_NP_UR;

    // The entry filter makes posted requests those of the receiver before the mode is live
    sender   = b.oneway_enable && (b.oneway_dir == SIDE[0]);
    receiver = (b.oneway_enable && (b.oneway_dir != SIDE[0])) || (filter && r.posted);

    if ((r.posted && !r.has_entry && !r.sender_full) || r.np_overflow) begin
      o.err_type = `IPN_ERR_RECEIVER_OVERFLOW;
      o.reason   = `IPN_REASON_OVERFLOW;
      return o;
    end
    if (r.malformed || r.kind == `IPN_KIND_RESERVED) begin
      o.err_type  = `IPN_ERR_MALFORMED;
      o.reason    = `IPN_REASON_MALFORMED;
      o.np_action = `IPN_NP_DROP;
      return o;
    end
    if (r.poisoned && r.header[30]) begin
      o.err_type = `IPN_ERR_POISONED;
      o.reason   = `IPN_REASON_POISONED;
      return o;
    end

    forwardable = (r.kind == `IPN_KIND_MWR || r.kind == `IPN_KIND_MRD) && r.at == 0;
    if (!forwardable) begin
      if (r.kind != `IPN_KIND_MSG_VENDOR1) begin
        o.err_type = `IPN_ERR_UNSUPPORTED;
        o.reason   = `IPN_REASON_UNSUPPORTED_TYPE;
      end
      return o;
    end

    if (r.posted && r.bar_hit[0] && receiver && reaches_peer(r)) begin
      o.reason = `IPN_REASON_ONEWAY_RECEIVER_BAR0;
      return o;
    end

    if (r.bar_hit[0]) begin
      if (!(r.length == 1 || (r.length == 2 && r.addr[2] == 0))) begin
        o.err_type = `IPN_ERR_UNSUPPORTED;
        o.reason   = `IPN_REASON_BAR0_SIZE;
      end else if (r.posted) begin
        o.reg_valid = 1;
        if (DOORBELL_EN != 0 && r.has_entry) begin
          o.reg_valid       = 0;
          o.register_choice = 1;
          o.rec_kind        = `IPN_PREC_REGISTER;
          o.rec_addr        = r.immediate;
        end
        // A ring needs at least one enabled byte of DB_RING, and it covers no other register
        // that takes writes
        if (DOORBELL_EN != 0 && r.addr[13:0] <= 14'h008 && r.addr[13:0] + 4 * r.length > 14'h008)
        begin
          int index = (8 - int'(r.addr[13:0])) / 4;
          logic [3:0] be = (index == 0) ? r.first_be : r.last_be;
          if (be != 4'b0000) begin
            o.reg_valid       = 0;
            o.register_choice = 0;
            o.rec_kind        = `IPN_PREC_DOORBELL;
            o.rec_addr        = {32'd0, r.immediate[32*index+:32] & byte_mask(be)};
          end
        end
      end else begin
        o.np_action = `IPN_NP_BAR0_READ;
      end
      return o;
    end

    hit = 0;
    translated = 0;
    allow_posted = 0;
    allow_np = 0;
    if (r.bar_hit[1] && b.window_enable && window_size_ok(b.size) &&
        (r.addr >> b.size) == (bar2_base >> b.size)) begin
      hit = 1;
      low_mask = (64'd1 << b.size) - 1;
      translated = (b.target & ~low_mask) | (r.addr & low_mask);
      allow_posted = b.allow_posted;
      allow_np = b.allow_np;
    end else if (LUT_WINDOW_EN != 0 && r.bar_hit[2] && b.lwin_enable &&
                 window_size_ok(b.lwin_size) &&
                 (r.addr >> b.lwin_size) == (bar4_base >> b.lwin_size)) begin
      int index = int'((r.addr >> (b.lwin_size - 7)) & 64'h7f);
      hit = seg_valid_table[epoch][index];
      low_mask = (64'd1 << (b.lwin_size - 7)) - 1;
      translated = ({seg_target_table[epoch][index], 13'd0} & ~low_mask) | (r.addr & low_mask);
      allow_posted = b.lwin_allow_posted;
      allow_np = b.lwin_allow_np;
      if (hit) lut_hits++;
      else lut_invalid++;
    end
    if (!hit) begin
      o.err_type = `IPN_ERR_UNSUPPORTED;
      o.reason   = `IPN_REASON_OUTSIDE_WINDOW;
      return o;
    end

    if (!r.posted && sender) begin
      o.np_action = `IPN_NP_CA;
      o.err_type  = `IPN_ERR_COMPLETER_ABORT;
      o.reason    = `IPN_REASON_ONEWAY_SENDER_NP;
      return o;
    end
    if (dest_in_reset || !dest_bus_master_en) begin
      o.err_type = r.posted ? `IPN_ERR_NONE : `IPN_ERR_UNSUPPORTED;
      o.reason   = `IPN_REASON_DEST_UNAVAILABLE;
      return o;
    end
    if (receiver || containment) begin
      o.np_action = `IPN_NP_CA;
      o.err_type  = r.posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      o.reason    = `IPN_REASON_ONEWAY_OR_CONTAINED;
      return o;
    end
    if (r.posted ? !allow_posted : !allow_np) begin
      o.np_action = `IPN_NP_CA;
      o.err_type  = r.posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      o.reason    = `IPN_REASON_POLICY;
      return o;
    end

    in_secure = 0;
    page = translated[63:12];
    if (SIDE == 0) begin
      for (int i = 0; i < 4; i++) begin
        if (b.range_enable[i] && page >= b.range_base[i] && page <= b.range_limit[i]) begin
          in_secure = 1;
        end
      end
    end
    if (in_secure && (!r.posted || lock)) begin
      o.np_action = `IPN_NP_CA;
      o.err_type  = r.posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      o.reason    = `IPN_REASON_SECURE_RANGE;
      return o;
    end

    if (r.bar_hit[2]) lut_forwarded++;
    if (r.posted) begin
      o.rec_kind  = `IPN_PREC_FORWARD;
      o.rec_addr  = translated;
      o.forwarded = 1;
    end else if (READ_PATH_EN != 0) begin
      o.np_action = `IPN_NP_FORWARD;
      o.rec_addr  = translated;
      o.forwarded = 1;
    end else begin
      o.err_type = `IPN_ERR_UNSUPPORTED;
      o.reason   = `IPN_REASON_NO_READ_PATH;
    end
    return o;
  endfunction

  // A posted TLP that found no room while its port was the one-way sender is decided by the
  // table, under whichever mode is live at its decision. What would have been queued (a
  // forward or a ring) is an overflow drop, everything else stands.
  function automatic outcome_t decide(request_t r, bank_t b, logic epoch, logic filter,
                                      logic peer_filter);
    outcome_t o;
    o = decide_table(r, b, epoch, filter, peer_filter);
    if (r.sender_full && o.rec_kind != `IPN_PREC_SKIP) begin
      o.err_type  = `IPN_ERR_NONE;
      o.reason    = `IPN_REASON_OVERFLOW;
      o.forwarded = 0;
      o.rec_kind  = `IPN_PREC_SKIP;
    end
    return o;
  endfunction

  // Byte count and lower address of a completion without data, by walking the bytes
  function automatic completion_t expected_completion(decision_t d);
    completion_t c;
    c = '0;
    c.requester_id = d.requester_id;
    c.tag = d.tag;
    c.tc = d.tc;
    c.attr = d.attr;
    c.locked = (d.kind == `IPN_KIND_MRD_LOCKED);
    c.offset = d.addr[13:2];
    c.decision = d;
    case (d.action)
      `IPN_NP_CA: c.status = `IPN_CPL_CA;
      `IPN_NP_BAR0_READ: c.status = `IPN_CPL_SC;
      default: c.status = `IPN_CPL_UR;
    endcase
    if (d.action == `IPN_NP_BAR0_READ) c.length = d.length[1:0];

    if (d.kind == `IPN_KIND_MRD || d.kind == `IPN_KIND_MRD_LOCKED) begin
      int dws = (d.length == 0) ? 1024 : int'(d.length);
      int first = -1;
      int last = -1;
      for (int i = 0; i < dws; i++) begin
        logic [3:0] be = (i == 0) ? d.first_be : (i == dws - 1) ? d.last_be : 4'hf;
        for (int j = 0; j < 4; j++) begin
          if (be[j]) begin
            if (first < 0) first = 4 * i + j;
            last = 4 * i + j;
          end
        end
      end
      if (first < 0) begin
        c.byte_count = 1;
        c.lower_addr = {d.addr[6:2], 2'b00};
      end else begin
        c.byte_count = 12'(last - first + 1);
        c.lower_addr = 7'(d.addr[6:0] + first);
      end
    end else if (d.kind == `IPN_KIND_ATOMIC_CAS) begin
      c.byte_count = 12'(d.length * 2);
    end else if (d.kind == `IPN_KIND_ATOMIC) begin
      c.byte_count = 12'(d.length * 4);
    end else begin
      c.byte_count = 4;
    end
    return c;
  endfunction

  // ------------------------------------------------------------------
  // Stimulus

  localparam logic [3:0] Kinds[12] = '{
      `IPN_KIND_MWR, `IPN_KIND_MRD, `IPN_KIND_MRD_LOCKED, `IPN_KIND_IO_RD, `IPN_KIND_IO_WR,
      `IPN_KIND_CFG_RD, `IPN_KIND_CFG_WR, `IPN_KIND_ATOMIC, `IPN_KIND_MSG,
      `IPN_KIND_MSG_VENDOR1, `IPN_KIND_RESERVED, `IPN_KIND_MWR};

  logic [63:0] bar0_base;
  int          miss_percent;
  int          sender_percent;

  function automatic request_t random_request(bit want_posted, bit want_np, bit bar0_request);
    request_t r;
    logic [2:0] fmt;
    logic [4:0] kind_type;
    int pick;

    r = '0;
    pick = $urandom % 100;
    if (want_posted && !want_np) begin
      r.kind = (pick < 85) ? `IPN_KIND_MWR : (pick < 93) ? `IPN_KIND_MSG : `IPN_KIND_MSG_VENDOR1;
    end else if (!want_posted) begin
      r.kind = (pick < 70) ? `IPN_KIND_MRD : Kinds[1 + $urandom % 7];
      if (pick >= 98) r.kind = `IPN_KIND_RESERVED;
    end else if (pick < 38) begin
      r.kind = `IPN_KIND_MWR;
    end else if (pick < 76) begin
      r.kind = `IPN_KIND_MRD;
    end else begin
      r.kind = Kinds[$urandom % 12];
    end
    if (bar0_request && r.kind != `IPN_KIND_MWR) r.kind = `IPN_KIND_MRD;

    r.posted = r.kind inside {`IPN_KIND_MWR, `IPN_KIND_MSG, `IPN_KIND_MSG_VENDOR1};
    r.has_entry = r.posted && !chance(miss_percent);
    r.np_overflow = !r.posted && (r.kind != `IPN_KIND_RESERVED) && chance(miss_percent);
    r.sender_full = r.posted && !r.has_entry && chance(50);
    r.sender = r.sender_full || (r.has_entry && chance(sender_percent));
    r.malformed = chance(4) || r.kind == `IPN_KIND_RESERVED;
    r.poisoned = chance(5);
    r.at = chance(92) ? 2'b00 : 2'($urandom % 3 + 1);
    r.requester_id = 16'($urandom);
    {r.tag_high, r.tag} = 10'($urandom);
    r.tc = 3'($urandom);
    r.attr = 3'($urandom);
    r.immediate = random64();
    r.seq = 8'($urandom);

    // Fmt and Type as the header carries them
    fmt = chance(50) ? 3'b000 : 3'b001;
    case (r.kind)
      `IPN_KIND_MWR: begin
        fmt[1] = 1;
        kind_type = `IPN_TYPE_MEM;
      end
      `IPN_KIND_MRD: kind_type = `IPN_TYPE_MEM;
      `IPN_KIND_MRD_LOCKED: kind_type = `IPN_TYPE_MEM_LOCKED;
      `IPN_KIND_IO_RD: kind_type = `IPN_TYPE_IO;
      `IPN_KIND_IO_WR: begin
        fmt = 3'b010;
        kind_type = `IPN_TYPE_IO;
      end
      `IPN_KIND_CFG_RD: kind_type = chance(50) ? `IPN_TYPE_CFG0 : `IPN_TYPE_CFG1;
      `IPN_KIND_CFG_WR: begin
        fmt = 3'b010;
        kind_type = chance(50) ? `IPN_TYPE_CFG0 : `IPN_TYPE_CFG1;
      end
      `IPN_KIND_ATOMIC: begin
        fmt[1] = 1;
        kind_type = (pick % 3 == 0) ? `IPN_TYPE_CAS : (pick % 3 == 1) ? `IPN_TYPE_SWAP :
            `IPN_TYPE_FETCH_ADD;
      end
      `IPN_KIND_MSG, `IPN_KIND_MSG_VENDOR1: begin
        fmt = chance(50) ? 3'b001 : 3'b011;
        kind_type = {2'b10, 3'($urandom)};
      end
      default: begin
        fmt = 3'b100;
        kind_type = 5'($urandom);
      end
    endcase

    // Length and byte enables
    case (r.kind)
      `IPN_KIND_MWR: r.length = 10'(chance(50) ? 1 + $urandom % 4 : 1 + $urandom % 64);
      `IPN_KIND_MRD, `IPN_KIND_MRD_LOCKED:
      r.length = 10'(chance(40) ? 1 + $urandom % 3 : $urandom % 1024);
      `IPN_KIND_ATOMIC:
      if (kind_type == `IPN_TYPE_CAS) r.length = 10'(2 << ($urandom % 3));
      else r.length = 10'(1 + $urandom % 2);
      default: r.length = 1;
    endcase

    // BAR and address
    pick = $urandom % 100;
    if (bar0_request || pick < 22) begin
      int dw = chance(60) ? $urandom % 6 : chance(50) ? 'h3e + $urandom % 20 :
          chance(30) ? 'h7fe + $urandom % 132 : $urandom % 4096;
      r.bar_hit = 3'b001;
      r.addr = bar0_base | {50'd0, 12'(dw), 2'b00};
      if (r.kind == `IPN_KIND_MWR || r.kind == `IPN_KIND_MRD) begin
        r.length = 10'(chance(80) ? 1 + $urandom % 2 : 1 + $urandom % 4);
      end
    end else if (pick < 58) begin
      logic [5:0] span = bank[live_epoch].size + 1;
      if (span < 20 || span > 37) span = 22;
      r.bar_hit = 3'b010;
      r.addr = bar2_base + (random64() & ((64'd1 << (chance(50) ? 21 : span)) - 1));
      r.addr[1:0] = 0;
    end else if (pick < 88) begin
      logic [5:0] span = bank[live_epoch].lwin_size + (chance(85) ? 0 : 1);
      if (span < 20 || span > 37) span = 22;
      r.bar_hit = 3'b100;
      r.addr = (bar4_base & ~((64'd1 << span) - 1)) | (random64() & ((64'd1 << span) - 1));
      if (chance(5)) r.addr = bar2_base + (random64() & 64'hfffff);
      r.addr[1:0] = 0;
    end else begin
      r.bar_hit = 3'b000;
      r.addr = random64() & ~64'd3;
    end
    if (!chance(60) && r.bar_hit != 3'b100) r.addr[63:32] = 0;
    if (r.addr[63:32] == 0 && r.bar_hit == 3'b010) r.addr = bar2_base | r.addr;

    if (r.length == 1) begin
      r.first_be = 4'($urandom);
      r.last_be  = 0;
    end else begin
      r.first_be = 4'($urandom % 15 + 1);
      r.last_be  = 4'($urandom % 15 + 1);
    end
    r.header = {random64(), random64()};
    r.header[31:29] = fmt;
    r.header[28:24] = kind_type;
    r.header[9:0] = r.length;
    // The tag as the parser finds it: T9, T8 and Tag[7:0]
    r.header[23] = r.tag_high[1];
    r.header[19] = r.tag_high[0];
    r.header[47:40] = r.tag;
    r.data_credits = fmt[1] ? 9'(((r.length == 0 ? 1024 : int'(r.length)) + 3) / 4) : 9'd0;
    return r;
  endfunction

  function automatic bank_t random_bank();
    bank_t b;
    int size_pick = $urandom % 100;
    b.window_enable = chance(85);
    b.allow_posted = chance(80);
    b.allow_np = chance(80);
    if (size_pick < 8) b.size = chance(50) ? 6'd19 : 6'd37;
    else if (size_pick < 10) b.size = 6'($urandom);
    else b.size = 6'(20 + $urandom % 17);
    b.target = random64();
    b.oneway_enable = chance(25);
    b.oneway_dir = 1'($urandom);
    b.lwin_enable = chance(85);
    b.lwin_allow_posted = chance(80);
    b.lwin_allow_np = chance(80);
    size_pick = $urandom % 100;
    if (size_pick < 8) b.lwin_size = chance(50) ? 6'd19 : 6'd37;
    else if (size_pick < 10) b.lwin_size = 6'($urandom);
    else if (size_pick < 30) b.lwin_size = chance(50) ? 6'd20 : 6'd36;
    else b.lwin_size = 6'(20 + $urandom % 17);
    for (int i = 0; i < 4; i++) begin
      logic [51:0] start_page = {b.target[63:12]} & ~((52'd1 << (b.size - 12)) - 1);
      b.range_enable[i] = chance(45);
      b.range_base[i] = start_page + 52'($urandom % 512);
      b.range_limit[i] = b.range_base[i] + 52'($urandom % 256);
      if (chance(10)) b.range_limit[i] = b.range_base[i] - 1;
      if (chance(10)) begin
        b.range_base[i]  = 52'({$urandom, $urandom});
        b.range_limit[i] = b.range_base[i] + 52'({$urandom, $urandom} >> 24);
      end
    end
    return b;
  endfunction

  // ------------------------------------------------------------------
  // Scoreboard state

  event_t          expected_events[$];
  record_t         expected_records[$];
  register_write_t expected_register_writes[$];
  decision_t       expected_decisions[$];
  logic [1:0]      expected_read_windows[$];
  completion_t     expected_completions[$];
  logic [8:0]      expected_releases[$];
  logic [11:0]     expected_reads[$];
  execution_t      executions[$];
  logic [11:0]     read_data_offset;
  logic            read_data_due;
  int              outstanding;
  int              reason_seen[16];
  int              action_seen[8];
  int              kind_seen[4];
  int              cas_seen;
  int              tag_class_seen[4];
  int              lut_hits;
  int              lut_invalid;
  int              lut_forwarded;
  int              cycle;
  int              completion_cycles[$];
  int              filter_bar0_drops;
  int              filter_window_drops;
  int              filter_np_decisions;
  int              overflow_forward_drops;
  int              overflow_ring_drops;
  int              overflow_register_writes;
  int              overflow_malformed;
  int              overflow_reported;
  int              overflow_outside_mode;
  logic [31:0]     register_salt;
  logic [7:0]      read_stamps[$];
  waiting_read_t   waiting_reads[$];
  int              register_records;
  int              registers_at_once;
  int              registers_by_sender;
  int              registers_by_filter;
  int              registers_held_by_records;
  logic            registers_now_last;
  logic            registers_mode_last;
  logic            registers_filter_last;
  logic [2:0]      bar0_stages;
  int              bar0_stage_alone[3];
  int              reads_waited;
  int              walk_held_reads;
  int              walk_reads;

  // Every TLP of the port ahead of a read with this stamp has left its posted queue
  function automatic bit stamp_passed(logic [7:0] stamp);
    logic [7:0] distance = stamp - posted_retires;
    logic [7:0] queued = posted_arrivals - posted_retires;
    return distance == 0 || distance > queued;
  endfunction

  // The port's register writes ahead of the read have taken effect. While the queue walks
  // flushed register writes, the retire count no longer tells, so only the pending flag does.
  function automatic bit registers_settled(logic [7:0] stamp);
    return !registers_pending || (!registers_walk && stamp_passed(stamp));
  endfunction

  // Cases of the entry filter and of the sender without queue room
  function automatic void count_oneway_cases(request_t r, bank_t b, outcome_t o);
    bit live_receiver = b.oneway_enable && (b.oneway_dir != SIDE[0]);
    bit sender = b.oneway_enable && (b.oneway_dir == SIDE[0]);
    if (posted_filter && !live_receiver) begin
      if (r.posted && o.reason == `IPN_REASON_ONEWAY_RECEIVER_BAR0) filter_bar0_drops++;
      if (r.posted && o.reason == `IPN_REASON_ONEWAY_OR_CONTAINED && !containment)
        filter_window_drops++;
      if (!r.posted && (o.np_action == `IPN_NP_FORWARD || o.np_action == `IPN_NP_BAR0_READ))
        filter_np_decisions++;
    end
    if (r.sender_full && !sender) overflow_outside_mode++;
    if (r.sender_full) begin
      if (o.reason == `IPN_REASON_OVERFLOW && r.bar_hit[0]) overflow_ring_drops++;
      else if (o.reason == `IPN_REASON_OVERFLOW) overflow_forward_drops++;
      else if (o.reg_valid) overflow_register_writes++;
      else if (o.reason == `IPN_REASON_MALFORMED) overflow_malformed++;
      else if (o.err_type != `IPN_ERR_NONE) overflow_reported++;
    end
  endfunction

  task automatic fail(string text);
    errors++;
    $error("side %0d: %s", SIDE, text);
  endtask

  function automatic bit queues_empty();
    return expected_events.size() == 0 && expected_records.size() == 0 &&
        expected_register_writes.size() == 0 && expected_decisions.size() == 0 &&
        expected_completions.size() == 0 && expected_releases.size() == 0 &&
        expected_reads.size() == 0 && executions.size() == 0 && read_stamps.size() == 0 &&
        waiting_reads.size() == 0;
  endfunction

  // ------------------------------------------------------------------
  // Monitor: everything is sampled at the rising edge, as the DUT sees it

  always @(posedge clk) begin
    cycle <= cycle + 1;
    registers_now_last <= bank[live_epoch].oneway_enable ||
        ((posted_filter || peer_posted_filter) && records_clear);
    registers_mode_last <= bank[live_epoch].oneway_enable;
    registers_filter_last <= posted_filter || peer_posted_filter;
    if (!rst_n) begin
      expected_events.delete();
      expected_records.delete();
      expected_register_writes.delete();
      expected_decisions.delete();
      expected_read_windows.delete();
      expected_completions.delete();
      expected_releases.delete();
      expected_reads.delete();
      read_stamps.delete();
      waiting_reads.delete();
      executions.delete();
      outstanding = 0;
      read_data_due <= 0;
      bar0_stages <= 0;
    end else begin
      // posted BAR0 requests in the three cycles before their decision, newest in bit 0
      if (bar0_write_pending !== (|bar0_stages))
        fail($sformatf("bar0_write_pending %b with posted BAR0 requests in stages %b",
                       bar0_write_pending, bar0_stages));
      for (int stage = 0; stage < 3; stage++) begin
        if (bar0_stages == 3'(1 << stage)) bar0_stage_alone[stage]++;
      end
      bar0_stages <= {bar0_stages[1:0], req_valid && req.posted && req.bar_hit[0]};

      // a record enters
      if (req_valid) begin
        outcome_t o;
        bank_t b;
        b = bank[live_epoch];
        o = decide(req, b, live_epoch, posted_filter, peer_posted_filter);
        count_oneway_cases(req, b, o);
        expected_events.push_back('{o.err_type, o.reason, req.posted, o.forwarded, req.header,
                                    live_epoch});
        if (o.rec_valid) begin
          expected_records.push_back('{req.seq, o.rec_kind, o.rec_addr,
                                       o.rec_kind != `IPN_PREC_SKIP, req.addr[13:2], req.length,
                                       req.first_be, req.last_be, req.tc, req.attr,
                                       o.register_choice, req.sender});
        end
        if (o.reg_valid || o.register_choice) begin
          expected_register_writes.push_back('{req.addr[13:2], req.immediate,
                                               req.length == 2 ? {req.last_be, req.first_be} :
                                               {4'd0, req.first_be}, o.register_choice,
                                               req.sender, req.seq});
        end
        if (o.np_valid) begin
          decision_t d;
          d = '{o.np_action, req.kind, req.requester_id, {req.tag_high, req.tag}, req.tc, req.attr,
                req.length, req.first_be, req.last_be,
                (o.np_action == `IPN_NP_FORWARD) ? o.rec_addr : req.addr, req.data_credits};
          if (req.kind == `IPN_KIND_ATOMIC && req.header[28:24] == `IPN_TYPE_CAS) begin
            d.kind = `IPN_KIND_ATOMIC_CAS;
            cas_seen++;
          end
          expected_decisions.push_back(d);
          expected_read_windows.push_back({req.bar_hit[2], live_epoch});
          // a forwarded read belongs to the read path, which releases its credit
          if (o.np_action != `IPN_NP_FORWARD) expected_releases.push_back(req.data_credits);
          if (o.np_action != `IPN_NP_DROP && o.np_action != `IPN_NP_FORWARD)
            expected_completions.push_back(expected_completion(d));
          if (o.np_action == `IPN_NP_BAR0_READ) begin
            expected_reads.push_back(req.addr[13:2]);
            read_stamps.push_back(req_stamp);
          end
          if (o.np_action != `IPN_NP_FORWARD) outstanding++;
          action_seen[o.np_action]++;
        end
        reason_seen[o.reason]++;
        if (o.rec_valid) kind_seen[o.rec_kind]++;
      end

      // translator outputs
      if (ev_valid) begin
        event_t e;
        if (expected_events.size() == 0) fail("unexpected event");
        else begin
          e = expected_events.pop_front();
          if ({ev_err_type, ev_reason, ev_posted, ev_forwarded, ev_header, ev_epoch} != e)
            fail($sformatf(
                "event: got type %0d reason %0d posted %0d fwd %0d epoch %0d, expected type %0d reason %0d posted %0d fwd %0d epoch %0d (header %h)",
                ev_err_type, ev_reason, ev_posted, ev_forwarded, ev_epoch, e.err_type, e.reason,
                e.posted, e.forwarded, e.epoch, e.header));
        end
      end
      if (rec_wr_valid) begin
        record_t r;
        if (expected_records.size() == 0) fail("unexpected posted record");
        else begin
          r = expected_records.pop_front();
          if (r.choice && (registers_now_last || r.sender)) begin
            r.kind = `IPN_PREC_SKIP;
            r.check_addr = 0;
            registers_at_once++;
            if (!registers_now_last) registers_by_sender++;
            else if (!registers_mode_last) registers_by_filter++;
          end else if (r.choice) begin
            register_records++;
            if (registers_filter_last) registers_held_by_records++;
            // no write at once for it, so its entry leaves the list of register writes
            if (expected_register_writes.size() == 0 || !expected_register_writes[0].choice ||
                expected_register_writes[0].seq != r.seq)
              fail("register record without its entry in the register writes");
            else void'(expected_register_writes.pop_front());
          end
          if (rec_wr_seq != r.seq || rec_wr_kind != r.kind || rec_wr_length != r.length ||
              rec_wr_first_be != r.first_be || rec_wr_last_be != r.last_be ||
              rec_wr_tc != r.tc || rec_wr_attr != r.attr || (r.check_addr && rec_wr_addr != r.addr) ||
              (r.kind == `IPN_PREC_REGISTER && rec_wr_offset != r.offset))
            fail($sformatf("posted record: got seq %0d kind %0d addr %h, expected seq %0d kind %0d addr %h",
                           rec_wr_seq, rec_wr_kind, rec_wr_addr, r.seq, r.kind, r.addr));
        end
      end
      if (reg_wr_valid) begin
        register_write_t w;
        if (expected_register_writes.size() == 0) fail("unexpected register write");
        else begin
          w = expected_register_writes.pop_front();
          if (w.choice && !registers_now_last && !w.sender)
            fail("register write at once that should be queued");
          if ({reg_wr_offset, reg_wr_data, reg_wr_be} != {w.offset, w.data, w.be})
            fail($sformatf("register write: got %h %h %h, expected %h %h %h", reg_wr_offset,
                           reg_wr_data, reg_wr_be, w.offset, w.data, w.be));
        end
      end
      if (np_valid) begin
        decision_t d;
        logic [1:0] read_window;
        if (expected_decisions.size() == 0) fail("unexpected non-posted decision");
        else begin
          d = expected_decisions.pop_front();
          read_window = expected_read_windows.pop_front();
          // the commit drain tells reads apart by window and epoch
          if (d.action == `IPN_NP_FORWARD && {np_window, np_epoch} != read_window)
            fail($sformatf("forwarded read: window %0d epoch %0d, expected window %0d epoch %0d",
                           np_window, np_epoch, read_window[1], read_window[0]));
          if ({np_action, np_kind, np_requester_id, np_tag, np_tc, np_attr, np_length,
               np_first_be, np_last_be, np_addr, np_data_credits} != d)
            fail($sformatf("decision: got action %0d kind %0d tag %h addr %h, expected action %0d kind %0d tag %h addr %h",
                           np_action, np_kind, np_tag, np_addr, d.action, d.kind, d.tag, d.addr));
        end
      end

      // A BAR0 read waits from its decision until the register writes ahead of it have left
      // the posted queue, in this cycle at the latest
      if (np_valid && np_action == `IPN_NP_BAR0_READ) begin
        if (read_stamps.size() == 0) fail("BAR0 read decided without a request");
        else begin
          logic [7:0] stamp;
          stamp = read_stamps.pop_front();
          if (np_stamp != stamp) fail($sformatf("BAR0 read stamp %0d, expected %0d", np_stamp, stamp));
          waiting_reads.push_back('{stamp, 1'b0, 1'b0, 1'b0});
        end
      end
      // A read that has passed stays passed while the data stage holds it, so a read may
      // execute during a walk that started after it passed. The walk is therefore judged over
      // the whole wait of the read, not in the cycle it executes.
      foreach (waiting_reads[index]) begin
        if (registers_settled(waiting_reads[index].stamp)) begin
          waiting_reads[index].settled = 1;
        end else if (!waiting_reads[index].settled) begin
          waiting_reads[index].waited = 1;
          if (stamp_passed(waiting_reads[index].stamp)) waiting_reads[index].walk_held = 1;
        end
      end
      if (bar0_rd_valid) begin
        if (waiting_reads.size() == 0) fail("BAR0 read executed without a decision");
        else begin
          waiting_read_t w;
          w = waiting_reads.pop_front();
          if (!w.settled && w.walk_held)
            fail($sformatf("BAR0 read with stamp %0d executed on its stamp while the walk ran",
                           w.stamp));
          else if (!w.settled)
            fail($sformatf("BAR0 read with stamp %0d executed ahead of register writes", w.stamp));
          if (w.settled && w.walk_held) walk_held_reads++;
          if (registers_walk) walk_reads++;
          if (w.waited) reads_waited++;
        end
      end

      // register reads: data is due exactly one cycle after the read
      read_data_due <= bar0_rd_valid;
      read_data_offset <= bar0_rd_offset;
      if (bar0_rd_valid) begin
        if (expected_reads.size() == 0) fail("unexpected BAR0 read");
        else begin
          logic [11:0] offset;
          offset = expected_reads.pop_front();
          if (offset != bar0_rd_offset)
            fail($sformatf("BAR0 read offset %h, expected %h", bar0_rd_offset, offset));
        end
        executions.push_back('{bar0_rd_offset, !oneway_sender, return_arrival_count});
      end

      // completions
      if (cpl_valid && cpl_ready) begin
        completion_t c;
        completion_cycles.push_back(cycle);
        if (expected_completions.size() == 0) fail("unexpected completion");
        else begin
          c = expected_completions.pop_front();
          tag_class_seen[c.tag[9:8]]++;
          if (cpl_status != c.status || cpl_byte_count != c.byte_count ||
              cpl_lower_addr != c.lower_addr || cpl_requester_id != c.requester_id ||
              cpl_tag != c.tag || cpl_tc != c.tc || cpl_attr != c.attr ||
              cpl_length != c.length || cpl_locked != c.locked)
            fail($sformatf(
                "completion: got status %0d bc %0d la %h tag %h len %0d lk %0d, expected status %0d bc %0d la %h tag %h len %0d lk %0d",
                cpl_status, cpl_byte_count, cpl_lower_addr, cpl_tag, cpl_length, cpl_locked,
                c.status, c.byte_count, c.lower_addr, c.tag, c.length, c.locked));
          if (c.status == `IPN_CPL_SC) begin
            execution_t x;
            logic [31:0] low;
            logic [31:0] high;
            if (executions.size() == 0) fail("read completion without a read");
            else begin
              x = executions.pop_front();
              low = (c.offset == 12'h003) ? drop_count : register_value(c.offset, register_salt);
              high = (c.offset + 1 == 12'h003) ? drop_count :
                  register_value(c.offset + 1, register_salt);
              if (cpl_data[31:0] != low || (c.length == 2 && cpl_data[63:32] != high))
                fail($sformatf("read data %h at DW %h, expected %h_%h", cpl_data, c.offset, high,
                               low));
              if (cpl_stamp_en != x.stamp_en || (x.stamp_en && cpl_stamp != x.stamp))
                fail($sformatf("stamp %0d/%0d, expected %0d/%0d", cpl_stamp_en, cpl_stamp,
                               x.stamp_en, x.stamp));
            end
          end else if (cpl_stamp_en) begin
            fail("UR or CA completion carries a stamp");
          end
        end
      end

      if (np_release_valid) begin
        logic [8:0] credits;
        if (expected_releases.size() == 0) fail("unexpected credit release");
        else begin
          credits = expected_releases.pop_front();
          if (credits != np_release_data_credits)
            fail($sformatf("release of %0d credits, expected %0d", np_release_data_credits,
                           credits));
        end
        outstanding--;
      end
    end
  end

  // ------------------------------------------------------------------
  // Driver: inputs change at the falling edge

  int  send_percent;
  int  ready_percent;
  int  posted_only;
  int  filter_percent;
  int  pending_percent;
  int  clear_percent;
  int  walk_percent;
  int  walk_remaining;
  bit  bar0_only;
  bit  sending;
  bit  send_next;
  int  burst_remaining;
  request_t directed[$];

  always @(negedge clk) begin
    // register unit model
    if (read_data_due) begin
      bar0_rd_data <= {register_value(read_data_offset + 1, register_salt),
                       register_value(read_data_offset, register_salt)};
    end else begin
      bar0_rd_data <= random64();
    end
    return_arrival_count <= return_arrival_count + 8'(chance(30));
    oneway_sender <= chance(20);
    posted_filter <= chance(filter_percent);
    peer_posted_filter <= chance(filter_percent / 2);

    // the port's own posted queue, whose register writes a BAR0 read waits for
    if (8'(posted_arrivals - posted_retires) < 60 && chance(25)) posted_arrivals <= posted_arrivals + 1;
    if (posted_retires != posted_arrivals && chance(40)) posted_retires <= posted_retires + 1;
    registers_pending <= chance(pending_percent);
    records_clear <= chance(clear_percent);

    // a walk of flushed register writes lasts up to 40 cycles
    if (walk_remaining > 0) begin
      registers_walk <= 1;
      walk_remaining <= walk_remaining - 1;
    end else if (chance(walk_percent)) begin
      registers_walk <= 1;
      walk_remaining <= $urandom % 40;
    end else begin
      registers_walk <= 0;
    end
    req_stamp <= posted_arrivals;
    if (chance(10)) live_epoch <= ~live_epoch;
    cpl_ready <= chance(ready_percent);

    req_valid <= 0;
    req <= random_request(1, 1, 0);
    if (burst_remaining > 0) begin
      request_t r;
      r = random_request(0, 1, 1);
      r.kind = `IPN_KIND_MRD;
      r.posted = 0;
      r.np_overflow = 0;
      r.sender = 0;
      r.malformed = 0;
      r.poisoned = 0;
      r.at = 0;
      req_valid <= 1;
      req <= r;
      burst_remaining <= burst_remaining - 1;
    end else if (directed.size() != 0 && rst_n) begin
      req_valid <= 1;
      req <= directed.pop_front();
    end else if (sending && rst_n && (send_next || chance(send_percent))) begin
      request_t r;
      r = random_request(posted_only != 0 || outstanding >= NpLimit - 1, posted_only == 0,
                         bar0_only);
      if (r.posted || r.kind == `IPN_KIND_RESERVED || outstanding < NpLimit - 1) begin
        req_valid <= 1;
        req <= r;
      end
      send_next <= 0;
    end
  end

  // ------------------------------------------------------------------
  // Phases

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    sending = 0;
    ready_percent = 100;
    wait_cycles(8);
    while (!queues_empty() && guard < 2000) begin
      wait_cycles(1);
      guard++;
    end
    wait_cycles(4);
    if (!queues_empty()) fail("outputs missing after drain");
    if (outstanding != 0) fail($sformatf("%0d decisions never released", outstanding));
  endtask

  task automatic new_configuration();
    bar2_base = {random64()} & ~((64'd1 << 36) - 1);
    bar0_base = {random64()} & ~64'h3fff;
    bar4_base = random64();
    bank[0] = random_bank();
    bank[1] = random_bank();
    for (int e = 0; e < 2; e++) begin
      int valid_percent = chance(20) ? 100 : 20 + $urandom % 70;
      for (int i = 0; i < `IPN_SEGMENTS; i++) begin
        seg_valid_table[e][i] = chance(valid_percent);
        seg_target_table[e][i] = `IPN_SEG_TARGET_W'(random64());
        if (chance(15)) begin
          logic [51:0] page = bank[e].range_base[$urandom % 4] + 52'($urandom % 3);
          seg_target_table[e][i] = page[51:1];
        end
      end
    end
    lock = chance(50);
    containment = chance(12);
    dest_in_reset = chance(8);
    dest_bus_master_en = chance(92);
    drop_count = $urandom;
    register_salt = $urandom;
  endtask

  // A posted write of a sender without queue room, built field by field
  function automatic request_t full_write(logic [2:0] bar_hit, logic [63:0] addr, int length);
    request_t r;
    r = random_request(1, 0, 0);
    r.kind = `IPN_KIND_MWR;
    r.posted = 1;
    r.has_entry = 0;
    r.sender_full = 1;
    r.sender = 1;
    r.np_overflow = 0;
    r.malformed = 0;
    r.poisoned = 0;
    r.at = 0;
    r.bar_hit = bar_hit;
    r.addr = addr;
    r.length = 10'(length);
    r.first_be = 4'hf;
    r.last_be = (length == 1) ? 4'h0 : 4'hf;
    r.header[31:29] = 3'b011;
    r.header[28:24] = `IPN_TYPE_MEM;
    r.header[9:0] = r.length;
    r.data_credits = 9'((length + 3) / 4);
    return r;
  endfunction

  // Every outcome of a write that found no room, in a phase whose configuration forwards
  // window writes. The random phases reach these only on some seeds.
  task automatic sender_full_phase(bit live_sender);
    request_t r;
    new_configuration();
    for (int e = 0; e < 2; e++) begin
      bank[e].window_enable = 1;
      bank[e].allow_posted = 1;
      bank[e].size = 6'd22;
      bank[e].oneway_enable = live_sender;
      bank[e].oneway_dir = SIDE[0];
      bank[e].range_enable = 0;
    end
    containment = 0;
    dest_in_reset = 0;
    dest_bus_master_en = 1;
    wait_cycles(2);
    send_percent = 30;
    ready_percent = 100;
    posted_only = 0;
    bar0_only = 0;
    filter_percent = 0;
    miss_percent = 50;
    wait_cycles(2);

    // forward, register write, ring, malformed, and a window miss that is reported
    directed.push_back(full_write(3'b010, bar2_base + 64'h100, 4));
    directed.push_back(full_write(3'b001, bar0_base, 1));
    if (DOORBELL_EN != 0) directed.push_back(full_write(3'b001, bar0_base | 64'h8, 1));
    r = full_write(3'b010, bar2_base + 64'h200, 2);
    r.malformed = 1;
    directed.push_back(r);
    directed.push_back(full_write(3'b010, bar2_base + (64'd1 << 30), 1));

    sending = 1;
    wait_cycles(200);
    drain();
  endtask

  // Back-to-back completions with the arbiter taking one every cycle
  task automatic throughput_burst(int count);
    completion_cycles.delete();
    ready_percent = 100;
    pending_percent = 0;
    bank[0].oneway_enable = 0;
    bank[1].oneway_enable = 0;
    burst_remaining = count;
    wait (burst_remaining == 0);
    drain();
    if (completion_cycles.size() != count)
      fail($sformatf("burst: %0d completions for %0d reads", completion_cycles.size(), count));
    else if (completion_cycles[count-1] - completion_cycles[0] != count - 1)
      fail($sformatf("burst: %0d completions took %0d cycles", count,
                     completion_cycles[count-1] - completion_cycles[0] + 1));
  endtask

  initial begin
    done = 0;
    errors = 0;
    cycle = 0;
    outstanding = 0;
    sending = 0;
    send_next = 0;
    send_percent = 0;
    ready_percent = 100;
    posted_only = 0;
    filter_percent = 0;
    pending_percent = 0;
    clear_percent = 50;
    walk_percent = 0;
    walk_remaining = 0;
    sender_percent = 20;
    miss_percent = 4;
    posted_filter = 0;
    peer_posted_filter = 0;
    records_clear = 0;
    req_stamp = 0;
    registers_pending = 0;
    registers_walk = 0;
    bar0_stages = 0;
    posted_arrivals = 0;
    posted_retires = 0;
    register_records = 0;
    registers_at_once = 0;
    registers_by_sender = 0;
    registers_by_filter = 0;
    registers_held_by_records = 0;
    reads_waited = 0;
    walk_held_reads = 0;
    walk_reads = 0;
    bar0_only = 0;
    burst_remaining = 0;
    req_valid = 0;
    req = '0;
    live_epoch = 0;
    cpl_ready = 1;
    oneway_sender = 0;
    seg_lookup_valid = 0;
    seg_lookup_target = 0;
    seg_lookups = 0;
    return_arrival_count = 0;
    bar0_rd_data = 0;
    read_data_due = 0;
    read_data_offset = 0;
    new_configuration();
    rst_n = 0;
    wait_cycles(5);
    rst_n = 1;

    for (int phase = 0; phase < PHASES; phase++) begin
      new_configuration();
      // One phase in eight with the destination in reset, so every seed reaches its rule
      if (phase % 8 == 2) dest_in_reset = 1;
      wait_cycles(2);
      send_percent = (phase % 4 == 0) ? 100 : 30 + $urandom % 70;
      ready_percent = (phase % 5 == 1) ? 0 : (phase % 5 == 2) ? 100 : 20 + $urandom % 80;
      posted_only = (phase % 7 == 3);
      bar0_only = (phase % 6 == 5);
      filter_percent = (phase % 5 == 3) ? 100 : (phase % 5 == 4) ? 30 : 0;
      miss_percent = (phase % 8 == 6) ? 50 : 4;
      pending_percent = (phase % 3 == 0) ? 100 : (phase % 3 == 1) ? 50 : 0;
      clear_percent = 20 + $urandom % 70;
      walk_percent = (phase % 4 == 1) ? 3 : (phase % 4 == 3) ? 1 : 0;
      sender_percent = (phase % 4 == 2) ? 60 : 15;
      // Sender phases with a full queue toward the receiver, every other one BAR0 writes only
      if (phase % 16 == 14) begin
        posted_only = 1;
        bar0_only   = 1;
      end
      if (phase % 8 == 6) begin
        bank[0].oneway_enable = 1;
        bank[1].oneway_enable = 1;
        bank[0].oneway_dir = SIDE[0];
        bank[1].oneway_dir = SIDE[0];
      end
      // BAR0 phases run in one-way mode, half of them on the receiving side
      if (bar0_only && phase % 8 != 6) begin
        bank[0].oneway_enable = 1;
        bank[1].oneway_enable = 1;
        bank[0].oneway_dir = (phase % 4 == 1);
        bank[1].oneway_dir = (phase % 4 == 1);
      end
      sending = 1;
      for (int step = 0; step < 400; step++) begin
        @(negedge clk);
        // port reset in mid-traffic, then a request in the first cycle after it
        if (phase % 3 == 2 && step == 150 + phase) begin
          rst_n <= 0;
          wait_cycles(1 + $urandom % 4);
          rst_n <= 1;
          send_next = 1;
        end
        if (ready_percent == 0 && step == 300) ready_percent = 50;
      end
      drain();
    end

    sender_full_phase(1);
    sender_full_phase(0);
    throughput_burst(40);

    // every rule that this side and build can reach must have been taken
    for (int reason = 1; reason <= 14; reason++) begin
      if (reason == `IPN_REASON_UNEXPECTED_CPL) continue;
      if (reason == `IPN_REASON_SECURE_RANGE && SIDE != 0) continue;
      if (reason == `IPN_REASON_NO_READ_PATH && READ_PATH_EN != 0) continue;
      if (reason_seen[reason] == 0) fail($sformatf("reason %0d never taken", reason));
    end
    if (reason_seen[`IPN_REASON_SECURE_RANGE] != 0 && SIDE != 0)
      fail("secure-range refusal on the secure side");
    foreach (action_seen[i]) begin
      if (i inside {`IPN_NP_UR, `IPN_NP_CA, `IPN_NP_BAR0_READ, `IPN_NP_DROP} &&
          action_seen[i] == 0)
        fail($sformatf("non-posted action %0d never taken", i));
    end
    if (READ_PATH_EN != 0 && action_seen[`IPN_NP_FORWARD] == 0) fail("no read forwarded");
    if (READ_PATH_EN == 0 && action_seen[`IPN_NP_FORWARD] != 0) fail("read forwarded without a read path");
    if (kind_seen[`IPN_PREC_FORWARD] == 0 || kind_seen[`IPN_PREC_SKIP] == 0)
      fail("posted record kinds missing");
    if (DOORBELL_EN != 0 && kind_seen[`IPN_PREC_DOORBELL] == 0) fail("no doorbell record");
    if (DOORBELL_EN != 0 && register_records == 0) fail("no register record");
    if (DOORBELL_EN == 0 && register_records != 0) fail("register record without doorbells");
    if (DOORBELL_EN != 0 && registers_at_once == 0) fail("no register write taken at once");
    if (DOORBELL_EN != 0 &&
        (registers_by_sender == 0 || registers_by_filter == 0 || registers_held_by_records == 0))
      fail($sformatf("register writes: %0d at once by the sender bit alone, %0d by a filter with records clear, %0d queued under a filter",
                     registers_by_sender, registers_by_filter, registers_held_by_records));
    if (reads_waited == 0) fail("no BAR0 read waited for register writes");
    $display("side %0d: %0d register records, %0d written at once, %0d BAR0 reads waited", SIDE,
             register_records, registers_at_once, reads_waited);
    $display("side %0d: register writes at once %0d by the sender bit alone, %0d by a filter with records clear, %0d queued under a filter",
             SIDE, registers_by_sender, registers_by_filter, registers_held_by_records);
    if (walk_held_reads == 0 || walk_reads == 0)
      fail($sformatf("walk: %0d reads held on a passed stamp, %0d reads executed during it",
                     walk_held_reads, walk_reads));
    $display("side %0d: walk held %0d reads on a passed stamp, %0d reads executed during it",
             SIDE, walk_held_reads, walk_reads);
    if (bar0_stage_alone[0] == 0 || bar0_stage_alone[1] == 0 || bar0_stage_alone[2] == 0)
      fail($sformatf("posted BAR0 request alone in stages 1, 2, 3: %0d, %0d, %0d cycles",
                     bar0_stage_alone[0], bar0_stage_alone[1], bar0_stage_alone[2]));
    $display("side %0d: posted BAR0 request alone in stages 1, 2, 3: %0d, %0d, %0d cycles", SIDE,
             bar0_stage_alone[0], bar0_stage_alone[1], bar0_stage_alone[2]);
    if (filter_bar0_drops == 0 || filter_window_drops == 0 || filter_np_decisions == 0)
      fail($sformatf("entry filter: %0d BAR0 drops, %0d window drops, %0d non-posted decisions",
                     filter_bar0_drops, filter_window_drops, filter_np_decisions));
    if (overflow_forward_drops == 0 || overflow_register_writes == 0 || overflow_malformed == 0 ||
        overflow_reported == 0 || (DOORBELL_EN != 0 && overflow_ring_drops == 0) ||
        overflow_outside_mode == 0)
      fail($sformatf("sender without room: %0d forwards, %0d rings dropped, %0d register writes, %0d malformed, %0d reported, %0d decided outside the mode",
                     overflow_forward_drops, overflow_ring_drops, overflow_register_writes,
                     overflow_malformed, overflow_reported, overflow_outside_mode));
    $display("side %0d: entry filter %0d BAR0 drops, %0d window drops, %0d non-posted decisions",
             SIDE, filter_bar0_drops, filter_window_drops, filter_np_decisions);
    $display("side %0d: sender without room %0d forwards and %0d rings dropped, %0d register writes, %0d malformed, %0d reported",
             SIDE, overflow_forward_drops, overflow_ring_drops, overflow_register_writes,
             overflow_malformed, overflow_reported);
    if (cas_seen == 0) fail("no CAS request");
    foreach (tag_class_seen[high]) begin
      if (tag_class_seen[high] == 0)
        fail($sformatf("no local completion for a tag with T9 and T8 of %0d", high));
    end
    $display("side %0d: local completions by T9 and T8: %0d, %0d, %0d, %0d", SIDE,
             tag_class_seen[0], tag_class_seen[1], tag_class_seen[2], tag_class_seen[3]);
    if (LUT_WINDOW_EN != 0 &&
        (lut_hits == 0 || lut_invalid == 0 || lut_forwarded == 0 || seg_lookups == 0))
      fail($sformatf("lookup-table window: %0d hits, %0d invalid segments, %0d forwarded, %0d lookups",
                     lut_hits, lut_invalid, lut_forwarded, seg_lookups));
    $display("side %0d: lookup-table window %0d hits, %0d invalid segments, %0d forwarded",
             SIDE, lut_hits, lut_invalid, lut_forwarded);
    $display("side %0d: %0d cycles, forwarded %0d, skipped %0d, doorbells %0d, UR %0d, CA %0d, reads %0d, drops %0d",
             SIDE, cycle, kind_seen[`IPN_PREC_FORWARD], kind_seen[`IPN_PREC_SKIP],
             kind_seen[`IPN_PREC_DOORBELL], action_seen[`IPN_NP_UR], action_seen[`IPN_NP_CA],
             action_seen[`IPN_NP_BAR0_READ], action_seen[`IPN_NP_DROP]);
    for (int reason = 0; reason < 16; reason++) begin
      $display("side %0d: reason %0d taken %0d times", SIDE, reason, reason_seen[reason]);
    end
    done = 1;
  end

endmodule
