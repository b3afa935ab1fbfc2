// Read path of one direction X to Y: non-posted queue, splitter, tracker with intake and
// completion buffer, and the return engine. Reads from X are cut into pieces at Y, their
// completions from Y are checked into the buffer, and the data goes back to X in issue
// order as completions of the original requests.

`include "ipn_defs.vh"

// SIDE names the requester port for the checkers and the integration
/* verilator lint_off UNUSEDPARAM */
module ipn_read_path #(
    parameter integer SIDE = 0
) (
    /* verilator lint_on UNUSEDPARAM */
    input wire clk,
    input wire rst_n,
    input wire req_rst_n,
    input wire cpl_rst_n,

    input  wire                   np_push_valid,
    input  wire [`IPN_ADDR_W-1:0] np_push_addr,
    input  wire [ `IPN_LEN_W-1:0] np_push_length,
    input  wire [  `IPN_BE_W-1:0] np_push_first_be,
    input  wire [  `IPN_BE_W-1:0] np_push_last_be,
    input  wire [ `IPN_RID_W-1:0] np_push_requester_id,
    input  wire [ `IPN_TAG_W-1:0] np_push_tag,
    input  wire [  `IPN_TC_W-1:0] np_push_tc,
    input  wire [`IPN_ATTR_W-1:0] np_push_attr,
    input  wire [ `IPN_SEQ_W-1:0] np_push_stamp,
    input  wire                   np_push_window,
    input  wire                   np_push_epoch,
    output wire                   np_release_valid,

    input wire [`IPN_SEQ_W-1:0] fwd_retire_count,
    input wire [`IPN_SEQ_W-1:0] fwd_arrival_count,
    input wire [`IPN_SEQ_W-1:0] ret_retire_count,
    input wire [`IPN_SEQ_W-1:0] ret_arrival_count,

    input wire [  `IPN_MRRS_W-1:0] cpl_cfg_mrrs,
    input wire                     cpl_cfg_bus_master_en,
    input wire                     cpl_cfg_ext_tag_en,
    input wire [   `IPN_BUS_W-1:0] cpl_cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cpl_cfg_device,
    input wire [   `IPN_MPS_W-1:0] req_cfg_mps,
    input wire                     containment,
    // The timeout reads TIME_US every cycle, so the tick itself is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                     us_tick,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    `IPN_US_W-1:0] time_us,
    input wire [    `IPN_US_W-1:0] cpl_timeout_us,

    output wire                   piece_valid,
    input  wire                   piece_ready,
    output wire [`IPN_ADDR_W-1:0] piece_addr,
    output wire [ `IPN_LEN_W-1:0] piece_length,
    output wire [  `IPN_BE_W-1:0] piece_first_be,
    output wire [  `IPN_BE_W-1:0] piece_last_be,
    output wire [ `IPN_TAG_W-1:0] piece_tag,
    output wire [  `IPN_TC_W-1:0] piece_tc,
    output wire [`IPN_ATTR_W-1:0] piece_attr,

    input wire                   cpl_beat_valid,
    input wire                   cpl_beat_sop,
    input wire                   cpl_beat_eop,
    input wire [`IPN_DATA_W-1:0] cpl_beat_data,
    // Intake places data by its header, and the parser checks the byte enables
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `IPN_BV_W-1:0] cpl_beat_byte_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   cpl_valid,
    input wire [ `IPN_HDR_W-1:0] cpl_header,
    input wire                   cpl_poisoned,
    input wire                   cpl_malformed,
    input wire [ `IPN_SEQ_W-1:0] cpl_stamp,

    output wire                             rcpl_valid,
    input  wire                             rcpl_ready,
    output wire [    `IPN_CPL_STATUS_W-1:0] rcpl_status,
    output wire [          `IPN_BCNT_W-1:0] rcpl_byte_count,
    output wire [         `IPN_LADDR_W-1:0] rcpl_lower_addr,
    output wire [           `IPN_RID_W-1:0] rcpl_requester_id,
    output wire [           `IPN_TAG_W-1:0] rcpl_tag,
    output wire [            `IPN_TC_W-1:0] rcpl_tc,
    output wire [          `IPN_ATTR_W-1:0] rcpl_attr,
    output wire [      `IPN_RCPL_LEN_W-1:0] rcpl_length,
    output wire [      `IPN_CBUF_ROW_W-1:0] rcpl_row,
    output wire [       `IPN_DW_LANE_W-1:0] rcpl_dw,
    output wire                             rcpl_poison,
    output wire [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits,
    input  wire                             rcpl_sent,

    input  wire                       cbuf_rd_en,
    input  wire [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row,
    output wire [    `IPN_DATA_W-1:0] cbuf_rd_data,

    output wire                       ev_cpl_valid,
    output wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type,
    output wire [  `IPN_REASON_W-1:0] ev_cpl_reason,
    output wire [     `IPN_HDR_W-1:0] ev_cpl_header,
    output wire                       ev_cpl_epoch,
    output wire                       ev_timeout_valid,
    output wire [     `IPN_HDR_W-1:0] ev_timeout_header,
    output wire                       ev_timeout_epoch,
    output wire                       ev_abort_valid,
    output wire [     `IPN_HDR_W-1:0] ev_abort_header,
    output wire                       ev_abort_epoch,

    output wire [`IPN_WINDOWS-1:0] win_busy,
    output wire                    empty
);

  // Queue to splitter
  wire                                 head_valid;
  wire [              `IPN_ADDR_W-1:0] head_addr;
  wire [               `IPN_LEN_W-1:0] head_length;
  wire [                `IPN_BE_W-1:0] head_first_be;
  wire [                `IPN_BE_W-1:0] head_last_be;
  wire [               `IPN_RID_W-1:0] head_requester_id;
  wire [               `IPN_TAG_W-1:0] head_tag;
  wire [                `IPN_TC_W-1:0] head_tc;
  wire [              `IPN_ATTR_W-1:0] head_attr;
  wire [               `IPN_SEQ_W-1:0] head_stamp;
  wire                                 head_window;
  wire                                 head_epoch;
  wire                                 head_pop;
  wire [             `IPN_WINDOWS-1:0] queued_window_busy;
  wire [             `IPN_NPQ_IDX_W:0] queued_count;

  // Splitter to tracker
  wire                                 alloc_tag_valid;
  wire [               `IPN_TAG_W-1:0] alloc_tag;
  wire [             `IPN_GRANULE_W:0] free_granules;
  wire [               `IPN_PIECE_W:0] free_pieces;
  wire                                 short_room;
  wire                                 alloc_ext_tag;
  wire                                 alloc_valid;
  wire                                 alloc_dead;
  wire [              `IPN_ADDR_W-1:0] alloc_addr;
  wire [               `IPN_LEN_W-1:0] alloc_length;
  wire [                `IPN_BE_W-1:0] alloc_first_be;
  wire [                `IPN_BE_W-1:0] alloc_last_be;
  wire [         `IPN_REQ_BYTES_W-1:0] alloc_bytes;
  wire [`IPN_MAX_PIECE_GRANULES_W-1:0] alloc_granules;
  wire [         `IPN_REQ_BYTES_W-1:0] alloc_remaining;
  wire                                 alloc_first;
  wire                                 alloc_last;
  wire [        `IPN_REQ_SERIAL_W-1:0] alloc_serial;
  wire [               `IPN_RID_W-1:0] alloc_requester_id;
  wire [               `IPN_TAG_W-1:0] alloc_orig_tag;
  wire [                `IPN_TC_W-1:0] alloc_tc;
  wire [              `IPN_ATTR_W-1:0] alloc_attr;
  wire                                 alloc_window;
  wire                                 alloc_epoch;
  wire                                 end_valid;
  wire [        `IPN_REQ_SERIAL_W-1:0] end_serial;
  wire [             `IPN_WINDOWS-1:0] queue_window_busy;
  wire                                 queue_empty;

  // Tracker to return engine
  wire                                 head_sync;
  wire                                 head_present;
  wire [           `IPN_GRANULE_W-1:0] ret_granule;
  wire [                          5:0] ret_addr_dw;
  wire [                          1:0] ret_first_byte;
  wire [                 `IPN_LEN_W:0] ret_length;
  wire [         `IPN_REQ_BYTES_W-1:0] ret_bytes;
  wire [         `IPN_REQ_BYTES_W-1:0] ret_received;
  wire                                 ret_waiting;
  wire                                 ret_complete;
  wire                                 ret_tag_held;
  wire [                          1:0] ret_status;
  wire                                 ret_orphan;
  wire                                 ret_ended;
  wire [                          1:0] ret_request_status;
  wire [        `IPN_REQ_SERIAL_W-1:0] ret_serial;
  wire [               `IPN_SEQ_W-1:0] ret_stamp;
  wire                                 ret_poison;
  wire [                          6:0] ret_poison_lo;
  wire [                          6:0] ret_poison_hi;
  wire [               `IPN_RID_W-1:0] ret_requester_id;
  wire [               `IPN_TAG_W-1:0] ret_orig_tag;
  wire [                `IPN_TC_W-1:0] ret_tc;
  wire [              `IPN_ATTR_W-1:0] ret_attr;
  wire [         `IPN_REQ_BYTES_W-1:0] ret_remaining;
  wire                                 ret_first;
  wire                                 ret_last;
  wire                                 ret_dead;
  wire                                 ret_epoch;
  wire                                 close_valid;
  wire [                          8:0] close_mark;
  wire [                          8:0] sent_count;
  wire [             `IPN_WINDOWS-1:0] piece_window_busy;
  wire                                 ring_empty;
  wire                                 return_idle;

  ipn_np_queue u_np_queue (
      .clk              (clk),
      .req_rst_n        (req_rst_n),
      .push_valid       (np_push_valid),
      .push_addr        (np_push_addr),
      .push_length      (np_push_length),
      .push_first_be    (np_push_first_be),
      .push_last_be     (np_push_last_be),
      .push_requester_id(np_push_requester_id),
      .push_tag         (np_push_tag),
      .push_tc          (np_push_tc),
      .push_attr        (np_push_attr),
      .push_stamp       (np_push_stamp),
      .push_window      (np_push_window),
      .push_epoch       (np_push_epoch),
      .head_valid       (head_valid),
      .head_addr        (head_addr),
      .head_length      (head_length),
      .head_first_be    (head_first_be),
      .head_last_be     (head_last_be),
      .head_requester_id(head_requester_id),
      .head_tag         (head_tag),
      .head_tc          (head_tc),
      .head_attr        (head_attr),
      .head_stamp       (head_stamp),
      .head_window      (head_window),
      .head_epoch       (head_epoch),
      .head_pop         (head_pop),
      .window_busy      (queued_window_busy),
      .count            (queued_count)
  );

  ipn_splitter u_splitter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_rst_n            (req_rst_n),
      .cpl_rst_n            (cpl_rst_n),
      .head_valid           (head_valid),
      .head_addr            (head_addr),
      .head_length          (head_length),
      .head_first_be        (head_first_be),
      .head_last_be         (head_last_be),
      .head_requester_id    (head_requester_id),
      .head_tag             (head_tag),
      .head_tc              (head_tc),
      .head_attr            (head_attr),
      .head_stamp           (head_stamp),
      .head_window          (head_window),
      .head_epoch           (head_epoch),
      .head_pop             (head_pop),
      .queued_window_busy   (queued_window_busy),
      .queued_count         (queued_count),
      .fwd_retire_count     (fwd_retire_count),
      .fwd_arrival_count    (fwd_arrival_count),
      .cpl_cfg_mrrs         (cpl_cfg_mrrs),
      .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
      .cpl_cfg_ext_tag_en   (cpl_cfg_ext_tag_en),
      .containment          (containment),
      .piece_valid          (piece_valid),
      .piece_ready          (piece_ready),
      .piece_addr           (piece_addr),
      .piece_length         (piece_length),
      .piece_first_be       (piece_first_be),
      .piece_last_be        (piece_last_be),
      .piece_tag            (piece_tag),
      .piece_tc             (piece_tc),
      .piece_attr           (piece_attr),
      .alloc_tag_valid      (alloc_tag_valid),
      .alloc_tag            (alloc_tag),
      .free_granules        (free_granules),
      .free_pieces          (free_pieces),
      .short_room           (short_room),
      .alloc_ext_tag        (alloc_ext_tag),
      .alloc_valid          (alloc_valid),
      .alloc_dead           (alloc_dead),
      .alloc_addr           (alloc_addr),
      .alloc_length         (alloc_length),
      .alloc_first_be       (alloc_first_be),
      .alloc_last_be        (alloc_last_be),
      .alloc_bytes          (alloc_bytes),
      .alloc_granules       (alloc_granules),
      .alloc_remaining      (alloc_remaining),
      .alloc_first          (alloc_first),
      .alloc_last           (alloc_last),
      .alloc_serial         (alloc_serial),
      .alloc_requester_id   (alloc_requester_id),
      .alloc_orig_tag       (alloc_orig_tag),
      .alloc_tc             (alloc_tc),
      .alloc_attr           (alloc_attr),
      .alloc_window         (alloc_window),
      .alloc_epoch          (alloc_epoch),
      .end_valid            (end_valid),
      .end_serial           (end_serial),
      .np_release_valid     (np_release_valid),
      .queue_window_busy    (queue_window_busy),
      .queue_empty          (queue_empty)
  );

  ipn_tracker u_tracker (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_rst_n          (req_rst_n),
      .cpl_rst_n          (cpl_rst_n),
      .containment        (containment),
      .time_us            (time_us),
      .cpl_timeout_us     (cpl_timeout_us),
      .cpl_cfg_bus        (cpl_cfg_bus),
      .cpl_cfg_device     (cpl_cfg_device),
      .alloc_tag_valid    (alloc_tag_valid),
      .alloc_tag          (alloc_tag),
      .free_granules      (free_granules),
      .free_pieces        (free_pieces),
      .short_room         (short_room),
      .alloc_ext_tag      (alloc_ext_tag),
      .alloc_valid        (alloc_valid),
      .alloc_dead         (alloc_dead),
      .alloc_addr         (alloc_addr),
      .alloc_length       (alloc_length),
      .alloc_first_be     (alloc_first_be),
      .alloc_last_be      (alloc_last_be),
      .alloc_bytes        (alloc_bytes),
      .alloc_granules     (alloc_granules),
      .alloc_remaining    (alloc_remaining),
      .alloc_first        (alloc_first),
      .alloc_last         (alloc_last),
      .alloc_serial       (alloc_serial),
      .alloc_requester_id (alloc_requester_id),
      .alloc_orig_tag     (alloc_orig_tag),
      .alloc_tc           (alloc_tc),
      .alloc_attr         (alloc_attr),
      .alloc_window       (alloc_window),
      .alloc_epoch        (alloc_epoch),
      .end_valid          (end_valid),
      .end_serial         (end_serial),
      .cpl_beat_valid     (cpl_beat_valid),
      .cpl_beat_sop       (cpl_beat_sop),
      .cpl_beat_eop       (cpl_beat_eop),
      .cpl_beat_data      (cpl_beat_data),
      .cpl_valid          (cpl_valid),
      .cpl_header         (cpl_header),
      .cpl_poisoned       (cpl_poisoned),
      .cpl_malformed      (cpl_malformed),
      .cpl_stamp          (cpl_stamp),
      .cbuf_rd_en         (cbuf_rd_en),
      .cbuf_rd_row        (cbuf_rd_row),
      .cbuf_rd_data       (cbuf_rd_data),
      .head_sync          (head_sync),
      .head_present       (head_present),
      .head_granule       (ret_granule),
      .head_addr_dw       (ret_addr_dw),
      .head_first_byte    (ret_first_byte),
      .head_length        (ret_length),
      .head_bytes         (ret_bytes),
      .head_received      (ret_received),
      .head_waiting       (ret_waiting),
      .head_complete      (ret_complete),
      .head_tag_held      (ret_tag_held),
      .head_status        (ret_status),
      .head_orphan        (ret_orphan),
      .head_ended         (ret_ended),
      .head_request_status(ret_request_status),
      .head_serial        (ret_serial),
      .head_stamp         (ret_stamp),
      .head_poison        (ret_poison),
      .head_poison_lo     (ret_poison_lo),
      .head_poison_hi     (ret_poison_hi),
      .head_requester_id  (ret_requester_id),
      .head_orig_tag      (ret_orig_tag),
      .head_tc            (ret_tc),
      .head_attr          (ret_attr),
      .head_remaining     (ret_remaining),
      .head_first         (ret_first),
      .head_last          (ret_last),
      .head_dead          (ret_dead),
      .head_epoch         (ret_epoch),
      .close_valid        (close_valid),
      .close_mark         (close_mark),
      .sent_count         (sent_count),
      .ev_cpl_valid       (ev_cpl_valid),
      .ev_cpl_err_type    (ev_cpl_err_type),
      .ev_cpl_reason      (ev_cpl_reason),
      .ev_cpl_header      (ev_cpl_header),
      .ev_cpl_epoch       (ev_cpl_epoch),
      .ev_timeout_valid   (ev_timeout_valid),
      .ev_timeout_header  (ev_timeout_header),
      .ev_timeout_epoch   (ev_timeout_epoch),
      .piece_window_busy  (piece_window_busy),
      .ring_empty         (ring_empty)
  );

  ipn_cpl_return u_return (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_rst_n          (req_rst_n),
      .req_cfg_mps        (req_cfg_mps),
      .ret_retire_count   (ret_retire_count),
      .ret_arrival_count  (ret_arrival_count),
      .head_sync          (head_sync),
      .head_present       (head_present),
      .head_granule       (ret_granule),
      .head_addr_dw       (ret_addr_dw),
      .head_first_byte    (ret_first_byte),
      .head_length        (ret_length),
      .head_bytes         (ret_bytes),
      .head_received      (ret_received),
      .head_waiting       (ret_waiting),
      .head_complete      (ret_complete),
      .head_tag_held      (ret_tag_held),
      .head_status        (ret_status),
      .head_orphan        (ret_orphan),
      .head_ended         (ret_ended),
      .head_request_status(ret_request_status),
      .head_serial        (ret_serial),
      .head_stamp         (ret_stamp),
      .head_poison        (ret_poison),
      .head_poison_lo     (ret_poison_lo),
      .head_poison_hi     (ret_poison_hi),
      .head_requester_id  (ret_requester_id),
      .head_orig_tag      (ret_orig_tag),
      .head_tc            (ret_tc),
      .head_attr          (ret_attr),
      .head_remaining     (ret_remaining),
      .head_first         (ret_first),
      .head_last          (ret_last),
      .head_dead          (ret_dead),
      .close_valid        (close_valid),
      .close_mark         (close_mark),
      .sent_count         (sent_count),
      .rcpl_valid         (rcpl_valid),
      .rcpl_ready         (rcpl_ready),
      .rcpl_status        (rcpl_status),
      .rcpl_byte_count    (rcpl_byte_count),
      .rcpl_lower_addr    (rcpl_lower_addr),
      .rcpl_requester_id  (rcpl_requester_id),
      .rcpl_tag           (rcpl_tag),
      .rcpl_tc            (rcpl_tc),
      .rcpl_attr          (rcpl_attr),
      .rcpl_length        (rcpl_length),
      .rcpl_row           (rcpl_row),
      .rcpl_dw            (rcpl_dw),
      .rcpl_poison        (rcpl_poison),
      .rcpl_data_credits  (rcpl_data_credits),
      .rcpl_sent          (rcpl_sent),
      .ev_abort_valid     (ev_abort_valid),
      .ev_abort_header    (ev_abort_header),
      .ev_abort_epoch     (ev_abort_epoch),
      .head_epoch         (ret_epoch),
      .idle               (return_idle)
  );

  // Window drain and the one-way entry
  reg empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      empty_reg <= 1'b1;
    end else begin
      empty_reg <= queue_empty & ring_empty & return_idle & ~alloc_valid;
    end
  end

  assign win_busy = queue_window_busy | piece_window_busy;
  assign empty    = empty_reg;

endmodule
