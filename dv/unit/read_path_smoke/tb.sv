// Smoke test of the read path: a few reads issued, completed by a simple completer and
// returned to a simple requester, with fields and data checked against the stimulus

`include "ipn_defs.vh"

module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic req_rst_n = 1'b0;
  logic cpl_rst_n = 1'b0;

  always #2 clk = ~clk;

  // Requester side
  logic                    np_push_valid = 1'b0;
  logic [ `IPN_ADDR_W-1:0] np_push_addr = '0;
  logic [  `IPN_LEN_W-1:0] np_push_length = '0;
  logic [   `IPN_BE_W-1:0] np_push_first_be = '0;
  logic [   `IPN_BE_W-1:0] np_push_last_be = '0;
  logic [  `IPN_RID_W-1:0] np_push_requester_id = '0;
  logic [`IPN_REQ_TAG_W-1:0] np_push_tag = '0;
  wire                     np_release_valid;
  logic                    rcpl_ready = 1'b0;
  logic                    rcpl_sent = 1'b0;
  logic                    cbuf_rd_en = 1'b0;
  logic [`IPN_CBUF_ROW_W-1:0] cbuf_rd_row = '0;

  // Completer side
  logic                    piece_ready = 1'b0;
  logic                    cpl_beat_valid = 1'b0;
  logic                    cpl_beat_sop = 1'b0;
  logic                    cpl_beat_eop = 1'b0;
  logic [ `IPN_DATA_W-1:0] cpl_beat_data = '0;
  logic                    cpl_valid = 1'b0;
  logic [  `IPN_HDR_W-1:0] cpl_header = '0;
  logic                    cpl_poisoned = 1'b0;
  logic                    containment = 1'b0;
  bit                      hold_answers = 1'b0;
  wire  [`IPN_US_W-1:0]    time_us;

  wire                     piece_valid;
  wire [ `IPN_ADDR_W-1:0]  piece_addr;
  wire [  `IPN_LEN_W-1:0]  piece_length;
  wire [   `IPN_BE_W-1:0]  piece_first_be;
  wire [   `IPN_BE_W-1:0]  piece_last_be;
  wire [  `IPN_TAG_W-1:0]  piece_tag;
  wire [   `IPN_TC_W-1:0]  piece_tc;
  wire [ `IPN_ATTR_W-1:0]  piece_attr;
  wire                                rcpl_valid;
  wire [   `IPN_CPL_STATUS_W-1:0]     rcpl_status;
  wire [         `IPN_BCNT_W-1:0]     rcpl_byte_count;
  wire [        `IPN_LADDR_W-1:0]     rcpl_lower_addr;
  wire [          `IPN_RID_W-1:0]     rcpl_requester_id;
  wire [      `IPN_REQ_TAG_W-1:0]     rcpl_tag;
  wire [           `IPN_TC_W-1:0]     rcpl_tc;
  wire [         `IPN_ATTR_W-1:0]     rcpl_attr;
  wire [     `IPN_RCPL_LEN_W-1:0]     rcpl_length;
  wire [     `IPN_CBUF_ROW_W-1:0]     rcpl_row;
  wire [      `IPN_DW_LANE_W-1:0]     rcpl_dw;
  wire                                rcpl_poison;
  wire [`IPN_RCPL_DATA_CRED_W-1:0]    rcpl_data_credits;
  wire [         `IPN_DATA_W-1:0]     cbuf_rd_data;
  wire                                ev_cpl_valid;
  wire [`IPN_ERR_TYPE_W-1:0]          ev_cpl_err_type;
  wire [  `IPN_REASON_W-1:0]          ev_cpl_reason;
  wire [     `IPN_HDR_W-1:0]          ev_cpl_header;
  wire                                ev_cpl_epoch;
  wire                                ev_timeout_valid;
  wire [     `IPN_HDR_W-1:0]          ev_timeout_header;
  wire                                ev_timeout_epoch;
  wire                                ev_abort_valid;
  wire [     `IPN_HDR_W-1:0]          ev_abort_header;
  wire                                ev_abort_epoch;
  wire [   `IPN_WINDOWS-1:0]          win_busy;
  wire                                empty;

  localparam logic [7:0] Bus = 8'h12;
  localparam logic [4:0] Device = 5'h03;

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
      .np_push_tc           (3'd0),
      .np_push_attr         (3'd0),
      .np_push_stamp        (8'd0),
      .np_push_window       (1'b0),
      .np_push_epoch        (1'b0),
      .np_release_valid     (np_release_valid),
      .fwd_retire_count     (8'd0),
      .fwd_arrival_count    (8'd0),
      .ret_retire_count     (8'd0),
      .ret_arrival_count    (8'd0),
      .cpl_cfg_mrrs         (3'd2),
      .cpl_cfg_bus_master_en(1'b1),
      .cpl_cfg_ext_tag_en   (1'b1),
      .cpl_cfg_bus          (Bus),
      .cpl_cfg_device       (Device),
      .req_cfg_mps          (`IPN_MPS_256),
      .containment          (containment),
      .us_tick              (1'b0),
      .time_us              (time_us),
      .cpl_timeout_us       (16'd50),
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
      .cpl_beat_byte_valid  ({`IPN_BV_W{1'b1}}),
      .cpl_valid            (cpl_valid),
      .cpl_header           (cpl_header),
      .cpl_poisoned         (cpl_poisoned),
      .cpl_malformed        (1'b0),
      .cpl_stamp            (8'd0),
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

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_equal(input string what, input longint seen, input longint wanted);
    checks++;
    if (seen != wanted) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, wanted));
  endtask

  // Memory of the completer: one DW per address
  function automatic logic [31:0] memory_dw(input longint byte_addr);
    return {byte_addr[31:2], 2'b00} ^ 32'h5A3C_0000;
  endfunction

  function automatic int first_enabled(input logic [3:0] be);
    for (int b = 0; b < 4; b++) if (be[b]) return b;
    return 0;
  endfunction

  function automatic int last_enabled(input logic [3:0] be);
    for (int b = 3; b >= 0; b--) if (be[b]) return b;
    return 0;
  endfunction

  // Bytes of a read as the PCI Express Base Specification, section 2.2.9, counts them
  function automatic int read_bytes(input int dws, input logic [3:0] first_be,
                                    input logic [3:0] last_be);
    if (dws == 1) return (first_be == 0) ? 1 : last_enabled(first_be) - first_enabled(first_be) + 1;
    return dws * 4 - first_enabled(first_be) - 3 + last_enabled(last_be);
  endfunction

  // Requests the test expects back, in order. The completer's answer is chosen by address
  // bits 31:28 of each piece: 1 data, 2 UR, 3 silent until the timeout, 4 poisoned data,
  // 5 UR for the piece starting in the second 512-byte block and data for the others.
  typedef struct {
    longint addr;
    int dws;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [15:0] requester;
    logic [9:0] tag;
  } read_t;

  read_t returns[$];
  int pieces_expected = 0;
  int timeouts_expected = 0;
  int aborts_expected = 0;
  logic [9:0] abort_tags[$];
  int cpl_events_expected = 0;
  int timeouts_seen = 0;
  int aborts_seen = 0;
  int cpl_events_seen = 0;
  logic [`IPN_US_W+1:0] time_count = '0;

  // Pieces of a read at Max Read Request Size 512
  function automatic int piece_count(input read_t read);
    longint last = read.addr + 4 * read.dws - 1;
    return int'(last / 512 - read.addr / 512) + 1;
  endfunction

  function automatic int mode_of(input longint addr);
    return int'(addr[31:28]);
  endfunction

  // Sends one read into the queue
  task automatic push_read(input read_t read);
    @(negedge clk);
    np_push_valid        = 1'b1;
    np_push_addr         = read.addr;
    np_push_length       = read.dws[`IPN_LEN_W-1:0];
    np_push_first_be     = read.first_be;
    np_push_last_be      = read.last_be;
    np_push_requester_id = read.requester;
    np_push_tag          = read.tag;
    @(negedge clk);
    np_push_valid = 1'b0;
    if (mode_of(read.addr) != 6) returns.push_back(read);
    if (mode_of(read.addr) == 7) begin
      aborts_expected++;
      abort_tags.push_back(read.tag);
    end
    pieces_expected += piece_count(read);
    if (mode_of(read.addr) == 3) begin
      timeouts_expected += piece_count(read);
      aborts_expected++;
      abort_tags.push_back(read.tag);
      cpl_events_expected += piece_count(read);
    end
  endtask

  // Completer
  typedef struct {
    longint addr;
    int dws;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [7:0] tag;
  } piece_t;

  piece_t pieces[$];
  piece_t late[$];
  piece_t held[$];
  int pieces_seen = 0;
  int late_sent = 0;

  always @(posedge clk) begin
    if (piece_valid && piece_ready) begin
      piece_t piece;
      piece.addr = piece_addr;
      piece.dws = (piece_length == 0) ? 1024 : piece_length;
      piece.first_be = piece_first_be;
      piece.last_be = piece_last_be;
      piece.tag = piece_tag;
      pieces.push_back(piece);
      pieces_seen++;
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      piece_ready = piece_valid && $urandom_range(0, 1);
    end
  end

  // Records follow their end beat by one or two cycles, in order, as the parser's do
  typedef struct {
    int due;
    logic [`IPN_HDR_W-1:0] header;
    bit poisoned;
  } record_t;

  record_t records[$];
  int last_due = 0;

  initial begin
    forever begin
      @(negedge clk);
      cpl_valid    = 1'b0;
      cpl_poisoned = 1'b0;
      if (records.size() != 0 && records[0].due <= cycle) begin
        automatic record_t record = records.pop_front();
        cpl_valid    = 1'b1;
        cpl_header   = record.header;
        cpl_poisoned = record.poisoned;
      end
    end
  end

  // Beats of one completion, back to back with the previous one
  task automatic send_cpl(input logic [2:0] status, input int byte_count, input int lower_addr,
                          input logic [7:0] tag, input longint data_addr, input int dws,
                          input bit poisoned);
    logic [31:0] dw[$];
    int beats;
    record_t record;
    dw.push_back({(dws == 0) ? 3'b000 : 3'b010, 5'b01010, 14'd0, dws[9:0]});
    dw.push_back({16'h0077, status, 1'b0, byte_count[11:0]});
    dw.push_back({Bus, Device, 3'b000, tag, 1'b0, lower_addr[6:0]});
    for (int i = 0; i < dws; i++) dw.push_back(memory_dw(data_addr + 4 * i));
    beats = (dw.size() + 15) / 16;
    for (int b = 0; b < beats; b++) begin
      cpl_beat_valid = 1'b1;
      cpl_beat_sop   = (b == 0);
      cpl_beat_eop   = (b == beats - 1);
      cpl_beat_data  = '0;
      for (int l = 0; l < 16; l++) begin
        if (16 * b + l < dw.size()) cpl_beat_data[32*l+:32] = dw[16*b+l];
      end
      @(negedge clk);
    end
    cpl_beat_valid = 1'b0;
    record.due = cycle + $urandom_range(0, 1);
    if (record.due <= last_due) record.due = last_due + 1;
    last_due = record.due;
    record.header = {32'd0, dw[2], dw[1], dw[0]};
    record.poisoned = poisoned;
    records.push_back(record);
  endtask

  // Pieces being answered, in chunks that end at 64 or 128-byte boundaries, picked at random
  typedef struct {
    piece_t piece;
    longint start;
    longint dw_addr;
    int bytes;
  } answer_t;

  answer_t answers[$];

  // End of the data sent in order for the UR read before its UR went out, which is as far
  // as its returned data may reach
  longint prefix_limit = -1;

  task automatic answer_next(input int index);
    answer_t answer = answers[index];
    longint end_addr = answer.piece.addr + 4 * answer.piece.dws;
    int mode = mode_of(answer.piece.addr);
    longint step = $urandom_range(0, 1) ? 64 : 128;
    longint chunk_end = ((answer.dw_addr / step) + 1) * step;
    int dws;
    if (mode == 2 || (mode == 5 && answer.piece.addr[9])) begin
      if (mode == 5) begin
        prefix_limit = answer.piece.addr;
        foreach (answers[i]) begin
          if (mode_of(answers[i].piece.addr) == 5 && answers[i].piece.addr < answer.piece.addr &&
              answers[i].dw_addr < prefix_limit)
            prefix_limit = answers[i].dw_addr;
        end
      end
      answers.delete(index);
      send_cpl(`IPN_CPL_UR, answer.bytes, answer.start[6:0], answer.piece.tag, 0, 0, 1'b0);
      return;
    end
    if (chunk_end > end_addr) chunk_end = end_addr;
    dws = (chunk_end - answer.dw_addr) / 4;
    if (mode == 4 || mode == 7) cpl_events_expected++;
    if (chunk_end == end_addr) begin
      answers.delete(index);
    end else begin
      answers[index].bytes = answer.bytes - (chunk_end - answer.start);
      answers[index].start = chunk_end;
      answers[index].dw_addr = chunk_end;
    end
    send_cpl(`IPN_CPL_SC, answer.bytes, answer.start[6:0], answer.piece.tag, answer.dw_addr, dws,
             mode == 4);
  endtask

  function automatic answer_t new_answer(input piece_t piece);
    answer_t answer;
    answer.piece = piece;
    answer.start = piece.addr + first_enabled(piece.first_be);
    answer.dw_addr = piece.addr;
    answer.bytes = read_bytes(piece.dws, piece.first_be, piece.last_be);
    return answer;
  endfunction

  initial begin
    @(negedge clk);
    forever begin
      while (pieces.size() != 0) begin
        automatic piece_t piece = pieces.pop_front();
        if (mode_of(piece.addr) == 3) late.push_back(piece);
        else if (mode_of(piece.addr) >= 6) held.push_back(piece);
        else answers.push_back(new_answer(piece));
      end
      while (!hold_answers && held.size() != 0) answers.push_back(new_answer(held.pop_front()));
      if (late.size() != 0 && timeouts_seen > late_sent) begin
        // The tag now waits in quarantine, so this answer is unexpected
        answers.push_back(new_answer(late.pop_front()));
        late_sent++;
      end
      if (answers.size() != 0) begin
        answer_next($urandom_range(0, answers.size() - 1));
      end else begin
        @(negedge clk);
      end
    end
  end

  // Requester: takes each returned completion, reads its rows and checks it
  longint expect_addr = 0;
  int expect_left = 0;
  int cpls_seen = 0;

  task automatic take_return();
    logic [`IPN_CBUF_ROW_W-1:0] row;
    int lane;
    read_t read;
    int dws;
    int mode;
    longint first_dw_addr;
    longint fail_at;
    read = returns[0];
    mode = mode_of(read.addr);
    if (expect_left == 0) begin
      expect_addr = read.addr + first_enabled(read.first_be);
      expect_left = read_bytes(read.dws, read.first_be, read.last_be);
    end
    fail_at = (mode == 2 || mode == 3 || mode == 7) ? expect_addr : (mode == 5) ? (read.addr / 512 + 1) * 512 : -1;
    // The UR comes early when data before it was still on its way as it went out
    if (mode == 5 && rcpl_status == `IPN_CPL_UR && prefix_limit >= 0 && expect_addr <= prefix_limit)
      fail_at = expect_addr;
    expect_equal("requester ID", rcpl_requester_id, read.requester);
    expect_equal("tag", rcpl_tag, read.tag);
    expect_equal("byte count", rcpl_byte_count, expect_left % 4096);
    expect_equal("lower address", rcpl_lower_addr, expect_addr & 'h7F);
    if (expect_addr == fail_at) begin
      expect_equal("status", rcpl_status, (mode == 3 || mode == 7) ? `IPN_CPL_CA : `IPN_CPL_UR);
      expect_equal("length", rcpl_length, 0);
      dws = 0;
    end else begin
      longint end_addr;
      longint read_end = read.addr + 4 * read.dws;
      expect_equal("status", rcpl_status, `IPN_CPL_SC);
      expect_equal("poison", rcpl_poison, mode == 4);
      dws = rcpl_length;
      first_dw_addr = expect_addr & ~longint'(3);
      end_addr = first_dw_addr + 4 * dws;
      checks++;
      if (dws == 0 || dws > 64) fail($sformatf("length %0d", dws));
      if (end_addr != read_end && end_addr % 128 != 0) fail("completion ends off a 128-byte boundary");
      if (fail_at >= 0 && end_addr > fail_at) fail("data returned past the failed piece");
      if (mode == 5 && prefix_limit >= 0 && end_addr > prefix_limit)
        fail("data returned that arrived after its read had ended");
      expect_equal("data credits", rcpl_data_credits, (dws + 3) / 4);
    end
    row  = rcpl_row;
    lane = rcpl_dw;
    // Accept, then read the rows one per cycle
    @(negedge clk);
    rcpl_ready = 1'b0;
    for (int i = 0; i < dws; i++) begin
      if (i == 0 || lane == 0) begin
        cbuf_rd_en  = 1'b1;
        cbuf_rd_row = row;
        @(negedge clk);
        cbuf_rd_en = 1'b0;
      end
      expect_equal($sformatf("data DW %0d", i), cbuf_rd_data[32*lane+:32],
                   memory_dw(first_dw_addr + 4 * i));
      lane = lane + 1;
      if (lane == 16) begin
        lane = 0;
        row  = row + 1'b1;
      end
    end
    rcpl_sent = 1'b1;
    @(negedge clk);
    rcpl_sent = 1'b0;
    cpls_seen++;
    if (dws == 0) begin
      expect_left = 0;
    end else begin
      expect_left -= (first_dw_addr + 4 * dws) - expect_addr;
      expect_addr = first_dw_addr + 4 * dws;
      if (first_dw_addr + 4 * dws >= read.addr + 4 * read.dws) expect_left = 0;
    end
    if (expect_left == 0) void'(returns.pop_front());
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rcpl_valid && returns.size() != 0) begin
        rcpl_ready = 1'b1;
        take_return();
      end else if (rcpl_valid) begin
        fail("completion returned with no read outstanding");
      end
    end
  end

  // Events
  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_timeout_valid) begin
        timeouts_seen++;
        checks++;
        if (ev_timeout_header[31:24] != 8'h00 || ev_timeout_header[63:48] != {Bus, Device, 3'b000})
          fail("timeout header");
      end
      if (ev_abort_valid) begin
        aborts_seen++;
        checks++;
        if (ev_abort_header[47:45] != `IPN_CPL_CA) fail("abort header status");
        // T9 and T8 in DW0, Tag[7:0] in DW2
        if (abort_tags.size() == 0) fail("abort without a read that expects one");
        else if ({ev_abort_header[23], ev_abort_header[19], ev_abort_header[79:72]} !=
                 abort_tags.pop_front())
          fail("abort header tag");
      end
      if (ev_cpl_valid) begin
        cpl_events_seen++;
      end
    end
  end

  // Microseconds: one every four cycles
  always @(posedge clk) begin
    time_count <= time_count + 1'b1;
  end
  assign time_us = time_count[`IPN_US_W+1:2];

  task automatic wait_idle();
    fork
      begin
        wait (returns.size() == 0 && late.size() == 0 && answers.size() == 0 &&
              held.size() == 0 && pieces.size() == 0);
        repeat (40) @(negedge clk);
      end
      begin
        repeat (20000) @(negedge clk);
        fail("timed out waiting for the returns");
      end
    join_any
    disable fork;
  endtask

  initial begin
    read_t read;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    req_rst_n = 1'b1;
    cpl_rst_n = 1'b1;
    repeat (8) @(negedge clk);

    // 256 bytes from an address 64 bytes into a 128-byte block
    read = '{addr: 64'h0000_0000_1000_1040, dws: 64, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0100, tag: 10'h021};
    push_read(read);
    // Unaligned start and end bytes over three pieces
    read = '{addr: 64'h0000_0001_1000_0384, dws: 160, first_be: 4'hC, last_be: 4'h3,
             requester: 16'h0101, tag: 10'h122};
    push_read(read);
    // Two DWs answered UR
    read = '{addr: 64'h0000_0000_2000_0008, dws: 2, first_be: 4'hE, last_be: 4'h1,
             requester: 16'h0102, tag: 10'h223};
    push_read(read);
    // One DW
    read = '{addr: 64'h0000_0000_1000_0ffc, dws: 1, first_be: 4'h6, last_be: 4'h0,
             requester: 16'h0103, tag: 10'h324};
    push_read(read);
    // Poisoned data
    read = '{addr: 64'h0000_0000_4000_0100, dws: 48, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0104, tag: 10'h025};
    push_read(read);
    // Three pieces, the second answered UR and the third an orphan
    read = '{addr: 64'h0000_0000_5000_0100, dws: 256, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0105, tag: 10'h126};
    push_read(read);
    // Two pieces that time out, then more data behind them
    read = '{addr: 64'h0000_0000_3000_01c0, dws: 32, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0106, tag: 10'h227};
    push_read(read);
    read = '{addr: 64'h0000_0000_1000_2000, dws: 8, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0107, tag: 10'h328};
    push_read(read);

    wait_idle();

    // A reset of X while a read waits for its data: the data is dropped quietly
    hold_answers = 1'b1;
    read = '{addr: 64'h0000_0000_6000_0040, dws: 200, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0108, tag: 10'h029};
    push_read(read);
    wait (pieces_seen == pieces_expected);
    @(negedge clk);
    req_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    req_rst_n = 1'b1;
    hold_answers = 1'b0;
    wait_idle();
    expect_equal("empty after the reset of X", empty, 1);

    // Containment while a read waits: CA from the bridge, and its answers are unexpected
    hold_answers = 1'b1;
    read = '{addr: 64'h0000_0000_7000_0200, dws: 64, first_be: 4'hF, last_be: 4'hF,
             requester: 16'h0109, tag: 10'h32A};
    push_read(read);
    wait (pieces_seen == pieces_expected);
    repeat (3) @(negedge clk);
    containment = 1'b1;
    repeat (20) @(negedge clk);
    containment = 1'b0;
    hold_answers = 1'b0;
    read = '{addr: 64'h0000_0000_1000_3004, dws: 33, first_be: 4'hF, last_be: 4'h1,
             requester: 16'h010A, tag: 10'h12B};
    push_read(read);
    wait_idle();

    expect_equal("pieces issued", pieces_seen, pieces_expected);
    expect_equal("timeouts", timeouts_seen, timeouts_expected);
    expect_equal("aborts", aborts_seen, aborts_expected);
    expect_equal("completion events", cpl_events_seen, cpl_events_expected);
    expect_equal("empty", empty, 1);
    expect_equal("window busy", win_busy, 0);
    $display("completions returned %0d, checks %0d", cpls_seen, checks);
    if (errors == 0 && checks > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("read path smoke test failed");
    end
    $finish;
  end

endmodule
