// Tracker state of one read path, published to ipn_cov_pkg by requester port

`include "ipn_defs.vh"

module ipn_cov_read_path #(
    parameter integer SIDE = `IPN_SIDE_ID_HOST
) (
    input wire [     `IPN_PIECES-1:0] waiting,
    input wire [     `IPN_PIECES-1:0] ended,
    input wire [     `IPN_PIECES-1:0] orphan,
    input wire [     `IPN_PIECES-1:0] window,
    input wire [`IPN_REQ_BYTES_W-1:0] received[`IPN_PIECES],
    input wire [`IPN_REQ_BYTES_W-1:0] bytes   [`IPN_PIECES]
);

  // Windows with a piece that the drain counts and that has part of its data
  logic [`IPN_WINDOWS-1:0] half_windows;

  always_comb begin
    half_windows = '0;
    for (int piece = 0; piece < `IPN_PIECES; piece++) begin
      if (waiting[piece] && !ended[piece] && !orphan[piece] && received[piece] != 0 &&
          received[piece] < bytes[piece]) begin
        half_windows[window[piece]] = 1'b1;
      end
    end
  end

  // The package gives these an initial value for the no-read build, so they are written
  // from always @*, which unlike always_comb may share a variable with its initializer
  if (SIDE == `IPN_SIDE_ID_HOST) begin : g_host
    always @* ipn_cov_pkg::host_half_windows = half_windows;
    always @* ipn_cov_pkg::host_reads_waiting = |waiting;
  end else begin : g_secure
    always @* ipn_cov_pkg::secure_half_windows = half_windows;
    always @* ipn_cov_pkg::secure_reads_waiting = |waiting;
  end

endmodule

bind ipn_read_path ipn_cov_read_path #(
    .SIDE(SIDE)
) u_cov (
    .waiting (u_tracker.u_table.waiting_reg),
    .ended   (u_tracker.u_table.ended_reg),
    .orphan  (u_tracker.u_table.orphan_reg),
    .window  (u_tracker.u_table.window_reg),
    .received(u_tracker.u_table.received_reg),
    .bytes   (u_tracker.u_table.bytes_reg)
);
