// Completion check proof: a completion that passes never takes a piece past its byte count

`include "ipn_defs.vh"

module ipn_cpl_bytes_harness #(
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1,
    localparam integer CtxDepth = 8,
    localparam integer CtxW = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [   `IPN_BUS_W-1:0] cfg_bus,
    input wire [`IPN_DEVICE_W-1:0] cfg_device,

    input wire                   beat_valid,
    input wire                   beat_sop,
    input wire                   beat_eop,
    input wire [`IPN_DATA_W-1:0] beat_data,

    input wire                    lookup_hit,
    input wire [`IPN_PIECE_W-1:0] lookup_piece,

    input wire                         piece_waiting,
    input wire [   `IPN_GRANULE_W-1:0] piece_granule,
    input wire [`IPN_GRANULE_DW_W-1:0] piece_addr_dw,
    input wire [                  1:0] piece_first_byte,
    input wire [         `IPN_LEN_W:0] piece_length,
    input wire [ `IPN_REQ_BYTES_W-1:0] piece_bytes,
    input wire [ `IPN_REQ_BYTES_W-1:0] piece_received,

    input wire                        commit_valid,
    input wire                        commit_pass,
    input wire [    `IPN_PIECE_W-1:0] commit_piece,
    input wire                        commit_data,
    input wire                        commit_complete,
    input wire [`IPN_REQ_BYTES_W-1:0] commit_received,

    input wire [                CtxDepth-1:0] eligible,
    input wire [                CtxDepth-1:0] ctx_final,
    input wire [CtxDepth*`IPN_REQ_BYTES_W-1:0] ctx_next_bytes,
    input wire [CtxDepth*`IPN_REQ_BYTES_W-1:0] ctx_expected,
    input wire [                   CtxW-1:0] head_next
);

  localparam integer BytesW = `IPN_REQ_BYTES_W;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  // Bytes of a piece as the splitter issues it: from its first enabled byte to its last,
  // so at most three bytes short of its whole DWs at the end
  function automatic piece_bytes_ok(input reg [1:0] first_byte, input reg [`IPN_LEN_W:0] length,
                                     input reg [BytesW-1:0] bytes);
    reg [BytesW+1:0] span;
    begin
      span = {length, 2'b00} - {{BytesW{1'b0}}, first_byte};
      piece_bytes_ok = (length != 0) && (length <= 1024) && (bytes != 0) &&
          ({2'b00, bytes} <= span) && ({2'b00, bytes} + 3 >= span);
    end
  endfunction

  // The piece read and a commit forwarded into it are as the tracker keeps them: never
  // past the byte count. This is the property itself, taken for the earlier completions.
  always @* begin
    assume (piece_bytes_ok(piece_first_byte, piece_length, piece_bytes));
    assume (piece_received <= piece_bytes);
    if (commit_valid && commit_pass && commit_data) begin
      assume (commit_received <= piece_bytes);
    end
  end

  // Stage-2 piece fields
  wire [BytesW-1:0] first_byte = {{(BytesW - 2) {1'b0}}, dut.s2_first_byte_reg};
  wire [BytesW-1:0] bytes = dut.s2_bytes_reg;
  wire [BytesW-1:0] piece_end = first_byte + bytes;

  // Pending completions of the piece that passed their own check: each keeps the byte it
  // ends at and the bytes left behind it, which add up to the piece's end
  integer i;
  reg contexts_ok;
  reg [BytesW-1:0] next_byte;
  reg [BytesW-1:0] expected;

  always @* begin
    contexts_ok = 1'b1;
    for (i = 0; i < CtxDepth; i = i + 1) begin
      next_byte = ctx_next_bytes[i*BytesW+:BytesW];
      expected  = ctx_expected[i*BytesW+:BytesW];
      if (eligible[i] && !((next_byte >= first_byte) && (next_byte <= piece_end) &&
                           (next_byte + expected == piece_end))) begin
        contexts_ok = 1'b0;
      end
    end
    if (dut.s2_valid_reg && dut.s2_sop_reg) begin
      assume (contexts_ok);
    end
  end

  // The stage-2 fields have no reset, so they count once a start beat has loaded them
  reg loaded_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg <= 1'b0;
    end else if (dut.s1_valid_reg && dut.s1_sop_reg) begin
      loaded_reg <= 1'b1;
    end
  end

  wire s2_fields_ok = piece_bytes_ok(dut.s2_first_byte_reg, dut.s2_length_reg, bytes) &&
      (dut.s2_received_reg <= bytes);

  wire [BytesW-1:0] new_received;
  wire [BytesW-1:0] new_next_byte;
  wire [BytesW-1:0] new_expected;
  wire s2_ok;

  always @(posedge clk) begin
    if (rst_n) begin
      if (INVARIANTS != 0) begin
        assert (!loaded_reg || s2_fields_ok);
        assert (!(dut.s2_valid_reg && dut.s2_sop_reg) || loaded_reg);
      end
      // A passing completion stays inside the piece and leaves its count consistent
      if (dut.s2_valid_reg && dut.s2_sop_reg && s2_ok) begin
        a_bytes_not_overrun : assert ((new_received <= bytes) &&
                                      (new_next_byte == first_byte + new_received) &&
                                      (new_next_byte + new_expected == piece_end));
      end
    end
  end

  ipn_cpl_check #(
      .CTX_DEPTH(CtxDepth),
      .CTX_W    (CtxW)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_bus         (cfg_bus),
      .cfg_device      (cfg_device),
      .beat_valid      (beat_valid),
      .beat_sop        (beat_sop),
      .beat_eop        (beat_eop),
      .beat_data       (beat_data),
      .lookup_valid    (),
      .lookup_tag      (),
      .lookup_hit      (lookup_hit),
      .lookup_piece    (lookup_piece),
      .piece_index     (),
      .piece_waiting   (piece_waiting),
      .piece_granule   (piece_granule),
      .piece_addr_dw   (piece_addr_dw),
      .piece_first_byte(piece_first_byte),
      .piece_length    (piece_length),
      .piece_bytes     (piece_bytes),
      .piece_received  (piece_received),
      .commit_valid    (commit_valid),
      .commit_pass     (commit_pass),
      .commit_piece    (commit_piece),
      .commit_data     (commit_data),
      .commit_complete (commit_complete),
      .commit_received (commit_received),
      .eligible        (eligible),
      .ctx_final       (ctx_final),
      .ctx_next_bytes  (ctx_next_bytes),
      .ctx_expected    (ctx_expected),
      .head_next       (head_next),
      .s1_start        (),
      .s2_valid        (),
      .s2_sop          (),
      .s2_eop          (),
      .s2_data         (),
      .s2_tag          (),
      .s2_piece        (),
      .s2_with_data    (),
      .s2_status       (),
      .s2_ok           (s2_ok),
      .s2_final        (),
      .s2_new_received (new_received),
      .s2_new_next_byte(new_next_byte),
      .s2_new_expected (new_expected),
      .s2_row_lo       (),
      .s2_row_hi       (),
      .s2_chained      (),
      .s2_base         (),
      .rotate          (),
      .first_row       (),
      .first_wraps     (),
      .last_rel        ()
  );

endmodule
