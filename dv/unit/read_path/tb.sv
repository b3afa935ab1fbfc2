// Unit testbench of one direction of the read path

`include "ipn_defs.vh"

module tb;

  import "DPI-C" function void rp_init(
    input string test,
    input int seed
  );
  import "DPI-C" function int rp_drive(
    input longint cycle,
    output int in_vec[48],
    output int beat[16],
    output int header[4]
  );
  import "DPI-C" function void rp_observe(
    input longint cycle,
    input int in_vec[48],
    input int beat[16],
    input int header[4],
    input int out_vec[40],
    input int rd_data[16],
    input int event_header[12]
  );
  import "DPI-C" function int rp_finish(input int out_vec[40]);

  // Slots of in_vec and out_vec, as in read_path.h
  localparam int I_RST_N = 0;
  localparam int I_REQ_RST_N = 1;
  localparam int I_CPL_RST_N = 2;
  localparam int I_NP_VALID = 3;
  localparam int I_NP_ADDR_LO = 4;
  localparam int I_NP_ADDR_HI = 5;
  localparam int I_NP_LENGTH = 6;
  localparam int I_NP_FIRST_BE = 7;
  localparam int I_NP_LAST_BE = 8;
  localparam int I_NP_RID = 9;
  localparam int I_NP_TAG = 10;
  localparam int I_NP_TC = 11;
  localparam int I_NP_ATTR = 12;
  localparam int I_NP_STAMP = 13;
  localparam int I_NP_WINDOW = 14;
  localparam int I_NP_EPOCH = 15;
  localparam int I_FWD_RETIRE = 16;
  localparam int I_FWD_ARRIVAL = 17;
  localparam int I_RET_RETIRE = 18;
  localparam int I_RET_ARRIVAL = 19;
  localparam int I_MRRS = 20;
  localparam int I_BME = 21;
  localparam int I_BUS = 22;
  localparam int I_DEVICE = 23;
  localparam int I_MPS = 24;
  localparam int I_CONTAINMENT = 25;
  localparam int I_US_TICK = 26;
  localparam int I_TIME_US = 27;
  localparam int I_TIMEOUT_US = 28;
  localparam int I_PIECE_READY = 29;
  localparam int I_BEAT_VALID = 30;
  localparam int I_BEAT_SOP = 31;
  localparam int I_BEAT_EOP = 32;
  localparam int I_BEAT_BV_LO = 33;
  localparam int I_BEAT_BV_HI = 34;
  localparam int I_CPL_VALID = 35;
  localparam int I_CPL_POISONED = 36;
  localparam int I_CPL_MALFORMED = 37;
  localparam int I_CPL_STAMP = 38;
  localparam int I_RCPL_READY = 39;
  localparam int I_RCPL_SENT = 40;
  localparam int I_CBUF_RD_EN = 41;
  localparam int I_CBUF_RD_ROW = 42;
  localparam int I_EXT_TAG = 43;

  localparam int O_NP_RELEASE = 0;
  localparam int O_PIECE_VALID = 1;
  localparam int O_PIECE_ADDR_LO = 2;
  localparam int O_PIECE_ADDR_HI = 3;
  localparam int O_PIECE_LENGTH = 4;
  localparam int O_PIECE_FIRST_BE = 5;
  localparam int O_PIECE_LAST_BE = 6;
  localparam int O_PIECE_TAG = 7;
  localparam int O_PIECE_TC = 8;
  localparam int O_PIECE_ATTR = 9;
  localparam int O_RCPL_VALID = 10;
  localparam int O_RCPL_STATUS = 11;
  localparam int O_RCPL_BYTE_COUNT = 12;
  localparam int O_RCPL_LOWER_ADDR = 13;
  localparam int O_RCPL_RID = 14;
  localparam int O_RCPL_TAG = 15;
  localparam int O_RCPL_TC = 16;
  localparam int O_RCPL_ATTR = 17;
  localparam int O_RCPL_LENGTH = 18;
  localparam int O_RCPL_ROW = 19;
  localparam int O_RCPL_DW = 20;
  localparam int O_RCPL_POISON = 21;
  localparam int O_RCPL_CREDITS = 22;
  localparam int O_EV_CPL_VALID = 23;
  localparam int O_EV_CPL_TYPE = 24;
  localparam int O_EV_CPL_REASON = 25;
  localparam int O_EV_CPL_EPOCH = 26;
  localparam int O_EV_TIMEOUT_VALID = 27;
  localparam int O_EV_TIMEOUT_EPOCH = 28;
  localparam int O_EV_ABORT_VALID = 29;
  localparam int O_EV_ABORT_EPOCH = 30;
  localparam int O_WIN_BUSY = 31;
  localparam int O_EMPTY = 32;

  // Clock and resets
  logic clk = 1'b0;
  always #2 clk = ~clk;

  logic                             rst_n = 1'b0;
  logic                             req_rst_n = 1'b0;
  logic                             cpl_rst_n = 1'b0;

  // Forwarded reads and posted counts
  logic                             np_push_valid = 1'b0;
  logic [          `IPN_ADDR_W-1:0] np_push_addr = '0;
  logic [           `IPN_LEN_W-1:0] np_push_length = '0;
  logic [            `IPN_BE_W-1:0] np_push_first_be = '0;
  logic [            `IPN_BE_W-1:0] np_push_last_be = '0;
  logic [           `IPN_RID_W-1:0] np_push_requester_id = '0;
  logic [           `IPN_TAG_W-1:0] np_push_tag = '0;
  logic [            `IPN_TC_W-1:0] np_push_tc = '0;
  logic [          `IPN_ATTR_W-1:0] np_push_attr = '0;
  logic [           `IPN_SEQ_W-1:0] np_push_stamp = '0;
  logic                             np_push_window = 1'b0;
  logic                             np_push_epoch = 1'b0;
  wire                              np_release_valid;
  logic [           `IPN_SEQ_W-1:0] fwd_retire_count = '0;
  logic [           `IPN_SEQ_W-1:0] fwd_arrival_count = '0;
  logic [           `IPN_SEQ_W-1:0] ret_retire_count = '0;
  logic [           `IPN_SEQ_W-1:0] ret_arrival_count = '0;

  // Configuration, containment and time
  logic [          `IPN_MRRS_W-1:0] cpl_cfg_mrrs = '0;
  logic                             cpl_cfg_bus_master_en = 1'b0;
  logic                             cpl_cfg_ext_tag_en = 1'b0;
  logic [           `IPN_BUS_W-1:0] cpl_cfg_bus = '0;
  logic [        `IPN_DEVICE_W-1:0] cpl_cfg_device = '0;
  logic [           `IPN_MPS_W-1:0] req_cfg_mps = '0;
  logic                             containment = 1'b0;
  logic                             us_tick = 1'b0;
  logic [            `IPN_US_W-1:0] time_us = '0;
  logic [            `IPN_US_W-1:0] cpl_timeout_us = '0;

  // Pieces toward Y
  wire                              piece_valid;
  logic                             piece_ready = 1'b0;
  wire  [          `IPN_ADDR_W-1:0] piece_addr;
  wire  [           `IPN_LEN_W-1:0] piece_length;
  wire  [            `IPN_BE_W-1:0] piece_first_be;
  wire  [            `IPN_BE_W-1:0] piece_last_be;
  wire  [           `IPN_TAG_W-1:0] piece_tag;
  wire  [            `IPN_TC_W-1:0] piece_tc;
  wire  [          `IPN_ATTR_W-1:0] piece_attr;

  // Completions from Y's parser
  logic                             cpl_beat_valid = 1'b0;
  logic                             cpl_beat_sop = 1'b0;
  logic                             cpl_beat_eop = 1'b0;
  logic [          `IPN_DATA_W-1:0] cpl_beat_data = '0;
  logic [            `IPN_BV_W-1:0] cpl_beat_byte_valid = '0;
  logic                             cpl_valid = 1'b0;
  logic [           `IPN_HDR_W-1:0] cpl_header = '0;
  logic                             cpl_poisoned = 1'b0;
  logic                             cpl_malformed = 1'b0;
  logic [           `IPN_SEQ_W-1:0] cpl_stamp = '0;

  // Returned completions toward X
  wire                              rcpl_valid;
  logic                             rcpl_ready = 1'b0;
  wire  [    `IPN_CPL_STATUS_W-1:0] rcpl_status;
  wire  [          `IPN_BCNT_W-1:0] rcpl_byte_count;
  wire  [         `IPN_LADDR_W-1:0] rcpl_lower_addr;
  wire  [           `IPN_RID_W-1:0] rcpl_requester_id;
  wire  [           `IPN_TAG_W-1:0] rcpl_tag;
  wire  [            `IPN_TC_W-1:0] rcpl_tc;
  wire  [          `IPN_ATTR_W-1:0] rcpl_attr;
  wire  [      `IPN_RCPL_LEN_W-1:0] rcpl_length;
  wire  [      `IPN_CBUF_ROW_W-1:0] rcpl_row;
  wire  [       `IPN_DW_LANE_W-1:0] rcpl_dw;
  wire                              rcpl_poison;
  wire  [`IPN_RCPL_DATA_CRED_W-1:0] rcpl_data_credits;
  logic                             rcpl_sent = 1'b0;
  logic                             cbuf_rd_en = 1'b0;
  logic [      `IPN_CBUF_ROW_W-1:0] cbuf_rd_row = '0;
  wire  [          `IPN_DATA_W-1:0] cbuf_rd_data;

  // Events, busy and empty
  wire                              ev_cpl_valid;
  wire  [      `IPN_ERR_TYPE_W-1:0] ev_cpl_err_type;
  wire  [        `IPN_REASON_W-1:0] ev_cpl_reason;
  wire  [           `IPN_HDR_W-1:0] ev_cpl_header;
  wire                              ev_cpl_epoch;
  wire                              ev_timeout_valid;
  wire  [           `IPN_HDR_W-1:0] ev_timeout_header;
  wire                              ev_timeout_epoch;
  wire                              ev_abort_valid;
  wire  [           `IPN_HDR_W-1:0] ev_abort_header;
  wire                              ev_abort_epoch;
  wire  [         `IPN_WINDOWS-1:0] win_busy;
  wire                              empty;

  ipn_read_path #(
      .SIDE(0)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_rst_n            (req_rst_n),
      .cpl_rst_n            (cpl_rst_n),
      .np_push_valid        (np_push_valid),
      .np_push_addr         (np_push_addr),
      .np_push_length       (np_push_length),
      .np_push_first_be     (np_push_first_be),
      .np_push_last_be      (np_push_last_be),
      .np_push_requester_id (np_push_requester_id),
      .np_push_tag          (np_push_tag),
      .np_push_tc           (np_push_tc),
      .np_push_attr         (np_push_attr),
      .np_push_stamp        (np_push_stamp),
      .np_push_window       (np_push_window),
      .np_push_epoch        (np_push_epoch),
      .np_release_valid     (np_release_valid),
      .fwd_retire_count     (fwd_retire_count),
      .fwd_arrival_count    (fwd_arrival_count),
      .ret_retire_count     (ret_retire_count),
      .ret_arrival_count    (ret_arrival_count),
      .cpl_cfg_mrrs         (cpl_cfg_mrrs),
      .cpl_cfg_bus_master_en(cpl_cfg_bus_master_en),
      .cpl_cfg_ext_tag_en   (cpl_cfg_ext_tag_en),
      .cpl_cfg_bus          (cpl_cfg_bus),
      .cpl_cfg_device       (cpl_cfg_device),
      .req_cfg_mps          (req_cfg_mps),
      .containment          (containment),
      .us_tick              (us_tick),
      .time_us              (time_us),
      .cpl_timeout_us       (cpl_timeout_us),
      .piece_valid          (piece_valid),
      .piece_ready          (piece_ready),
      .piece_addr           (piece_addr),
      .piece_length         (piece_length),
      .piece_first_be       (piece_first_be),
      .piece_last_be        (piece_last_be),
      .piece_tag            (piece_tag),
      .piece_tc             (piece_tc),
      .piece_attr           (piece_attr),
      .cpl_beat_valid       (cpl_beat_valid),
      .cpl_beat_sop         (cpl_beat_sop),
      .cpl_beat_eop         (cpl_beat_eop),
      .cpl_beat_data        (cpl_beat_data),
      .cpl_beat_byte_valid  (cpl_beat_byte_valid),
      .cpl_valid            (cpl_valid),
      .cpl_header           (cpl_header),
      .cpl_poisoned         (cpl_poisoned),
      .cpl_malformed        (cpl_malformed),
      .cpl_stamp            (cpl_stamp),
      .rcpl_valid           (rcpl_valid),
      .rcpl_ready           (rcpl_ready),
      .rcpl_status          (rcpl_status),
      .rcpl_byte_count      (rcpl_byte_count),
      .rcpl_lower_addr      (rcpl_lower_addr),
      .rcpl_requester_id    (rcpl_requester_id),
      .rcpl_tag             (rcpl_tag),
      .rcpl_tc              (rcpl_tc),
      .rcpl_attr            (rcpl_attr),
      .rcpl_length          (rcpl_length),
      .rcpl_row             (rcpl_row),
      .rcpl_dw              (rcpl_dw),
      .rcpl_poison          (rcpl_poison),
      .rcpl_data_credits    (rcpl_data_credits),
      .rcpl_sent            (rcpl_sent),
      .cbuf_rd_en           (cbuf_rd_en),
      .cbuf_rd_row          (cbuf_rd_row),
      .cbuf_rd_data         (cbuf_rd_data),
      .ev_cpl_valid         (ev_cpl_valid),
      .ev_cpl_err_type      (ev_cpl_err_type),
      .ev_cpl_reason        (ev_cpl_reason),
      .ev_cpl_header        (ev_cpl_header),
      .ev_cpl_epoch         (ev_cpl_epoch),
      .ev_timeout_valid     (ev_timeout_valid),
      .ev_timeout_header    (ev_timeout_header),
      .ev_timeout_epoch     (ev_timeout_epoch),
      .ev_abort_valid       (ev_abort_valid),
      .ev_abort_header      (ev_abort_header),
      .ev_abort_epoch       (ev_abort_epoch),
      .win_busy             (win_busy),
      .empty                (empty)
  );

  int in_vec[48];
  int beat[16];
  int header[4];
  int out_vec[40];
  int rd_data[16];
  int event_header[12];

  task automatic apply_inputs();
    rst_n = in_vec[I_RST_N][0];
    req_rst_n = in_vec[I_REQ_RST_N][0];
    cpl_rst_n = in_vec[I_CPL_RST_N][0];
    np_push_valid = in_vec[I_NP_VALID][0];
    np_push_addr = {in_vec[I_NP_ADDR_HI], in_vec[I_NP_ADDR_LO]};
    np_push_length = in_vec[I_NP_LENGTH][`IPN_LEN_W-1:0];
    np_push_first_be = in_vec[I_NP_FIRST_BE][`IPN_BE_W-1:0];
    np_push_last_be = in_vec[I_NP_LAST_BE][`IPN_BE_W-1:0];
    np_push_requester_id = in_vec[I_NP_RID][`IPN_RID_W-1:0];
    np_push_tag = in_vec[I_NP_TAG][`IPN_TAG_W-1:0];
    np_push_tc = in_vec[I_NP_TC][`IPN_TC_W-1:0];
    np_push_attr = in_vec[I_NP_ATTR][`IPN_ATTR_W-1:0];
    np_push_stamp = in_vec[I_NP_STAMP][`IPN_SEQ_W-1:0];
    np_push_window = in_vec[I_NP_WINDOW][0];
    np_push_epoch = in_vec[I_NP_EPOCH][0];
    fwd_retire_count = in_vec[I_FWD_RETIRE][`IPN_SEQ_W-1:0];
    fwd_arrival_count = in_vec[I_FWD_ARRIVAL][`IPN_SEQ_W-1:0];
    ret_retire_count = in_vec[I_RET_RETIRE][`IPN_SEQ_W-1:0];
    ret_arrival_count = in_vec[I_RET_ARRIVAL][`IPN_SEQ_W-1:0];
    cpl_cfg_mrrs = in_vec[I_MRRS][`IPN_MRRS_W-1:0];
    cpl_cfg_bus_master_en = in_vec[I_BME][0];
    cpl_cfg_ext_tag_en = in_vec[I_EXT_TAG][0];
    cpl_cfg_bus = in_vec[I_BUS][`IPN_BUS_W-1:0];
    cpl_cfg_device = in_vec[I_DEVICE][`IPN_DEVICE_W-1:0];
    req_cfg_mps = in_vec[I_MPS][`IPN_MPS_W-1:0];
    containment = in_vec[I_CONTAINMENT][0];
    us_tick = in_vec[I_US_TICK][0];
    time_us = in_vec[I_TIME_US][`IPN_US_W-1:0];
    cpl_timeout_us = in_vec[I_TIMEOUT_US][`IPN_US_W-1:0];
    piece_ready = in_vec[I_PIECE_READY][0];
    cpl_beat_valid = in_vec[I_BEAT_VALID][0];
    cpl_beat_sop = in_vec[I_BEAT_SOP][0];
    cpl_beat_eop = in_vec[I_BEAT_EOP][0];
    cpl_beat_byte_valid = {in_vec[I_BEAT_BV_HI], in_vec[I_BEAT_BV_LO]};
    for (int lane = 0; lane < 16; lane++) cpl_beat_data[32*lane+:32] = beat[lane];
    cpl_valid = in_vec[I_CPL_VALID][0];
    cpl_header = {header[3], header[2], header[1], header[0]};
    cpl_poisoned = in_vec[I_CPL_POISONED][0];
    cpl_malformed = in_vec[I_CPL_MALFORMED][0];
    cpl_stamp = in_vec[I_CPL_STAMP][`IPN_SEQ_W-1:0];
    rcpl_ready = in_vec[I_RCPL_READY][0];
    rcpl_sent = in_vec[I_RCPL_SENT][0];
    cbuf_rd_en = in_vec[I_CBUF_RD_EN][0];
    cbuf_rd_row = in_vec[I_CBUF_RD_ROW][`IPN_CBUF_ROW_W-1:0];
  endtask

  task automatic sample_outputs();
    out_vec = '{default: 0};
    out_vec[O_NP_RELEASE] = int'(np_release_valid);
    out_vec[O_PIECE_VALID] = int'(piece_valid);
    out_vec[O_PIECE_ADDR_LO] = int'(piece_addr[31:0]);
    out_vec[O_PIECE_ADDR_HI] = int'(piece_addr[63:32]);
    out_vec[O_PIECE_LENGTH] = int'(piece_length);
    out_vec[O_PIECE_FIRST_BE] = int'(piece_first_be);
    out_vec[O_PIECE_LAST_BE] = int'(piece_last_be);
    out_vec[O_PIECE_TAG] = int'(piece_tag);
    out_vec[O_PIECE_TC] = int'(piece_tc);
    out_vec[O_PIECE_ATTR] = int'(piece_attr);
    out_vec[O_RCPL_VALID] = int'(rcpl_valid);
    out_vec[O_RCPL_STATUS] = int'(rcpl_status);
    out_vec[O_RCPL_BYTE_COUNT] = int'(rcpl_byte_count);
    out_vec[O_RCPL_LOWER_ADDR] = int'(rcpl_lower_addr);
    out_vec[O_RCPL_RID] = int'(rcpl_requester_id);
    out_vec[O_RCPL_TAG] = int'(rcpl_tag);
    out_vec[O_RCPL_TC] = int'(rcpl_tc);
    out_vec[O_RCPL_ATTR] = int'(rcpl_attr);
    out_vec[O_RCPL_LENGTH] = int'(rcpl_length);
    out_vec[O_RCPL_ROW] = int'(rcpl_row);
    out_vec[O_RCPL_DW] = int'(rcpl_dw);
    out_vec[O_RCPL_POISON] = int'(rcpl_poison);
    out_vec[O_RCPL_CREDITS] = int'(rcpl_data_credits);
    out_vec[O_EV_CPL_VALID] = int'(ev_cpl_valid);
    out_vec[O_EV_CPL_TYPE] = int'(ev_cpl_err_type);
    out_vec[O_EV_CPL_REASON] = int'(ev_cpl_reason);
    out_vec[O_EV_CPL_EPOCH] = int'(ev_cpl_epoch);
    out_vec[O_EV_TIMEOUT_VALID] = int'(ev_timeout_valid);
    out_vec[O_EV_TIMEOUT_EPOCH] = int'(ev_timeout_epoch);
    out_vec[O_EV_ABORT_VALID] = int'(ev_abort_valid);
    out_vec[O_EV_ABORT_EPOCH] = int'(ev_abort_epoch);
    out_vec[O_WIN_BUSY] = int'(win_busy);
    out_vec[O_EMPTY] = int'(empty);
    for (int lane = 0; lane < 16; lane++) rd_data[lane] = cbuf_rd_data[32*lane+:32];
    for (int k = 0; k < 4; k++) begin
      event_header[k]   = ev_cpl_header[32*k+:32];
      event_header[4+k] = ev_timeout_header[32*k+:32];
      event_header[8+k] = ev_abort_header[32*k+:32];
    end
  endtask

  // A completion inserted at the head as the one it counted on fails, seen through the
  // tracker's bound checker
  longint stale_inserts = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_tracker.u_checker.stale_insert_at_head) stale_inserts++;
  end

  // Inputs at the falling edge, outputs of the same cycle just after
  initial begin
    string test;
    longint cycle;
    int errors;
    int done;

    cycle = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    rp_init(test, $urandom());

    while (1) begin
      @(negedge clk);
      done = rp_drive(cycle, in_vec, beat, header);
      apply_inputs();
      #1;
      sample_outputs();
      rp_observe(cycle, in_vec, beat, header, out_vec, rd_data, event_header);
      cycle++;
      if (done != 0) break;
    end

    errors = rp_finish(out_vec);
    $display("%0d completions inserted at the head as the one they counted on failed",
             stale_inserts);
    if (test == "stale" && stale_inserts == 0) begin
      $display("ERROR no completion was inserted at the head as the one it counted on failed");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("read path test failed");
    end
    $finish;
  end

endmodule
