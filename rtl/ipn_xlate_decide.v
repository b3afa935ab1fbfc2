// Decision of the translator.
// The rules of the decision table are tried in priority order on the record of the last
// stage, and the outcome is registered as one event plus, as the record's class needs, a
// posted record, a register write or a non-posted decision, all in the same cycle.

`include "ipn_defs.vh"

module ipn_xlate_decide #(
    parameter integer DOORBELL_EN  = 1,
    parameter integer READ_PATH_EN = 1
) (
    input wire clk,
    input wire rst_n,

    // record of the last stage
    input wire                            check_valid,
    input wire                            check_posted,
    input wire [         `IPN_KIND_W-1:0] check_kind,
    input wire [          `IPN_HDR_W-1:0] check_header,
    input wire [         `IPN_ADDR_W-1:0] check_addr,
    input wire [          `IPN_LEN_W-1:0] check_length,
    input wire [           `IPN_BE_W-1:0] check_first_be,
    input wire [           `IPN_BE_W-1:0] check_last_be,
    input wire [          `IPN_RID_W-1:0] check_requester_id,
    input wire [      `IPN_REQ_TAG_W-1:0] check_tag,
    input wire [           `IPN_TC_W-1:0] check_tc,
    input wire [         `IPN_ATTR_W-1:0] check_attr,
    input wire [                    63:0] check_immediate,
    input wire [          `IPN_SEQ_W-1:0] check_seq,
    input wire [          `IPN_SEQ_W-1:0] check_stamp,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] check_data_credits,
    input wire                            check_epoch,
    input wire [         `IPN_ADDR_W-1:0] check_translated,
    input wire                            check_window,

    // register writes take effect now rather than as records
    input wire registers_now,

    // checks of the earlier stages
    input wire check_sender_full,
    input wire check_overflow,
    input wire check_malformed,
    input wire check_poisoned,
    input wire check_unsupported,
    input wire check_vendor1,
    input wire check_bar0,
    input wire check_bar0_size_ok,
    input wire check_reaches_peer,
    input wire check_ring,
    input wire check_window_hit,
    input wire check_allow_posted,
    input wire check_allow_np,
    input wire check_oneway_sender,
    input wire check_oneway_receiver,
    input wire check_secure_hit,

    // live state read at the decision
    input wire lock,
    input wire containment,
    input wire dest_in_reset,
    input wire dest_bus_master_en,

    // posted records
    output wire                          rec_wr_valid,
    output wire [        `IPN_SEQ_W-1:0] rec_wr_seq,
    output wire [  `IPN_PREC_KIND_W-1:0] rec_wr_kind,
    output wire [       `IPN_ADDR_W-1:0] rec_wr_addr,
    output wire [        `IPN_LEN_W-1:0] rec_wr_length,
    output wire [         `IPN_BE_W-1:0] rec_wr_first_be,
    output wire [         `IPN_BE_W-1:0] rec_wr_last_be,
    output wire [         `IPN_TC_W-1:0] rec_wr_tc,
    output wire [       `IPN_ATTR_W-1:0] rec_wr_attr,
    output wire [`IPN_BAR0_OFFSET_W-3:0] rec_wr_offset,

    // BAR0 register writes
    output wire                          reg_wr_valid,
    output wire [`IPN_BAR0_OFFSET_W-3:0] reg_wr_offset,
    output wire [                  63:0] reg_wr_data,
    output wire [                   7:0] reg_wr_be,

    // non-posted decisions
    output wire                            np_valid,
    output wire [    `IPN_NP_ACTION_W-1:0] np_action,
    output wire [         `IPN_KIND_W-1:0] np_kind,
    output wire [          `IPN_RID_W-1:0] np_requester_id,
    output wire [      `IPN_REQ_TAG_W-1:0] np_tag,
    output wire [           `IPN_TC_W-1:0] np_tc,
    output wire [         `IPN_ATTR_W-1:0] np_attr,
    output wire [          `IPN_LEN_W-1:0] np_length,
    output wire [           `IPN_BE_W-1:0] np_first_be,
    output wire [           `IPN_BE_W-1:0] np_last_be,
    output wire [         `IPN_ADDR_W-1:0] np_addr,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits,
    output wire [          `IPN_SEQ_W-1:0] np_stamp,
    output wire                            np_window,
    output wire                            np_epoch,

    // one event per record
    output wire                       ev_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_reason,
    output wire                       ev_posted,
    output wire                       ev_forwarded,
    output wire [     `IPN_HDR_W-1:0] ev_header,
    output wire                       ev_epoch
);

  // doorbell ring bits are the first DW under its byte enables
  wire [31:0] check_ring_bits;

  assign check_ring_bits = check_immediate[31:0] & {{8{check_first_be[3]}}, {8{check_first_be[2]}},
                                                    {8{check_first_be[1]}}, {8{check_first_be[0]}}};

  // Rule priority
  reg [`IPN_PREC_KIND_W-1:0] decision_rec_kind;
  reg                        decision_reg_wr;
  reg [`IPN_NP_ACTION_W-1:0] decision_np_action;
  reg [ `IPN_ERR_TYPE_W-1:0] decision_err_type;
  reg [   `IPN_REASON_W-1:0] decision_reason;
  reg                        decision_forwarded;
  reg                        decision_read_forward;

  always @* begin
    decision_rec_kind  = `IPN_PREC_SKIP;
    decision_reg_wr    = 1'b0;
    decision_np_action = `IPN_NP_UR;
    decision_err_type  = `IPN_ERR_NONE;
    decision_reason    = `IPN_REASON_NONE;
    decision_forwarded = 1'b0;
    decision_read_forward = 1'b0;

    // The role at the start beat decides, where the room was checked, because a sender's
    // write can still be in the parser when a commit leaves the mode.
    if (check_overflow && !check_sender_full) begin
      decision_err_type = `IPN_ERR_RECEIVER_OVERFLOW;
      decision_reason   = `IPN_REASON_OVERFLOW;
    end else if (check_malformed) begin
      decision_np_action = `IPN_NP_DROP;
      decision_err_type  = `IPN_ERR_MALFORMED;
      decision_reason    = `IPN_REASON_MALFORMED;
    end else if (check_poisoned) begin
      decision_err_type = `IPN_ERR_POISONED;
      decision_reason   = `IPN_REASON_POISONED;
    end else if (check_unsupported) begin  // rule 1
      // vendor defined type 1 messages are dropped without a report
      if (!check_vendor1) begin
        decision_err_type = `IPN_ERR_UNSUPPORTED;
        decision_reason   = `IPN_REASON_UNSUPPORTED_TYPE;
      end
    end else if (check_bar0 && check_oneway_receiver && check_reaches_peer) begin  // rule 2
      decision_reason = `IPN_REASON_ONEWAY_RECEIVER_BAR0;
    end else if (check_bar0) begin  // rule 3
      if (!check_bar0_size_ok) begin
        decision_err_type = `IPN_ERR_UNSUPPORTED;
        decision_reason   = `IPN_REASON_BAR0_SIZE;
      end else if (check_posted) begin
        // A ring covers no other writable register. A sender's write without an entry is
        // always one to take effect now.
        if ((DOORBELL_EN != 0) && check_ring) begin
          decision_rec_kind = `IPN_PREC_DOORBELL;
        end else if ((DOORBELL_EN != 0) && !registers_now) begin
          decision_rec_kind = `IPN_PREC_REGISTER;
        end else begin
          decision_reg_wr = 1'b1;
        end
      end else begin
        decision_np_action = `IPN_NP_BAR0_READ;
      end
    end else if (!check_window_hit) begin  // rule 4
      decision_err_type = `IPN_ERR_UNSUPPORTED;
      decision_reason   = `IPN_REASON_OUTSIDE_WINDOW;
    end else if (!check_posted && check_oneway_sender) begin  // rule 5
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_ONEWAY_SENDER_NP;
    end else if (dest_in_reset || !dest_bus_master_en) begin  // rule 6
      decision_err_type = check_posted ? `IPN_ERR_NONE : `IPN_ERR_UNSUPPORTED;
      decision_reason   = `IPN_REASON_DEST_UNAVAILABLE;
    end else if (check_oneway_receiver || containment) begin  // rule 7
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = check_posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_ONEWAY_OR_CONTAINED;
    end else if (check_posted ? !check_allow_posted : !check_allow_np) begin  // rule 8
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = check_posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_POLICY;
    end else if (check_secure_hit && (!check_posted || lock)) begin  // rule 9
      decision_np_action = `IPN_NP_CA;
      decision_err_type  = check_posted ? `IPN_ERR_NONE : `IPN_ERR_COMPLETER_ABORT;
      decision_reason    = `IPN_REASON_SECURE_RANGE;
    end else if (check_posted) begin  // rule 10
      decision_rec_kind  = `IPN_PREC_FORWARD;
      decision_forwarded = 1'b1;
    end else if (READ_PATH_EN != 0) begin
      decision_np_action    = `IPN_NP_FORWARD;
      decision_forwarded    = 1'b1;
      decision_read_forward = 1'b1;
    end else begin
      decision_err_type = `IPN_ERR_UNSUPPORTED;
      decision_reason   = `IPN_REASON_NO_READ_PATH;
    end

    // The sender's TLP without an entry is decided as with room, and only what would have
    // been queued is dropped. The error unit counts the drop on the receiving port.
    if (check_overflow && (decision_rec_kind != `IPN_PREC_SKIP)) begin
      decision_err_type  = `IPN_ERR_NONE;
      decision_reason    = `IPN_REASON_OVERFLOW;
      decision_forwarded = 1'b0;
    end
  end

  // ------------------------------------------------------------------
  // Output registers

  reg                            rec_wr_valid_reg;
  reg [          `IPN_SEQ_W-1:0] rec_wr_seq_reg;
  reg [    `IPN_PREC_KIND_W-1:0] rec_wr_kind_reg;
  reg [         `IPN_ADDR_W-1:0] rec_wr_addr_reg;
  reg [          `IPN_LEN_W-1:0] rec_wr_length_reg;
  reg [           `IPN_BE_W-1:0] rec_wr_first_be_reg;
  reg [           `IPN_BE_W-1:0] rec_wr_last_be_reg;
  reg [           `IPN_TC_W-1:0] rec_wr_tc_reg;
  reg [         `IPN_ATTR_W-1:0] rec_wr_attr_reg;
  reg                            reg_wr_valid_reg;
  reg [  `IPN_BAR0_OFFSET_W-3:0] reg_wr_offset_reg;
  reg [                    63:0] reg_wr_data_reg;
  reg [                     7:0] reg_wr_be_reg;
  reg                            np_valid_reg;
  reg [    `IPN_NP_ACTION_W-1:0] np_action_reg;
  reg [         `IPN_KIND_W-1:0] np_kind_reg;
  reg [          `IPN_RID_W-1:0] np_requester_id_reg;
  reg [      `IPN_REQ_TAG_W-1:0] np_tag_reg;
  reg [           `IPN_TC_W-1:0] np_tc_reg;
  reg [         `IPN_ATTR_W-1:0] np_attr_reg;
  reg [          `IPN_LEN_W-1:0] np_length_reg;
  reg [           `IPN_BE_W-1:0] np_first_be_reg;
  reg [           `IPN_BE_W-1:0] np_last_be_reg;
  reg [         `IPN_ADDR_W-1:0] np_addr_reg;
  reg [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits_reg;
  reg [          `IPN_SEQ_W-1:0] np_stamp_reg;
  reg                            np_epoch_reg;
  reg                            np_window_reg;
  reg                            ev_valid_reg;
  reg [     `IPN_ERR_TYPE_W-1:0] ev_err_type_reg;
  reg [       `IPN_REASON_W-1:0] ev_reason_reg;
  reg                            ev_posted_reg;
  reg                            ev_forwarded_reg;
  reg [          `IPN_HDR_W-1:0] ev_header_reg;
  reg                            ev_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_wr_valid_reg <= 1'b0;
      reg_wr_valid_reg <= 1'b0;
      np_valid_reg     <= 1'b0;
      ev_valid_reg     <= 1'b0;
    end else begin
      rec_wr_valid_reg <= check_valid && check_posted && !check_overflow;
      reg_wr_valid_reg <= check_valid && decision_reg_wr;
      np_valid_reg     <= check_valid && !check_posted && !check_overflow &&
          (check_kind != `IPN_KIND_RESERVED);
      ev_valid_reg <= check_valid;
    end
  end

  always @(posedge clk) begin
    rec_wr_seq_reg      <= check_seq;
    rec_wr_kind_reg     <= decision_rec_kind;
    rec_wr_length_reg   <= check_length;
    rec_wr_first_be_reg <= check_first_be;
    rec_wr_last_be_reg  <= check_last_be;
    rec_wr_tc_reg       <= check_tc;
    rec_wr_attr_reg     <= check_attr;
    // A register record carries the write's data where a forward record has its address
    if (decision_rec_kind == `IPN_PREC_DOORBELL) begin
      rec_wr_addr_reg <= {32'd0, check_ring_bits};
    end else if (check_bar0) begin
      rec_wr_addr_reg <= check_immediate;
    end else begin
      rec_wr_addr_reg <= check_translated;
    end

    reg_wr_offset_reg <= check_addr[`IPN_BAR0_OFFSET_W-1:2];
    reg_wr_data_reg   <= check_immediate;
    if (check_length == 10'd2) begin
      reg_wr_be_reg <= {check_last_be, check_first_be};
    end else begin
      reg_wr_be_reg <= {4'd0, check_first_be};
    end

    np_action_reg       <= decision_np_action;
    np_kind_reg         <= check_kind;
    np_requester_id_reg <= check_requester_id;
    np_tag_reg          <= check_tag;
    np_tc_reg           <= check_tc;
    np_attr_reg         <= check_attr;
    np_length_reg       <= check_length;
    np_first_be_reg     <= check_first_be;
    np_last_be_reg      <= check_last_be;
    np_data_credits_reg <= check_data_credits;
    np_stamp_reg        <= check_stamp;
    np_epoch_reg        <= check_epoch;
    np_window_reg       <= check_window;
    // A forwarded read goes out with the translated address. The local completer needs
    // the address as received, for BAR0 offsets and lower addresses.
    if (decision_read_forward) begin
      np_addr_reg <= check_translated;
    end else begin
      np_addr_reg <= check_addr;
    end

    ev_err_type_reg  <= decision_err_type;
    ev_reason_reg    <= decision_reason;
    ev_posted_reg    <= check_posted;
    ev_forwarded_reg <= decision_forwarded;
    ev_header_reg    <= check_header;
    ev_epoch_reg     <= check_epoch;
  end

  assign rec_wr_valid    = rec_wr_valid_reg;
  assign rec_wr_seq      = rec_wr_seq_reg;
  assign rec_wr_kind     = rec_wr_kind_reg;
  assign rec_wr_addr     = rec_wr_addr_reg;
  assign rec_wr_length   = rec_wr_length_reg;
  assign rec_wr_first_be = rec_wr_first_be_reg;
  assign rec_wr_last_be  = rec_wr_last_be_reg;
  assign rec_wr_tc       = rec_wr_tc_reg;
  assign rec_wr_attr     = rec_wr_attr_reg;
  assign rec_wr_offset   = reg_wr_offset_reg;

  assign reg_wr_valid    = reg_wr_valid_reg;
  assign reg_wr_offset   = reg_wr_offset_reg;
  assign reg_wr_data     = reg_wr_data_reg;
  assign reg_wr_be       = reg_wr_be_reg;

  assign np_valid        = np_valid_reg;
  assign np_action       = np_action_reg;
  assign np_kind         = np_kind_reg;
  assign np_requester_id = np_requester_id_reg;
  assign np_tag          = np_tag_reg;
  assign np_tc           = np_tc_reg;
  assign np_attr         = np_attr_reg;
  assign np_length       = np_length_reg;
  assign np_first_be     = np_first_be_reg;
  assign np_last_be      = np_last_be_reg;
  assign np_addr         = np_addr_reg;
  assign np_data_credits = np_data_credits_reg;
  assign np_stamp        = np_stamp_reg;
  assign np_window       = np_window_reg;
  assign np_epoch        = np_epoch_reg;

  assign ev_valid        = ev_valid_reg;
  assign ev_err_type     = ev_err_type_reg;
  assign ev_reason       = ev_reason_reg;
  assign ev_posted       = ev_posted_reg;
  assign ev_forwarded    = ev_forwarded_reg;
  assign ev_header       = ev_header_reg;
  assign ev_epoch        = ev_epoch_reg;

endmodule
