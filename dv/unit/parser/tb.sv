// Unit testbench of the ingress parser

`include "ipn_defs.vh"

module tb;

  import "DPI-C" function void pm_init();
  import "DPI-C" function int pm_port_reset(
    input longint cycle,
    input int base
  );
  import "DPI-C" function int pm_beat(
    input longint cycle,
    input int sop,
    input int eop,
    input int data[16],
    input longint bv,
    input int bar_hit,
    input int poison,
    input int mps
  );
  import "DPI-C" function int pm_alloc(
    input longint cycle,
    input int rows,
    input int credits,
    input int ok,
    input int seq,
    input int row
  );
  import "DPI-C" function int pm_rx_posted(
    input longint cycle,
    input int credits
  );
  import "DPI-C" function int pm_req(
    input longint cycle,
    input int posted,
    input int kind,
    input int header[4],
    input longint addr,
    input int length,
    input int first_be,
    input int last_be,
    input int requester_id,
    input int tag,
    input int tc,
    input int attr,
    input int at,
    input int bar_hit,
    input longint immediate,
    input int poisoned,
    input int malformed,
    input int has_entry,
    input int seq,
    input int row,
    input int data_credits,
    input int stamp,
    output int payload_dws,
    output int rows_start,
    output int rows
  );
  import "DPI-C" function int pm_payload_dw(input int j);
  import "DPI-C" function int pm_cpl(
    input longint cycle,
    input int header[4],
    input int poisoned,
    input int malformed
  );
  import "DPI-C" function int pm_cpl_beat(
    input longint cycle,
    input int sop,
    input int eop,
    input int data[16],
    input longint bv
  );
  import "DPI-C" function int pm_overdue(input longint cycle);
  import "DPI-C" function int pm_outstanding();
  import "DPI-C" function longint pm_errors();
  import "DPI-C" function longint pm_tag_class(input int tag_high);

  localparam int MIN_REQUESTS = 4000;
  localparam int MIN_COMPLETIONS = 400;
  localparam int MIN_MALFORMED = 400;
  localparam longint WATCHDOG_CYCLES = 400000;

  // Kinds of TLP the generator builds
  localparam int G_MWR = 0;
  localparam int G_MRD = 1;
  localparam int G_MRD_LOCKED = 2;
  localparam int G_IO_RD = 3;
  localparam int G_IO_WR = 4;
  localparam int G_CFG_RD = 5;
  localparam int G_CFG_WR = 6;
  localparam int G_ATOMIC = 7;
  localparam int G_MSG = 8;
  localparam int G_MSGD = 9;
  localparam int G_CPL = 10;
  localparam int G_CPLD = 11;
  localparam int G_RESERVED = 12;
  localparam int G_KINDS = 13;

  // Faults the generator can put in a TLP
  localparam int F_NONE = 0;
  localparam int F_SHORT = 1;
  localparam int F_LONG = 2;
  localparam int F_MPS = 3;
  localparam int F_PAGE = 4;
  localparam int F_BE = 5;
  localparam int F_BV_END = 6;
  localparam int F_BV_MIDDLE = 7;
  localparam int F_TRUNCATE = 8;
  localparam int F_LENGTH0 = 9;
  localparam int F_FAULTS = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  // Stream into the parser
  reg  [    `IPN_DATA_W-1:0] s_rx_data = '0;
  reg                        s_rx_valid = 1'b0;
  wire                       s_rx_ready;
  reg                        s_rx_sop = 1'b0;
  reg                        s_rx_eop = 1'b0;
  reg  [      `IPN_BV_W-1:0] s_rx_byte_valid = '0;
  reg  [ `IPN_BAR_HIT_W-1:0] s_rx_bar_hit = '0;
  reg                        s_rx_poison = 1'b0;
  reg                        rx_hold = 1'b0;
  reg  [     `IPN_MPS_W-1:0] cfg_mps = `IPN_MPS_256;

  wire                            alloc_valid;
  wire                            alloc_sender;
  wire [    `IPN_MAX_ROWS_W-1:0] alloc_rows;
  wire [`IPN_TLP_DATA_CRED_W-1:0] alloc_data_credits;
  wire                            alloc_ok;
  wire [         `IPN_SEQ_W-1:0] alloc_seq;
  wire [      `IPN_PQ_ROW_W-1:0] alloc_row;
  wire [         `IPN_SEQ_W-1:0] posted_arrival_count;
  wire                            pay_wr_valid;
  wire [      `IPN_PQ_ROW_W-1:0] pay_wr_row;
  wire [        `IPN_DATA_W-1:0] pay_wr_data;
  wire                            req_valid;
  wire                            req_posted;
  wire [        `IPN_KIND_W-1:0] req_kind;
  wire [         `IPN_HDR_W-1:0] req_header;
  wire [        `IPN_ADDR_W-1:0] req_addr;
  wire [         `IPN_LEN_W-1:0] req_length;
  wire [          `IPN_BE_W-1:0] req_first_be;
  wire [          `IPN_BE_W-1:0] req_last_be;
  wire [         `IPN_RID_W-1:0] req_requester_id;
  wire [     `IPN_REQ_TAG_W-1:0] req_tag;
  wire [          `IPN_TC_W-1:0] req_tc;
  wire [        `IPN_ATTR_W-1:0] req_attr;
  wire [                    1:0] req_at;
  wire [     `IPN_BAR_HIT_W-1:0] req_bar_hit;
  wire [                   63:0] req_immediate;
  wire                            req_poisoned;
  wire                            req_malformed;
  wire                            req_has_entry;
  wire                            req_sender_full;
  wire                            req_sender;
  wire                            req_np_overflow;
  wire [         `IPN_SEQ_W-1:0] req_seq;
  wire [      `IPN_PQ_ROW_W-1:0] req_row;
  wire [`IPN_TLP_DATA_CRED_W-1:0] req_data_credits;
  wire [         `IPN_SEQ_W-1:0] req_stamp;
  wire                            cpl_valid;
  wire [         `IPN_HDR_W-1:0] cpl_header;
  wire                            cpl_poisoned;
  wire                            cpl_malformed;
  wire                            cpl_beat_valid;
  wire                            cpl_beat_sop;
  wire                            cpl_beat_eop;
  wire [        `IPN_DATA_W-1:0] cpl_beat_data;
  wire [          `IPN_BV_W-1:0] cpl_beat_byte_valid;
  wire                            rx_posted_valid;
  wire [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits;
  wire                            rx_posted_queued;
  wire                            rx_np_valid;
  wire [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits;
  wire                            rx_np_room;

  ipn_rx_parser dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_rx_data             (s_rx_data),
      .s_rx_valid            (s_rx_valid),
      .s_rx_ready            (s_rx_ready),
      .rx_hold               (rx_hold),
      .s_rx_sop              (s_rx_sop),
      .s_rx_eop              (s_rx_eop),
      .s_rx_byte_valid       (s_rx_byte_valid),
      .s_rx_bar_hit          (s_rx_bar_hit),
      .s_rx_poison           (s_rx_poison),
      .cfg_mps               (cfg_mps),
      .oneway_sender         (oneway_sender),
      .alloc_valid           (alloc_valid),
      .alloc_sender          (alloc_sender),
      .alloc_rows            (alloc_rows),
      .alloc_data_credits    (alloc_data_credits),
      .alloc_ok              (alloc_ok),
      .alloc_seq             (alloc_seq),
      .alloc_row             (alloc_row),
      .posted_arrival_count  (posted_arrival_count),
      .pay_wr_valid          (pay_wr_valid),
      .pay_wr_row            (pay_wr_row),
      .pay_wr_data           (pay_wr_data),
      .req_valid             (req_valid),
      .req_posted            (req_posted),
      .req_kind              (req_kind),
      .req_header            (req_header),
      .req_addr              (req_addr),
      .req_length            (req_length),
      .req_first_be          (req_first_be),
      .req_last_be           (req_last_be),
      .req_requester_id      (req_requester_id),
      .req_tag               (req_tag),
      .req_tc                (req_tc),
      .req_attr              (req_attr),
      .req_at                (req_at),
      .req_bar_hit           (req_bar_hit),
      .req_immediate         (req_immediate),
      .req_poisoned          (req_poisoned),
      .req_malformed         (req_malformed),
      .req_has_entry         (req_has_entry),
      .req_sender_full       (req_sender_full),
      .req_sender            (req_sender),
      .req_np_overflow       (req_np_overflow),
      .req_seq               (req_seq),
      .req_row               (req_row),
      .req_data_credits      (req_data_credits),
      .req_stamp             (req_stamp),
      .cpl_valid             (cpl_valid),
      .cpl_header            (cpl_header),
      .cpl_poisoned          (cpl_poisoned),
      .cpl_malformed         (cpl_malformed),
      .cpl_beat_valid        (cpl_beat_valid),
      .cpl_beat_sop          (cpl_beat_sop),
      .cpl_beat_eop          (cpl_beat_eop),
      .cpl_beat_data         (cpl_beat_data),
      .cpl_beat_byte_valid   (cpl_beat_byte_valid),
      .rx_posted_valid       (rx_posted_valid),
      .rx_posted_data_credits(rx_posted_data_credits),
      .rx_posted_queued      (rx_posted_queued),
      .rx_np_valid           (rx_np_valid),
      .rx_np_data_credits    (rx_np_data_credits),
      .rx_np_room            (rx_np_room)
  );

  // Credit unit, fed with the releases of the records the testbench retires
  reg                             posted_release_valid = 1'b0;
  reg  [      `IPN_REL_HDR_W-1:0] posted_release_ph = '0;
  reg  [     `IPN_REL_DATA_W-1:0] posted_release_pd = '0;
  reg                             np_release_valid = 1'b0;
  reg  [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits = '0;
  wire [      `IPN_REL_HDR_W-1:0] rx_release_ph;
  wire [     `IPN_REL_DATA_W-1:0] rx_release_pd;
  wire [      `IPN_REL_HDR_W-1:0] rx_release_nph;
  wire [     `IPN_REL_DATA_W-1:0] rx_release_npd;
  wire [     `IPN_HDR_CRED_W-1:0] rx_init_ph;
  wire [    `IPN_DATA_CRED_W-1:0] rx_init_pd;
  wire [     `IPN_HDR_CRED_W-1:0] rx_init_nph;
  wire [    `IPN_DATA_CRED_W-1:0] rx_init_npd;
  wire [     `IPN_HDR_CRED_W-1:0] rx_init_cplh;
  wire [    `IPN_DATA_CRED_W-1:0] rx_init_cpld;

  ipn_rx_credit credit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .posted_release_valid   (posted_release_valid),
      .posted_release_retired (1'b1),
      .posted_retired_ph      (posted_release_ph),
      .posted_retired_pd      (posted_release_pd),
      .posted_quiet_ph        ('0),
      .posted_quiet_pd        ('0),
      .np_release_valid       (np_release_valid),
      .np_release_data_credits(np_release_data_credits),
      .read_release_valid     (1'b0),
      .rx_posted_valid        (rx_posted_valid),
      .rx_posted_data_credits (rx_posted_data_credits),
      .rx_posted_queued       (rx_posted_queued),
      .rx_np_valid            (rx_np_valid),
      .rx_np_data_credits     (rx_np_data_credits),
      .rx_np_room             (rx_np_room),
      .oneway_sender          (1'b0),
      .pacer_stop             (1'b0),
      .pacer_header_credits   (8'd0),
      .pacer_data_credits     (12'd0),
      .pacer_interval         (16'd0),
      .exit_ready             (),
      .rx_release_ph          (rx_release_ph),
      .rx_release_pd          (rx_release_pd),
      .rx_release_nph         (rx_release_nph),
      .rx_release_npd         (rx_release_npd),
      .rx_init_ph             (rx_init_ph),
      .rx_init_pd             (rx_init_pd),
      .rx_init_nph            (rx_init_nph),
      .rx_init_npd            (rx_init_npd),
      .rx_init_cplh           (rx_init_cplh),
      .rx_init_cpld           (rx_init_cpld)
  );

  // Posted queue stand-in: answers in the same cycle from registered state
  reg [`IPN_SEQ_W-1:0] arrival_count_reg;
  reg [`IPN_PQ_ROW_W-1:0] row_pointer_reg;
  reg refuse_reg = 1'b0;
  int refuse_percent = 0;

  // One-way role of the port at each posted start beat, and whether the TLP found no room
  reg oneway_sender = 1'b0;
  bit sender_expected[$];
  bit sender_full_expected[$];
  int sender_full_seen = 0;
  int sender_room_seen = 0;
  int not_sender_seen = 0;

  // Non-posted requests: the room at each start beat, and the credits of those with room,
  // released when the testbench lets them go
  bit np_room_expected[$];
  int np_held_credits[$];
  int np_release_percent = 100;
  int np_overflows_seen = 0;

  assign alloc_ok = alloc_valid & ~refuse_reg;
  assign alloc_seq = arrival_count_reg;
  assign alloc_row = row_pointer_reg;
  assign posted_arrival_count = arrival_count_reg;

  // Payload RAM model
  reg [`IPN_DATA_W-1:0] ram[256];
  bit row_owned[256];
  bit row_written[256];

  longint cycle = 0;
  longint errors = 0;
  int requests_checked = 0;
  int completions_checked = 0;
  int beats_checked = 0;
  int rows_checked = 0;
  int malformed_seen = 0;
  int poisoned_seen = 0;
  int refusals_seen = 0;
  int resets_done = 0;
  // Beats refused under the RX hold, holds raised inside a TLP, and whether a TLP is open on
  // the stream (its start beat taken and its end beat not yet)
  int held_offers = 0;
  int held_inside = 0;
  bit stream_open = 1'b0;
  // Cumulative credits per class (PH, PD, NPH, NPD): driven, driven one and two edges ago, seen
  longint credits_driven[4];
  longint credits_delayed[4];
  longint credits_due[4];
  longint credits_seen[4];

  task automatic error(input string what);
    errors++;
    if (errors <= 40) $display("tb: cycle %0d: %s", cycle, what);
  endtask

  // Checks at every clock edge
  always @(posedge clk) begin
    int data[16];
    int header[4];
    int payload_dws;
    int rows_start;
    int rows;

    cycle <= cycle + 1;
    refuse_reg <= ($urandom % 100) < refuse_percent;
    oneway_sender <= $urandom % 2;

    // Credit releases: one cycle after the inputs, zero in reset
    if (rx_init_ph != 64 || rx_init_pd != 1024 || rx_init_nph != 32 || rx_init_npd != 32 ||
        rx_init_cplh != 0 || rx_init_cpld != 0)
      error("initial credits differ from the advertised values");
    credits_seen[0] += rx_release_ph;
    credits_seen[1] += rx_release_pd;
    credits_seen[2] += rx_release_nph;
    credits_seen[3] += rx_release_npd;
    if (!rst_n) begin
      posted_release_valid <= 1'b0;
      np_release_valid <= 1'b0;
      for (int k = 0; k < 4; k++) begin
        credits_driven[k]  = credits_seen[k];
        credits_delayed[k] = credits_seen[k];
        credits_due[k]     = credits_seen[k];
      end
    end else begin
      if (credits_seen != credits_due) error("released credits differ from those retired");
      credits_due = credits_delayed;
      posted_release_valid <= 1'b0;
      np_release_valid <= 1'b0;
      // Records with an entry and receiver overflows come back from the queue, a one-way
      // sender's TLP without room from the pacer alone
      if (req_valid && req_posted && (req_has_entry || !req_sender_full)) begin
        posted_release_valid <= 1'b1;
        posted_release_ph <= 8'd1;
        posted_release_pd <= {3'd0, req_data_credits};
        credits_driven[0] += 1;
        credits_driven[1] += req_data_credits;
      end
      // Non-posted records with room come back when the testbench lets them go, overflows
      // from the credit unit itself
      if (req_valid && !req_posted && req_kind != `IPN_KIND_RESERVED && !req_np_overflow)
        np_held_credits.push_back(int'(req_data_credits));
      if (np_held_credits.size() != 0 && ($urandom % 100) < np_release_percent) begin
        automatic int credits = np_held_credits.pop_front();
        np_release_valid <= 1'b1;
        np_release_data_credits <= 9'(credits);
        credits_driven[2] += 1;
        credits_driven[3] += credits;
      end
      if (rx_np_valid && !rx_np_room) begin
        credits_driven[2] += 1;
        credits_driven[3] += rx_np_data_credits;
      end
      credits_delayed = credits_driven;
    end

    if (!rst_n) begin
      stream_open <= 1'b0;
      if (s_rx_ready) error("s_rx_ready high in reset");
      if (req_valid | cpl_valid | pay_wr_valid | alloc_valid | cpl_beat_valid | rx_posted_valid)
        error("output valid while in reset");
      void'(pm_port_reset(cycle, int'(arrival_count_reg)));
      sender_expected.delete();
      sender_full_expected.delete();
      np_room_expected.delete();
      np_held_credits.delete();
      for (int r = 0; r < 256; r++) begin
        row_owned[r]   = 1'b0;
        row_written[r] = 1'b0;
      end
    end else begin
      if (s_rx_ready != !(rx_hold && !stream_open))
        error("s_rx_ready does not follow the RX hold out of reset");
      if (s_rx_valid && !s_rx_ready) held_offers++;
      if (s_rx_valid && s_rx_ready) stream_open <= !s_rx_eop;

      // Allocation
      if (alloc_valid) begin
        if (pm_alloc(
                cycle, int'(alloc_rows), int'(alloc_data_credits), int'(alloc_ok), int'(alloc_seq),
                int'(alloc_row)
            ))
          error("allocation request differs from the model");
        if (!rx_posted_valid) error("alloc_valid without rx_posted_valid");
        sender_expected.push_back(oneway_sender);
        sender_full_expected.push_back(!alloc_ok && oneway_sender);
        if (alloc_sender != oneway_sender) error("alloc_sender differs from the one-way role");
        if (rx_posted_queued != (alloc_ok || !oneway_sender))
          error("rx_posted_queued set for a one-way sender's TLP without room, or clear otherwise");
        if (alloc_ok) begin
          for (int k = 0; k < alloc_rows; k++) begin
            if (row_owned[(row_pointer_reg+k)%256]) error("row allocated twice");
            row_owned[(row_pointer_reg+k)%256]   = 1'b1;
            row_written[(row_pointer_reg+k)%256] = 1'b0;
          end
          arrival_count_reg <= arrival_count_reg + 1'b1;
          row_pointer_reg   <= row_pointer_reg + alloc_rows;
        end else begin
          refusals_seen++;
        end
      end
      if (rx_np_valid) begin
        if (rx_posted_valid) error("rx_np_valid with rx_posted_valid");
        np_room_expected.push_back(rx_np_room);
      end
      if (rx_posted_valid) begin
        if (pm_rx_posted(cycle, int'(rx_posted_data_credits)))
          error("rx_posted_data_credits differs from the model");
      end

      // Row writes
      if (pay_wr_valid) begin
        if (!row_owned[pay_wr_row]) error($sformatf("write to row %0d, not allocated", pay_wr_row));
        else if (row_written[pay_wr_row]) error($sformatf("row %0d written twice", pay_wr_row));
        row_written[pay_wr_row] = 1'b1;
        ram[pay_wr_row] = pay_wr_data;
      end

      // Request records
      if (req_valid) begin
        if (!req_posted) begin
          if (req_sender_full) error("non-posted record marked as the sender's without room");
          if (req_sender) error("non-posted record marked as the sender's");
          if (req_kind == `IPN_KIND_RESERVED) begin
            if (req_np_overflow) error("reserved record marked as a non-posted overflow");
          end else if (np_room_expected.size() == 0) begin
            error("non-posted record without a start beat");
          end else if (req_np_overflow == np_room_expected.pop_front()) begin
            error("non-posted overflow flag differs from the room at the start beat");
          end
          if (req_np_overflow) np_overflows_seen++;
        end else if (req_np_overflow) begin
          error("posted record marked as a non-posted overflow");
        end else if (sender_full_expected.size() == 0) begin
          error("posted record without an allocation");
        end else begin
          if (req_sender_full != sender_full_expected.pop_front())
            error("sender-without-room flag differs from the role and room at the start beat");
          if (req_sender != sender_expected.pop_front())
            error("sender flag differs from the one-way role at the start beat");
          if (req_sender && req_has_entry) sender_room_seen++;
          if (!req_sender) not_sender_seen++;
        end
        if (req_sender_full) sender_full_seen++;
        for (int k = 0; k < 4; k++) header[k] = req_header[32*k+:32];
        if (pm_req(
                cycle, int'(req_posted), int'(req_kind), header, req_addr, int'(req_length),
                int'(req_first_be), int'(req_last_be), int'(req_requester_id), int'(req_tag),
                int'(req_tc), int'(req_attr), int'(req_at), int'(req_bar_hit), req_immediate,
                int'(req_poisoned), int'(req_malformed), int'(req_has_entry), int'(req_seq),
                int'(req_row), int'(req_data_credits), int'(req_stamp), payload_dws, rows_start,
                rows
            ))
          error("request record differs from the model");
        for (int j = 0; j < payload_dws; j++) begin
          automatic int r = (rows_start + j / 16) % 256;
          if (!row_written[r]) begin
            error($sformatf("row %0d not written by the time of its record", r));
            break;
          end
          if (ram[r][32*(j%16)+:32] !== pm_payload_dw(j)) begin
            error($sformatf("payload DW %0d in row %0d differs", j, r));
            break;
          end
        end
        if (payload_dws > 0) rows_checked += (payload_dws + 15) / 16;
        for (int k = 0; k < rows; k++) begin
          row_owned[(rows_start+k)%256]   = 1'b0;
          row_written[(rows_start+k)%256] = 1'b0;
        end
        requests_checked++;
        if (req_malformed) malformed_seen++;
        if (req_poisoned) poisoned_seen++;
      end

      // Completions
      if (cpl_valid) begin
        for (int k = 0; k < 4; k++) header[k] = cpl_header[32*k+:32];
        if (pm_cpl(cycle, header, int'(cpl_poisoned), int'(cpl_malformed)))
          error("completion record differs from the model");
        completions_checked++;
        if (cpl_malformed) malformed_seen++;
      end
      if (cpl_beat_valid) begin
        for (int k = 0; k < 16; k++) data[k] = cpl_beat_data[32*k+:32];
        if (pm_cpl_beat(cycle, int'(cpl_beat_sop), int'(cpl_beat_eop), data, cpl_beat_byte_valid))
          error("completion beat differs from the model");
        beats_checked++;
      end

      if (pm_overdue(cycle) != 0) error("a record is overdue");

      // Beat taken at this edge
      if (s_rx_valid && s_rx_ready) begin
        for (int k = 0; k < 16; k++) data[k] = s_rx_data[32*k+:32];
        void'(pm_beat(cycle, int'(s_rx_sop), int'(s_rx_eop), data, s_rx_byte_valid,
                      int'(s_rx_bar_hit), int'(s_rx_poison), int'(cfg_mps == `IPN_MPS_128 ? 0 : 1)));
      end
    end

    if (cycle > WATCHDOG_CYCLES) begin
      error("watchdog expired");
      finish_test();
    end
  end

  // TLP generator. Stimulus changes on the falling edge, so every simulator sees it settled
  // at the rising edge.
  int unsigned tlp[$];
  int fault;
  int poison_beat;
  int truncate_beats;
  int gap_percent = 0;
  int hold_percent = 0;
  int mps_limit_dw;

  function automatic int unsigned random_be();
    int unsigned be;
    be = $urandom % 16;
    if (be == 0) be = 1 << ($urandom % 4);
    return be;
  endfunction

  // Header DW0 with random T9, T8, TC, attributes and TD; EP and AT are set by the caller
  function automatic int unsigned make_dw0(input int fmt, input int tlp_type, input int length,
                                           input bit digest);
    int unsigned dw0;
    dw0 = (fmt << 29) | (tlp_type << 24) | (length & 10'h3FF);
    dw0 |= ($urandom % 2) << 23;
    dw0 |= ($urandom % 2) << 19;
    dw0 |= ($urandom % 8) << 20;
    dw0 |= ($urandom % 2) << 18;
    dw0 |= ($urandom % 4) << 12;
    if (digest) dw0 |= 1 << 15;
    if (($urandom % 100) < 5) dw0 |= ($urandom % 4) << 10;
    return dw0;
  endfunction

  // Builds one TLP into tlp[] and picks its fault
  task automatic build_tlp(input int kind, input int wanted_fault);
    int fmt;
    int tlp_type;
    int length_dw;
    int payload;
    bit four;
    bit digest;
    bit data;
    int unsigned dw1;
    int unsigned address_low;
    int unsigned address_high;
    int unsigned first_be;
    int unsigned last_be;
    bit memory;

    tlp.delete();
    fault = wanted_fault;
    digest = ($urandom % 4) == 0;
    four = $urandom % 2;
    memory = 0;
    first_be = random_be();
    last_be = random_be();
    address_high = (four && ($urandom % 4) != 0) ? $urandom : 0;
    length_dw = 1;

    case (kind)
      G_MWR, G_MRD, G_MRD_LOCKED: begin
        memory = 1;
        data = (kind == G_MWR);
        if (kind == G_MRD_LOCKED) data = 0;
        tlp_type = (kind == G_MRD_LOCKED) ? 1 : 0;
        if (data) begin
          case ($urandom % 4)
            0: length_dw = 1;
            1: length_dw = 1 + $urandom % 16;
            default: length_dw = 1 + $urandom % mps_limit_dw;
          endcase
        end else begin
          length_dw = (($urandom % 16) == 0) ? 1024 : 1 + $urandom % 128;
        end
        if (fault == F_MPS && data) length_dw = mps_limit_dw + 1 + $urandom % 64;
        if (fault == F_LENGTH0 && data) length_dw = 1024;
        // Stay inside the page unless the fault asks otherwise
        address_low = $urandom & 32'hFFFF_F000;
        if (fault == F_PAGE) begin
          if (length_dw == 1) length_dw = 2;
          address_low |= (1024 - length_dw + 1 + $urandom % (length_dw - 1)) << 2;
        end else begin
          address_low |= ($urandom % (1024 - length_dw + 1)) << 2;
        end
        address_low |= $urandom % 4;
        // One DW takes any First DW BE, zero included (a zero-length request)
        if (length_dw == 1) begin
          first_be = $urandom % 16;
          last_be  = 0;
        end
        if (fault == F_BE) begin
          if (length_dw == 1) last_be = 1 + $urandom % 15;
          else if ($urandom % 2) first_be = 0;
          else last_be = 0;
        end
      end
      G_IO_RD, G_IO_WR, G_CFG_RD, G_CFG_WR: begin
        four = 0;
        data = (kind == G_IO_WR) || (kind == G_CFG_WR);
        tlp_type = (kind == G_IO_RD || kind == G_IO_WR) ? 2 : (4 + $urandom % 2);
        last_be = 0;
        address_low = $urandom;
      end
      G_ATOMIC: begin
        data = 1;
        tlp_type = 12 + $urandom % 3;
        length_dw = (tlp_type == 14) ? (2 << ($urandom % 3)) : (1 << ($urandom % 2));
        address_low = $urandom & ~32'h7;
      end
      G_MSG, G_MSGD: begin
        four = 1;
        data = (kind == G_MSGD);
        tlp_type = 16 + $urandom % 6;
        length_dw = data ? 1 + $urandom % mps_limit_dw : $urandom % 1024;
        if (data && fault == F_MPS) length_dw = mps_limit_dw + 1 + $urandom % 64;
        if (data && fault == F_LENGTH0) length_dw = 1024;
        address_low = $urandom;
        address_high = $urandom;
      end
      G_CPL, G_CPLD: begin
        four = 0;
        data = (kind == G_CPLD);
        tlp_type = 10 + $urandom % 2;
        length_dw = data ? 1 + $urandom % mps_limit_dw : $urandom % 1024;
        if (data && fault == F_MPS) length_dw = mps_limit_dw + 1 + $urandom % 64;
        if (data && fault == F_LENGTH0) length_dw = 1024;
        address_low = $urandom;
      end
      default: begin
        // Reserved Fmt and Type pairs, TLP prefixes included
        data = $urandom % 2;
        case ($urandom % 8)
          0: begin
            fmt = 4 + $urandom % 4;
            tlp_type = $urandom % 32;
          end
          1: begin
            tlp_type = 1;
            data = 1;
          end
          2: begin
            tlp_type = 2;
            four = 1;
          end
          3: begin
            tlp_type = 10;
            four = 1;
          end
          4: begin
            tlp_type = 12 + $urandom % 3;
            data = 0;
          end
          5: begin
            tlp_type = 16 + $urandom % 8;
            four = 0;
          end
          6: begin
            tlp_type = 22 + $urandom % 2;
            four = 1;
          end
          default: begin
            tlp_type = 3 + 4 * ($urandom % 2);
            if ($urandom % 2) tlp_type = 24 + $urandom % 8;
          end
        endcase
        length_dw = 1 + $urandom % 16;
        address_low = $urandom;
      end
    endcase

    if (kind != G_RESERVED || fmt < 4) fmt = (data ? 2 : 0) | (four ? 1 : 0);

    // Header
    if (kind == G_MSG || kind == G_MSGD) begin
      dw1 = ($urandom & 32'hFFFF_FF00) | ((($urandom % 4) == 0) ? 8'h7F : ($urandom % 8'h7F));
    end else begin
      dw1 = ($urandom & 32'hFFFF_FF00) | (last_be << 4) | first_be;
    end
    tlp.push_back(make_dw0(fmt, tlp_type, length_dw, digest));
    if (memory && ($urandom % 100) >= 5) tlp[0] &= ~(32'h3 << 10);
    if (($urandom % 100) < 6) tlp[0] |= 1 << 14;
    tlp.push_back(dw1);
    if (four) begin
      tlp.push_back(address_high);
      tlp.push_back(address_low);
    end else begin
      tlp.push_back(address_low);
    end

    // Payload and digest
    payload = data ? length_dw : 0;
    if (fault == F_SHORT) payload = (payload > 0) ? payload - 1 - $urandom % payload : 0;
    if (fault == F_LONG) payload = payload + 1 + $urandom % 20;
    for (int j = 0; j < payload; j++) tlp.push_back($urandom);
    if (digest) tlp.push_back($urandom);

    // The short fault on a TLP without data has nothing to remove, so it adds instead
    if (fault == F_SHORT && !data && !digest) tlp.push_back($urandom);

    poison_beat = (($urandom % 100) < 5) ? $urandom % ((tlp.size() + 15) / 16) : -1;
    truncate_beats = (fault == F_TRUNCATE) ? 1 + $urandom % ((tlp.size() + 15) / 16) : 0;
  endtask

  // Drives tlp[] on the stream. Valid stays as the last beat left it, because the caller
  // either sends again at once or idles, and two assignments to one signal in a time step
  // are applied in a different order by some simulators.
  task automatic send_tlp();
    int beats;
    int count;
    int bad_beat;
    bit eop;
    bit held;
    bit taken;
    reg [`IPN_DATA_W-1:0] beat;
    reg [`IPN_BV_W-1:0] valid;

    beats = (tlp.size() + 15) / 16;
    if (truncate_beats > 0 && truncate_beats < beats) beats = truncate_beats;
    bad_beat = (fault == F_BV_MIDDLE && beats > 1) ? $urandom % (beats - 1) : -1;
    for (int b = 0; b < beats; b++) begin
      while (($urandom % 100) < gap_percent) begin
        s_rx_valid <= 1'b0;
        s_rx_sop   <= $urandom % 2;
        s_rx_eop   <= $urandom % 2;
        @(negedge clk);
      end
      // A gap under the RX hold between TLPs offers beats of noise, which must not be taken
      while (b == 0 && !stream_open && ($urandom % 100) < hold_percent / 2) begin
        rx_hold         <= 1'b1;
        s_rx_valid      <= 1'b1;
        s_rx_sop        <= $urandom % 2;
        s_rx_eop        <= $urandom % 2;
        s_rx_data       <= {16{$urandom}};
        s_rx_byte_valid <= {$urandom, $urandom};
        @(negedge clk);
      end
      count = tlp.size() - 16 * b;
      if (count > 16) count = 16;
      eop = (b == beats - 1) && (fault != F_TRUNCATE);
      for (int k = 0; k < 16; k++) beat[32*k+:32] = (k < count) ? tlp[16*b+k] : $urandom;
      valid = (count == 16) ? '1 : ((64'd1 << (4 * count)) - 1);
      if (!eop && fault == F_TRUNCATE) valid = '1;
      if (fault == F_BV_END && eop) begin
        case ($urandom % 3)
          0: valid = valid >> (1 + $urandom % 3);
          1: valid = valid ^ (64'd1 << (4 * ($urandom % count)));
          default: valid = valid | (64'd1 << (63 - $urandom % 4));
        endcase
        if (valid == ((64'd1 << (4 * count)) - 1) || (count == 16 && valid == '1))
          valid[0] = 1'b0;
      end
      if (b == bad_beat) valid[$urandom%64] = 1'b0;
      s_rx_valid      <= 1'b1;
      s_rx_sop        <= (b == 0);
      s_rx_eop        <= eop;
      s_rx_data       <= beat;
      s_rx_byte_valid <= valid;
      s_rx_bar_hit    <= $urandom % 8;
      s_rx_poison     <= (b == poison_beat);
      // A hold raised inside a TLP lets the rest of it through. Between TLPs it keeps the
      // start beat on offer, untaken, for a few cycles.
      held = ($urandom % 100) < hold_percent;
      if (held && b != 0) held_inside++;
      rx_hold <= held;
      forever begin
        @(posedge clk);
        taken = s_rx_ready;
        @(negedge clk);
        if (taken) break;
        held = ($urandom % 3) != 0;
        rx_hold <= held;
      end
    end
  endtask

  // A non-start beat with no TLP open, which the parser must ignore
  task automatic send_orphan();
    s_rx_valid      <= 1'b1;
    s_rx_sop        <= 1'b0;
    s_rx_eop        <= $urandom % 2;
    s_rx_data       <= {16{$urandom}};
    s_rx_byte_valid <= '1;
    s_rx_poison     <= $urandom % 2;
    @(negedge clk);
  endtask

  function automatic int random_kind();
    int pick;
    pick = $urandom % 100;
    if (pick < 35) return G_MWR;
    if (pick < 50) return G_MRD;
    if (pick < 60) return G_CPLD;
    if (pick < 65) return G_CPL;
    if (pick < 70) return G_MSG;
    if (pick < 75) return G_MSGD;
    if (pick < 79) return G_ATOMIC;
    if (pick < 83) return G_MRD_LOCKED;
    if (pick < 86) return G_IO_RD;
    if (pick < 89) return G_IO_WR;
    if (pick < 92) return G_CFG_RD;
    if (pick < 95) return G_CFG_WR;
    return G_RESERVED;
  endfunction

  function automatic int random_fault(input int percent);
    if (($urandom % 100) >= percent) return F_NONE;
    return 1 + $urandom % (F_FAULTS - 1);
  endfunction

  task automatic set_mps(input int value);
    cfg_mps <= value[2:0];
    mps_limit_dw = (value == 0) ? 32 : 64;
  endtask

  task automatic port_reset(input int cycles);
    rst_n <= 1'b0;
    // Beats offered in reset must not be taken, whatever the RX hold
    for (int k = 0; k < cycles; k++) begin
      s_rx_valid <= $urandom % 2;
      s_rx_sop   <= $urandom % 2;
      s_rx_eop   <= $urandom % 2;
      rx_hold    <= $urandom % 2;
      @(negedge clk);
    end
    rx_hold <= 1'b0;
    rst_n <= 1'b1;
    resets_done++;
  endtask

  task automatic finish_test();
    errors += pm_errors() + dut.u_checker.failures + dut.u_records.u_checker.failures +
        credit.u_checker.failures;
    $display("tb: %0d request records, %0d completion records, %0d completion beats checked",
             requests_checked, completions_checked, beats_checked);
    $display("tb: %0d non-posted records without room", np_overflows_seen);
    $display("tb: posted records %0d of the sender with room, %0d not of the sender",
             sender_room_seen, not_sender_seen);
    if (sender_room_seen == 0 || not_sender_seen == 0) begin
      errors++;
      $display("tb: no posted record of the sender with room, or none of another role");
    end
    if (np_overflows_seen == 0) begin
      errors++;
      $display("tb: no non-posted record went without room");
    end
    $display("tb: %0d beats offered under the RX hold, %0d holds inside a TLP", held_offers,
             held_inside);
    if (held_offers < 200 || held_inside < 50) begin
      errors++;
      $display("tb: fewer than 200 beats offered under the RX hold or 50 holds inside a TLP");
    end
    $display("tb: %0d payload rows compared, %0d malformed, %0d poisoned, %0d refusals (%0d to the one-way sender), %0d resets",
             rows_checked, malformed_seen, poisoned_seen, refusals_seen, sender_full_seen,
             resets_done);
    if (pm_outstanding() != 0) begin
      errors++;
      $display("tb: %0d expected events never seen", pm_outstanding());
    end
    $display("tb: request records by T9 and T8: %0d, %0d, %0d, %0d", pm_tag_class(0),
             pm_tag_class(1), pm_tag_class(2), pm_tag_class(3));
    for (int high = 0; high < 4; high++) begin
      if (pm_tag_class(high) < MIN_REQUESTS / 16) begin
        errors++;
        $display("tb: fewer than %0d request records with T9 and T8 of %0d", MIN_REQUESTS / 16,
                 high);
      end
    end
    if (requests_checked < MIN_REQUESTS || completions_checked < MIN_COMPLETIONS ||
        malformed_seen < MIN_MALFORMED) begin
      errors++;
      $display("tb: fewer than %0d requests, %0d completions or %0d malformed TLPs checked",
               MIN_REQUESTS, MIN_COMPLETIONS, MIN_MALFORMED);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $error("parser unit test failed");
    end
    $finish;
  endtask

  task automatic idle(input int cycles);
    s_rx_valid <= 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    pm_init();
    arrival_count_reg = 8'($urandom);
    row_pointer_reg = 8'($urandom);
    set_mps(1);
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Every kind with every fault, one at a time
    gap_percent = 20;
    for (int kind = 0; kind < G_KINDS; kind++) begin
      for (int f = 0; f < F_FAULTS; f++) begin
        repeat (3) begin
          build_tlp(kind, f);
          send_tlp();
        end
      end
    end
    idle(8);

    // Back-to-back single-beat writes, the worst case for row writes
    gap_percent = 0;
    refuse_percent = 0;
    for (int n = 0; n < 600; n++) begin
      int length;
      int header_dw;
      int unsigned dw0;
      build_tlp(G_MWR, F_NONE);
      dw0 = tlp[0];
      header_dw = dw0[29] ? 4 : 3;
      // Fill the start beat, and now and then make the end beat close two rows
      length = 16 - header_dw - dw0[15];
      if ((n % 7) == 3) length = length + 16;
      dw0[9:0] = length[9:0];
      tlp[0] = dw0;
      tlp[1] = tlp[1] | 32'hFF;
      tlp[header_dw-1] = tlp[header_dw-1] & 32'hFFFF_F000;
      while (tlp.size() > header_dw + length + dw0[15]) void'(tlp.pop_back());
      while (tlp.size() < header_dw + length + dw0[15]) tlp.push_back($urandom);
      send_tlp();
    end

    // Truncations back to back with single-beat TLPs
    for (int n = 0; n < 300; n++) begin
      build_tlp(($urandom % 2) ? G_MWR : G_CPLD, F_TRUNCATE);
      send_tlp();
      build_tlp(random_kind(), F_NONE);
      send_tlp();
    end
    idle(8);

    // Random traffic with refusals, faults, gaps and MPS changes
    for (int n = 0; n < 6000; n++) begin
      if ((n % 500) == 0) begin
        gap_percent = $urandom % 40;
        refuse_percent = $urandom % 30;
        hold_percent = ((n / 500) % 2 == 1) ? 5 + $urandom % 20 : 0;
        np_release_percent = ((n / 500) % 3 == 1) ? 2 : 100;
      end
      if (($urandom % 200) == 0) set_mps($urandom % 8);
      if (($urandom % 100) == 0) send_orphan();
      build_tlp(random_kind(), random_fault(15));
      send_tlp();
    end
    np_release_percent = 100;
    idle(8);

    // Port resets in the middle of TLPs, then a TLP in the first cycle after each. A reset
    // may come while the RX hold is up.
    hold_percent = 10;
    for (int n = 0; n < 40; n++) begin
      gap_percent = 10;
      build_tlp(random_kind(), F_NONE);
      send_tlp();
      build_tlp(($urandom % 2) ? G_MWR : random_kind(), F_TRUNCATE);
      send_tlp();
      port_reset(1 + $urandom % 4);
      gap_percent = 0;
      build_tlp(random_kind(), F_NONE);
      send_tlp();
    end

    idle(16);
    finish_test();
  end

endmodule
