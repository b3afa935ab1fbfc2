// Egress arbiter of one port.
// Five sources take turns round robin: the posted queue's next piece (split at the egress
// MPS), the local completer, read pieces, returned completions and MSI-X writes. Every
// credit check starts from registered sums and limits, so no input reaches the grant
// through an adder. Where two sources share a class, the check is made a cycle ahead for
// each outcome of the current grant and picked by the registered outcome. The posted piece
// is cut and registered as the candidate in ipn_tx_posted_cut, and the completion credits
// are kept in ipn_tx_cpl_credit.

`include "ipn_defs.vh"

module ipn_tx_arbiter (
    input wire clk,
    input wire rst_n,

    // Posted queue toward this port
    input wire                     head_valid,
    // Writes are DW aligned, so bits 1:0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `IPN_ADDR_W-1:0] head_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   `IPN_LEN_W-1:0] head_length,
    input wire [    `IPN_BE_W-1:0] head_first_be,
    input wire [    `IPN_BE_W-1:0] head_last_be,
    input wire [    `IPN_TC_W-1:0] head_tc,
    input wire [  `IPN_ATTR_W-1:0] head_attr,
    input wire [`IPN_PQ_ROW_W-1:0] head_row,
    input wire                     head_retire,
    input wire                     flush,
    input wire [   `IPN_SEQ_W-1:0] retire_count,
    input wire [   `IPN_SEQ_W-1:0] arrival_count,
    input wire                     oneway_sender,

    // Local completer
    input  wire                         cpl_valid,
    output wire                         cpl_ready,
    input  wire [`IPN_CPL_STATUS_W-1:0] cpl_status,
    input  wire [      `IPN_BCNT_W-1:0] cpl_byte_count,
    input  wire [     `IPN_LADDR_W-1:0] cpl_lower_addr,
    input  wire [       `IPN_RID_W-1:0] cpl_requester_id,
    input  wire [   `IPN_REQ_TAG_W-1:0] cpl_tag,
    input  wire [        `IPN_TC_W-1:0] cpl_tc,
    input  wire [      `IPN_ATTR_W-1:0] cpl_attr,
    input  wire [                  1:0] cpl_length,
    input  wire [                 63:0] cpl_data,
    input  wire                         cpl_locked,
    input  wire                         cpl_stamp_en,
    input  wire [       `IPN_SEQ_W-1:0] cpl_stamp,

    // Read pieces issued on this port
    input  wire                   piece_valid,
    output wire                   piece_ready,
    input  wire [`IPN_ADDR_W-1:0] piece_addr,
    input  wire [ `IPN_LEN_W-1:0] piece_length,
    input  wire [  `IPN_BE_W-1:0] piece_first_be,
    input  wire [  `IPN_BE_W-1:0] piece_last_be,
    input  wire [ `IPN_TAG_W-1:0] piece_tag,
    input  wire [  `IPN_TC_W-1:0] piece_tc,
    input  wire [`IPN_ATTR_W-1:0] piece_attr,

    // Completions returned for this port's own reads
    input  wire                             rcpl_valid,
    output wire                             rcpl_ready,
    input  wire [    `IPN_CPL_STATUS_W-1:0] rcpl_status,
    input  wire [          `IPN_BCNT_W-1:0] rcpl_byte_count,
    input  wire [         `IPN_LADDR_W-1:0] rcpl_lower_addr,
    input  wire [           `IPN_RID_W-1:0] rcpl_requester_id,
    input  wire [       `IPN_REQ_TAG_W-1:0] rcpl_tag,
    input  wire [            `IPN_TC_W-1:0] rcpl_tc,
    input  wire [          `IPN_ATTR_W-1:0] rcpl_attr,
    input  wire [      `IPN_RCPL_LEN_W-1:0] rcpl_length,
    input  wire [      `IPN_CBUF_ROW_W-1:0] rcpl_row,
    input  wire [       `IPN_DW_LANE_W-1:0] rcpl_dw,
    input  wire                             rcpl_poison,
    input  wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,

    // MSI-X writes of this port
    input  wire                   msix_valid,
    output wire                   msix_ready,
    input  wire [`IPN_ADDR_W-1:0] msix_addr,
    input  wire [           31:0] msix_data,

    // Partner credits and config shadow
    input wire [  `IPN_HDR_CRED_W-1:0] partner_ph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_pd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_nph_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_npd_limit,
    input wire [  `IPN_HDR_CRED_W-1:0] partner_cplh_limit,
    input wire [ `IPN_DATA_CRED_W-1:0] partner_cpld_limit,
    input wire [`IPN_CRED_CLASSES-1:0] partner_infinite,
    input wire [       `IPN_BUS_W-1:0] cfg_bus,
    input wire [    `IPN_DEVICE_W-1:0] cfg_device,
    input wire [       `IPN_MPS_W-1:0] cfg_mps,
    input wire                         cfg_bus_master_en,

    // Builder
    output wire                                    cmd_valid,
    input  wire                                    cmd_ready,
    output wire                                    cmd_posted,
    output wire [                  `IPN_HDR_W-1:0] cmd_header,
    output wire                                    cmd_header_4dw,
    output wire [             `IPN_RCPL_LEN_W-1:0] cmd_length,
    output wire [`IPN_PQ_ROW_W+`IPN_DW_LANE_W-1:0] cmd_src_dw,
    output wire [                            63:0] cmd_data,
    output wire                                    cmd_last_piece,
    output wire [       `IPN_RCPL_DATA_CRED_W-1:0] cmd_data_credits,
    output wire                                    cmd_return,
    output wire                                    cmd_poison,
    output wire [             `IPN_CBUF_ROW_W-1:0] cmd_cbuf_row,
    output wire [              `IPN_DW_LANE_W-1:0] cmd_cbuf_dw,
    output wire                                    discard_req,
    input  wire                                    builder_idle,
    input  wire                                    refund_valid,
    input  wire [                             1:0] refund_ph,
    input  wire [         `IPN_RCPL_DATA_CRED_W:0] refund_pd
);

  // Sources, in round-robin order
  localparam integer Sources = 5;
  localparam integer SourcePosted = 0;
  localparam integer SourceCpl = 1;
  localparam integer SourcePiece = 2;
  localparam integer SourceReturn = 3;
  localparam integer SourceMsix = 4;
  localparam integer OneSource = 1;

  localparam integer HdrWidth = `IPN_HDR_CRED_W;
  localparam integer DataWidth = `IPN_DATA_CRED_W;
  localparam integer CreditWidth = `IPN_RCPL_DATA_CRED_W;
  localparam integer PieceWidth = `IPN_RCPL_LEN_W;
  localparam integer LengthWidth = `IPN_LEN_W + 1;
  localparam integer PageWidth = `IPN_ADDR_W - `IPN_PAGE_W;
  localparam integer SourceDwWidth = `IPN_PQ_ROW_W + `IPN_DW_LANE_W;
  localparam reg [HdrWidth-1:0] OneHeader = 1;
  localparam reg [HdrWidth-1:0] TwoHeaders = 2;
  localparam reg [DataWidth-1:0] OneData = 1;
  localparam reg [DataWidth-1:0] TwoData = 2;

  `include "ipn_tlp_header.vh"

  // Flow control check of the interface specification, on a precomputed consumed + need
  function automatic credit_ok_hdr(input reg [HdrWidth-1:0] limit, input reg [HdrWidth-1:0] sum);
    reg [HdrWidth-1:0] margin;
    begin
      margin = limit - sum;
      credit_ok_hdr = !margin[HdrWidth-1] || (margin[HdrWidth-2:0] == 0);
    end
  endfunction

  function automatic credit_ok_data(input reg [DataWidth-1:0] limit, input reg [DataWidth-1:0] sum);
    reg [DataWidth-1:0] margin;
    begin
      margin = limit - sum;
      credit_ok_data = !margin[DataWidth-1] || (margin[DataWidth-2:0] == 0);
    end
  endfunction

  wire [`IPN_RID_W-1:0] own_id = {
    cfg_bus, cfg_device, {(`IPN_RID_W - `IPN_BUS_W - `IPN_DEVICE_W) {1'b0}}
  };

  // Consumed counters
  reg [HdrWidth-1:0] ph_consumed_reg;
  reg [DataWidth-1:0] pd_consumed_reg;
  reg [HdrWidth-1:0] nph_consumed_reg;

  // MPS, registered where it enters
  // A piece samples MPS when it becomes the candidate, and the flag tells whether the
  // candidate of this cycle was cut with the same MPS as the one before it.
  reg [`IPN_MPS_W-1:0] mps_reg;
  reg mps_steady_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mps_reg <= `IPN_MPS_128;
      mps_steady_reg <= 1'b0;
    end else begin
      mps_reg <= cfg_mps;
      mps_steady_reg <= cfg_mps == mps_reg;
    end
  end

  // Write being split
  reg                      write_active_reg;
  reg                      write_wait_reg;
  reg  [    PageWidth-1:2] write_addr_lo_reg;
  reg  [  LengthWidth-1:0] write_left_reg;
  reg  [  LengthWidth-1:0] write_offset_reg;

  // Next piece, cut and registered as the candidate
  wire                     posted_cand_discard;
  wire [   `IPN_HDR_W-1:0] posted_cand_header;
  wire                     posted_cand_4dw;
  wire [   PieceWidth-1:0] posted_cand_dws;
  wire [SourceDwWidth-1:0] posted_cand_src;
  wire                     posted_cand_last;
  wire [  CreditWidth-1:0] posted_cand_credits;
  wire [    PageWidth-1:2] posted_cand_next_addr;
  wire [  LengthWidth-1:0] posted_cand_next_left;
  wire [  LengthWidth-1:0] posted_cand_next_offset;
  wire [     HdrWidth-1:0] posted_cand_ph_sum;
  wire [    DataWidth-1:0] posted_cand_pd_sum;

  ipn_tx_posted_cut u_posted_cut (
      .clk              (clk),
      .head_addr        (head_addr),
      .head_length      (head_length),
      .head_first_be    (head_first_be),
      .head_last_be     (head_last_be),
      .head_tc          (head_tc),
      .head_attr        (head_attr),
      .head_row         (head_row),
      .write_active     (write_active_reg),
      .write_addr_lo    (write_addr_lo_reg),
      .write_left       (write_left_reg),
      .write_offset     (write_offset_reg),
      .mps              (mps_reg),
      .ph_consumed      (ph_consumed_reg),
      .pd_consumed      (pd_consumed_reg),
      .cfg_bus          (cfg_bus),
      .cfg_device       (cfg_device),
      .cfg_bus_master_en(cfg_bus_master_en),
      .cand_discard     (posted_cand_discard),
      .cand_header      (posted_cand_header),
      .cand_4dw         (posted_cand_4dw),
      .cand_dws         (posted_cand_dws),
      .cand_src         (posted_cand_src),
      .cand_last        (posted_cand_last),
      .cand_credits     (posted_cand_credits),
      .cand_next_addr   (posted_cand_next_addr),
      .cand_next_left   (posted_cand_next_left),
      .cand_next_offset (posted_cand_next_offset),
      .cand_ph_sum      (posted_cand_ph_sum),
      .cand_pd_sum      (posted_cand_pd_sum)
  );

  // Local completion
  wire [ `IPN_SEQ_W-1:0] stamp_distance;
  wire [ `IPN_SEQ_W-1:0] queued_distance;
  wire                   stamp_blocked;
  wire [ `IPN_HDR_W-1:0] cpl_header;
  wire [CreditWidth-1:0] cpl_credits;

  // A BAR0 read stamped before a flip into one-way mode may still wait here after it. The
  // sender then ignores its stamp, because the queue toward it holds only the receiver's
  // refused writes, and their retirement must not reach the sender's TX stream.
  assign stamp_distance = cpl_stamp - retire_count;
  assign queued_distance = arrival_count - retire_count;
  assign stamp_blocked = cpl_stamp_en && !oneway_sender && (stamp_distance != 0) &&
      (stamp_distance <= queued_distance);

  assign cpl_header = ipn_cpl_header(
      cpl_locked,
      own_id,
      cpl_status,
      cpl_byte_count,
      cpl_requester_id,
      cpl_tag,
      cpl_tc,
      cpl_attr,
      cpl_lower_addr,
      {
        {(`IPN_LEN_W - 2) {1'b0}}, cpl_length
      }
  );
  assign cpl_credits = {{(CreditWidth - 1) {1'b0}}, cpl_length != 2'd0};

  // Candidate flags
  reg                          posted_cand_reg;
  reg                          cpl_cand_reg;

  // Issue
  wire [          Sources-1:0] request;
  wire [          Sources-1:0] grant;
  reg  [          Sources-1:0] last_grant_reg;
  wire [          Sources-1:0] above_last;
  wire [          Sources-1:0] masked_request;
  wire [          Sources-1:0] lowest_masked;
  wire [          Sources-1:0] lowest_request;
  wire                         issue;
  wire                         posted_issue;
  wire                         cpl_issue;
  wire                         piece_issue;
  wire                         return_issue;
  wire                         msix_issue;
  reg                          posted_checked_reg;
  reg                          posted_ok_reg;
  wire                         cpl_credit_ok;
  wire                         piece_credit_ok;
  wire                         return_credit_ok;
  wire                         discard_issue;

  // Outcome of the last cycle, which picks the precomputed credit checks
  reg                          piece_issue_reg;
  reg                          msix_issue_reg;

  // Partner limits
  // The limits are registered on entry. A limit only grows, so a one-cycle-old copy never
  // grants a credit the partner has not given, and the input delay stays off the check.
  reg  [  `IPN_HDR_CRED_W-1:0] limit_ph_reg;
  reg  [ `IPN_DATA_CRED_W-1:0] limit_pd_reg;
  reg  [  `IPN_HDR_CRED_W-1:0] limit_nph_reg;
  reg  [ `IPN_DATA_CRED_W-1:0] limit_npd_reg;
  reg  [  `IPN_HDR_CRED_W-1:0] limit_cplh_reg;
  reg  [ `IPN_DATA_CRED_W-1:0] limit_cpld_reg;
  reg  [`IPN_CRED_CLASSES-1:0] infinite_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      limit_ph_reg   <= {`IPN_HDR_CRED_W{1'b0}};
      limit_pd_reg   <= {`IPN_DATA_CRED_W{1'b0}};
      limit_nph_reg  <= {`IPN_HDR_CRED_W{1'b0}};
      limit_npd_reg  <= {`IPN_DATA_CRED_W{1'b0}};
      limit_cplh_reg <= {`IPN_HDR_CRED_W{1'b0}};
      limit_cpld_reg <= {`IPN_DATA_CRED_W{1'b0}};
      infinite_reg   <= {`IPN_CRED_CLASSES{1'b0}};
    end else begin
      limit_ph_reg   <= partner_ph_limit;
      limit_pd_reg   <= partner_pd_limit;
      limit_nph_reg  <= partner_nph_limit;
      limit_npd_reg  <= partner_npd_limit;
      limit_cplh_reg <= partner_cplh_limit;
      limit_cpld_reg <= partner_cpld_limit;
      infinite_reg   <= partner_infinite;
    end
  end

  // Posted credits
  // The check of a candidate is registered, so a candidate requests from its second cycle
  // on. posted_checked_reg says the check belongs to the candidate of this cycle: the one
  // before was valid, and nothing that sizes it has changed since. The head, the split
  // state and the consumed counters only move by an issue or a retirement, which drop the
  // candidate for a cycle, or by a refund, which only lowers the need. MPS may change in
  // any cycle, so a new MPS makes the candidate wait for a fresh check.
  always @(posedge clk) begin
    if (!rst_n) begin
      posted_checked_reg <= 1'b0;
      posted_ok_reg      <= 1'b0;
    end else begin
      posted_checked_reg <= posted_cand_reg && mps_steady_reg;
      posted_ok_reg <= (infinite_reg[`IPN_CRED_PH] || credit_ok_hdr(
          limit_ph_reg, posted_cand_ph_sum
      )) && (infinite_reg[`IPN_CRED_PD] || credit_ok_data(
          limit_pd_reg, posted_cand_pd_sum
      ));
    end
  end

  // Returned completions
  localparam integer ReturnWidth = `IPN_CPL_STATUS_W + `IPN_BCNT_W + `IPN_LADDR_W +
      `IPN_RID_W + `IPN_REQ_TAG_W + `IPN_TC_W + `IPN_ATTR_W + `IPN_RCPL_LEN_W + `IPN_CBUF_ROW_W +
      `IPN_DW_LANE_W + 1 + `IPN_RCPL_DATA_CRED_W;

  wire [                      ReturnWidth-1:0] return_push_data;
  wire                                         return_head_valid;
  wire                                         return_next_valid;
  wire [                      ReturnWidth-1:0] return_head;
  wire [                      ReturnWidth-1:0] return_next;
  wire [                `IPN_CPL_STATUS_W-1:0] return_status;
  wire [                      `IPN_BCNT_W-1:0] return_byte_count;
  wire [                     `IPN_LADDR_W-1:0] return_lower_addr;
  wire [                       `IPN_RID_W-1:0] return_requester_id;
  wire [                   `IPN_REQ_TAG_W-1:0] return_tag;
  wire [                        `IPN_TC_W-1:0] return_tc;
  wire [                      `IPN_ATTR_W-1:0] return_attr;
  wire [                  `IPN_RCPL_LEN_W-1:0] return_length;
  wire [                  `IPN_CBUF_ROW_W-1:0] return_row;
  wire [                   `IPN_DW_LANE_W-1:0] return_dw;
  wire                                         return_poison;
  wire [            `IPN_RCPL_DATA_CRED_W-1:0] return_need;
  wire [            `IPN_RCPL_DATA_CRED_W-1:0] return_next_need;
  wire [                       `IPN_HDR_W-1:0] return_header;
  // Only the data credits of the entry behind the head are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ReturnWidth-`IPN_RCPL_DATA_CRED_W-1:0] return_next_rest;
  /* verilator lint_on UNUSEDSIGNAL */

  assign return_push_data = {
    rcpl_status,
    rcpl_byte_count,
    rcpl_lower_addr,
    rcpl_requester_id,
    rcpl_tag,
    rcpl_tc,
    rcpl_attr,
    rcpl_length,
    rcpl_row,
    rcpl_dw,
    rcpl_poison,
    rcpl_data_credits
  };
  assign {
    return_status,
    return_byte_count,
    return_lower_addr,
    return_requester_id,
    return_tag,
    return_tc,
    return_attr,
    return_length,
    return_row,
    return_dw,
    return_poison,
    return_need
  } = return_head;
  assign {return_next_rest, return_next_need} = return_next;

  ipn_tx_return_queue #(
      .WIDTH(ReturnWidth)
  ) u_return_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rcpl_valid),
      .push_ready(rcpl_ready),
      .push_data (return_push_data),
      .pop       (return_issue),
      .head_valid(return_head_valid),
      .head_data (return_head),
      .next_valid(return_next_valid),
      .next_data (return_next)
  );

  // Completion credits
  reg return_checked_reg;

  ipn_tx_cpl_credit u_cpl_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .limit_cplh      (limit_cplh_reg),
      .limit_cpld      (limit_cpld_reg),
      .infinite_cplh   (infinite_reg[`IPN_CRED_CPLH]),
      .infinite_cpld   (infinite_reg[`IPN_CRED_CPLD]),
      .cpl_credits     (cpl_credits),
      .return_need     (return_need),
      .return_next_need(return_next_need),
      .cpl_issue       (cpl_issue),
      .return_issue    (return_issue),
      .cpl_credit_ok   (cpl_credit_ok),
      .return_credit_ok(return_credit_ok)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      return_checked_reg <= 1'b0;
    end else begin
      return_checked_reg <= return_issue ? return_next_valid : return_head_valid;
    end
  end

  // Read pieces
  // Only pieces take NPH, one each. No request of ours carries data, so NPD consumed
  // stays zero and the data check is the limit alone.
  reg nph_ok_one_reg;
  reg nph_ok_two_reg;
  reg npd_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      nph_ok_one_reg <= 1'b0;
      nph_ok_two_reg <= 1'b0;
      npd_ok_reg     <= 1'b0;
    end else begin
      nph_ok_one_reg <= infinite_reg[`IPN_CRED_NPH] || credit_ok_hdr(
          limit_nph_reg, nph_consumed_reg + OneHeader
      );
      nph_ok_two_reg <= infinite_reg[`IPN_CRED_NPH] || credit_ok_hdr(
          limit_nph_reg, nph_consumed_reg + TwoHeaders
      );
      npd_ok_reg <= infinite_reg[`IPN_CRED_NPD] || credit_ok_data(limit_npd_reg, {DataWidth{1'b0}});
    end
  end

  assign piece_credit_ok = npd_ok_reg && (piece_issue_reg ? nph_ok_two_reg : nph_ok_one_reg);

  // MSI-X writes
  // An MSI-X write enters the posted consumed counters one cycle after its issue, so its
  // grant never reaches their sums. Its own check is made a cycle ahead and holds only
  // when no posted credit was taken in between.
  reg                    msix_full_reg;
  reg  [`IPN_ADDR_W-1:0] msix_addr_reg;
  reg  [           31:0] msix_data_reg;
  reg                    msix_checked_reg;
  reg                    msix_credit_ok_reg;
  wire [ `IPN_HDR_W-1:0] msix_header;
  wire                   msix_4dw;

  assign msix_ready = rst_n && !msix_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      msix_full_reg      <= 1'b0;
      msix_checked_reg   <= 1'b0;
      msix_credit_ok_reg <= 1'b0;
    end else begin
      msix_full_reg <= msix_full_reg ? !msix_issue : msix_valid;
      msix_checked_reg <= msix_full_reg && !msix_issue && !posted_issue;
      msix_credit_ok_reg <= (infinite_reg[`IPN_CRED_PH] || credit_ok_hdr(
          limit_ph_reg, ph_consumed_reg + (msix_issue_reg ? TwoHeaders : OneHeader)
      )) && (infinite_reg[`IPN_CRED_PD] || credit_ok_data(
          limit_pd_reg, pd_consumed_reg + (msix_issue_reg ? TwoData : OneData)
      ));
    end
  end

  always @(posedge clk) begin
    if (msix_ready && msix_valid) begin
      msix_addr_reg <= msix_addr;
      msix_data_reg <= msix_data;
    end
  end

  // Headers of the new sources
  wire [`IPN_HDR_W-1:0] read_header;
  wire                  read_4dw;

  ipn_tx_header u_header (
      .cfg_bus            (cfg_bus),
      .cfg_device         (cfg_device),
      .piece_addr         (piece_addr),
      .piece_length       (piece_length),
      .piece_first_be     (piece_first_be),
      .piece_last_be      (piece_last_be),
      .piece_tag          (piece_tag),
      .piece_tc           (piece_tc),
      .piece_attr         (piece_attr),
      .piece_header       (read_header),
      .piece_4dw          (read_4dw),
      .return_status      (return_status),
      .return_byte_count  (return_byte_count),
      .return_lower_addr  (return_lower_addr),
      .return_requester_id(return_requester_id),
      .return_tag         (return_tag),
      .return_tc          (return_tc),
      .return_attr        (return_attr),
      .return_length      (return_length),
      .return_header      (return_header),
      .msix_addr          (msix_addr_reg),
      .msix_header        (msix_header),
      .msix_4dw           (msix_4dw)
  );

  // Bus Master Enable, a cycle old like the posted discard
  // The producers check it before they offer, but a piece or an MSI-X write offered
  // before it fell may still be waiting for credits here, and no request may leave
  // while it is clear.
  reg bus_master_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bus_master_reg <= 1'b0;
    end else begin
      bus_master_reg <= cfg_bus_master_en;
    end
  end

  // Requests
  assign request[SourcePosted] = posted_cand_reg && posted_checked_reg && posted_ok_reg &&
      !posted_cand_discard && head_valid && !flush;
  assign request[SourceCpl] = cpl_cand_reg && cpl_valid && cpl_credit_ok;
  assign request[SourcePiece] = piece_valid && piece_credit_ok && bus_master_reg;
  assign request[SourceReturn] = return_checked_reg && return_credit_ok;
  assign request[SourceMsix] = msix_full_reg && msix_checked_reg && msix_credit_ok_reg &&
      bus_master_reg;

  // Round robin: the lowest requester above the last grant wins, else the lowest one
  assign above_last = ~((last_grant_reg << 1) - OneSource[Sources-1:0]);
  assign masked_request = request & above_last;
  assign lowest_masked = masked_request & (~masked_request + OneSource[Sources-1:0]);
  assign lowest_request = request & (~request + OneSource[Sources-1:0]);
  assign grant = (masked_request != 0) ? lowest_masked : lowest_request;

  assign cmd_valid = request != 0;

  // Next consumed counts
  // The grant and the refund come late, so they only pick among sums formed ahead from
  // registers. Those sums already take in the MSI-X write of the cycle before. A data
  // refund has too many values for that, so it is taken from the low bits alone and its
  // borrow picks one of two upper parts summed ahead.
  localparam integer RefundWidth = CreditWidth + 1;
  localparam integer UpperWidth = DataWidth - RefundWidth;
  localparam reg [UpperWidth-1:0] OneUpper = 1;
  localparam reg [HdrWidth-1:0] ThreeHeaders = 3;

  function automatic [DataWidth-1:0] pd_less_refund(input reg [DataWidth-1:0] sum,
                                                    input reg [UpperWidth-1:0] upper_less,
                                                    input reg [RefundWidth-1:0] refund);
    reg [RefundWidth:0] low;
    begin
      low = {1'b0, sum[RefundWidth-1:0]} - {1'b0, refund};
      pd_less_refund = {
        low[RefundWidth] ? upper_less : sum[DataWidth-1:RefundWidth], low[RefundWidth-1:0]
      };
    end
  endfunction

  wire [            1:0] ph_refund;
  wire [RefundWidth-1:0] pd_refund;
  wire [   HdrWidth-1:0] ph_base;
  wire [ 4*HdrWidth-1:0] ph_issue_sums;
  wire [ 4*HdrWidth-1:0] ph_refund_sums;
  wire [   HdrWidth-1:0] ph_after_refund;
  wire [   HdrWidth-1:0] ph_after_issue;
  wire [  DataWidth-1:0] pd_base;
  wire [  DataWidth-1:0] pd_base_issue;
  wire [ UpperWidth-1:0] pd_upper_less;
  wire [ UpperWidth-1:0] pd_upper_issue_less;
  wire [  DataWidth-1:0] pd_after_refund;
  wire [  DataWidth-1:0] pd_after_issue;

  assign ph_refund = refund_valid ? refund_ph : 2'd0;
  assign pd_refund = refund_valid ? refund_pd : {RefundWidth{1'b0}};

  // Header sums, one for each refund
  assign ph_base = ph_consumed_reg + {{(HdrWidth - 1) {1'b0}}, msix_issue_reg};
  assign ph_issue_sums = {ph_base - TwoHeaders, ph_base - OneHeader, ph_base, ph_base + OneHeader};
  assign ph_refund_sums = {
    ph_base - ThreeHeaders, ph_base - TwoHeaders, ph_base - OneHeader, ph_base
  };
  assign ph_after_issue = ph_issue_sums[HdrWidth*ph_refund+:HdrWidth];
  assign ph_after_refund = ph_refund_sums[HdrWidth*ph_refund+:HdrWidth];

  // Data sums
  assign pd_base = pd_consumed_reg + {{(DataWidth - 1) {1'b0}}, msix_issue_reg};
  assign pd_base_issue = pd_consumed_reg + {
    {UpperWidth{1'b0}},
    {1'b0, posted_cand_credits} + {{CreditWidth{1'b0}}, msix_issue_reg}
  };
  assign pd_upper_less = pd_base[DataWidth-1:RefundWidth] - OneUpper;
  assign pd_upper_issue_less = pd_base_issue[DataWidth-1:RefundWidth] - OneUpper;
  assign pd_after_refund = pd_less_refund(pd_base, pd_upper_less, pd_refund);
  assign pd_after_issue = pd_less_refund(pd_base_issue, pd_upper_issue_less, pd_refund);

  assign issue = cmd_valid && cmd_ready;
  assign posted_issue = issue && grant[SourcePosted];
  assign cpl_issue = issue && grant[SourceCpl];
  assign piece_issue = issue && grant[SourcePiece];
  assign return_issue = issue && grant[SourceReturn];
  assign msix_issue = issue && grant[SourceMsix];
  assign cpl_ready = cpl_issue;
  assign piece_ready = piece_issue;

  // With Bus Master Enable clear the rest of the write goes, once the builder has
  // finished reading the rows of its earlier pieces.
  assign discard_issue = posted_cand_reg && posted_cand_discard && head_valid && !flush &&
      builder_idle;
  assign discard_req = discard_issue;

  // Command of the granted source
  assign cmd_posted = grant[SourcePosted];
  assign cmd_header = ({`IPN_HDR_W{grant[SourcePosted]}} & posted_cand_header) |
      ({`IPN_HDR_W{grant[SourceCpl]}} & cpl_header) |
      ({`IPN_HDR_W{grant[SourcePiece]}} & read_header) |
      ({`IPN_HDR_W{grant[SourceReturn]}} & return_header) |
      ({`IPN_HDR_W{grant[SourceMsix]}} & msix_header);
  assign cmd_header_4dw = (grant[SourcePosted] && posted_cand_4dw) ||
      (grant[SourcePiece] && read_4dw) || (grant[SourceMsix] && msix_4dw);
  assign cmd_length = ({PieceWidth{grant[SourcePosted]}} & posted_cand_dws) |
      ({PieceWidth{grant[SourceCpl]}} & {{(PieceWidth - 2) {1'b0}}, cpl_length}) |
      ({PieceWidth{grant[SourceReturn]}} & return_length) |
      {{(PieceWidth - 1) {1'b0}}, grant[SourceMsix]};
  assign cmd_src_dw = posted_cand_src;
  assign cmd_data = grant[SourceMsix] ? {32'd0, msix_data_reg} : cpl_data;
  assign cmd_last_piece = grant[SourcePosted] && posted_cand_last;
  assign cmd_data_credits = ({CreditWidth{grant[SourcePosted]}} & posted_cand_credits) |
      ({CreditWidth{grant[SourceCpl]}} & cpl_credits) |
      ({CreditWidth{grant[SourceReturn]}} & return_need) |
      {{(CreditWidth - 1) {1'b0}}, grant[SourceMsix]};
  assign cmd_return = grant[SourceReturn];
  assign cmd_poison = grant[SourceReturn] && return_poison;
  assign cmd_cbuf_row = return_row;
  assign cmd_cbuf_dw = return_dw;

  // Candidates, recomputed every cycle and dropped for one cycle after their own issue.
  // A posted candidate also rests for the two cycles after an MSI-X write, whose credits
  // reach the consumed counters late.
  always @(posedge clk) begin
    if (!rst_n) begin
      posted_cand_reg <= 1'b0;
      cpl_cand_reg    <= 1'b0;
      piece_issue_reg <= 1'b0;
      msix_issue_reg  <= 1'b0;
    end else begin
      piece_issue_reg <= piece_issue;
      msix_issue_reg <= msix_issue;
      posted_cand_reg <= head_valid && !flush && !write_wait_reg && !posted_issue &&
          !discard_issue && !head_retire && !msix_issue && !msix_issue_reg;
      cpl_cand_reg <= cpl_valid && !stamp_blocked && !cpl_issue;
    end
  end

  // Split state, grant pointer and consumed credits
  always @(posedge clk) begin
    if (!rst_n) begin
      write_active_reg  <= 1'b0;
      write_wait_reg    <= 1'b0;
      write_addr_lo_reg <= 0;
      write_left_reg    <= 0;
      write_offset_reg  <= 0;
      last_grant_reg    <= {1'b1, {(Sources - 1) {1'b0}}};
      ph_consumed_reg   <= 0;
      pd_consumed_reg   <= 0;
      nph_consumed_reg  <= 0;
    end else begin
      if (flush) begin
        write_active_reg <= 1'b0;
        write_wait_reg   <= 1'b0;
      end else if (posted_issue) begin
        write_active_reg  <= !posted_cand_last;
        write_wait_reg    <= posted_cand_last;
        write_addr_lo_reg <= posted_cand_next_addr;
        write_left_reg    <= posted_cand_next_left;
        write_offset_reg  <= posted_cand_next_offset;
      end else if (discard_issue) begin
        write_active_reg <= 1'b0;
      end else if (head_retire) begin
        write_wait_reg <= 1'b0;
      end

      if (issue) begin
        last_grant_reg <= grant;
      end

      ph_consumed_reg <= posted_issue ? ph_after_issue : ph_after_refund;
      pd_consumed_reg <= posted_issue ? pd_after_issue : pd_after_refund;
      if (piece_issue) begin
        nph_consumed_reg <= nph_consumed_reg + OneHeader;
      end
    end
  end

endmodule
