// Posted queue state of one direction, published to ipn_cov_pkg by egress port

`include "ipn_defs.vh"

module ipn_cov_dir #(
    parameter integer SIDE = `IPN_SIDE_ID_HOST
) (
    input wire                        dropping,
    input wire [   `IPN_PQ_ENTRY_W:0] entries_used,
    input wire [      `IPN_SEQ_W-1:0] retire_count,
    input wire [ `IPN_PQ_ENTRIES-1:0] written,
    input wire [`IPN_PREC_KIND_W-1:0] kind[`IPN_PQ_ENTRIES]
);

  // A forwarded write's record between the retire count and the arrival count
  logic                       writes_queued;
  logic [`IPN_PQ_ENTRY_W-1:0] offset;

  always_comb begin
    writes_queued = 1'b0;
    for (int entry = 0; entry < `IPN_PQ_ENTRIES; entry++) begin
      offset = `IPN_PQ_ENTRY_W'(entry) - retire_count[`IPN_PQ_ENTRY_W-1:0];
      if ({1'b0, offset} < entries_used && written[entry] &&
          kind[entry] == `IPN_PREC_FORWARD) begin
        writes_queued = 1'b1;
      end
    end
    writes_queued = writes_queued && !dropping;
  end

  // This direction's queue feeds the other port. Written from always @*, as in
  // ipn_cov_read_path, because the package gives the flags an initial value.
  if (SIDE == `IPN_SIDE_ID_HOST) begin : g_to_secure
    always @* ipn_cov_pkg::to_secure_writes_queued = writes_queued;
  end else begin : g_to_host
    always @* ipn_cov_pkg::to_host_writes_queued = writes_queued;
  end

endmodule

bind ipn_dir ipn_cov_dir #(
    .SIDE(SIDE)
) u_cov (
    .dropping    (u_posted_queue.dropping),
    .entries_used(u_posted_queue.entries_used_reg),
    .retire_count(u_posted_queue.retire_count_reg),
    .written     (u_posted_queue.entry_written_reg),
    .kind        (u_posted_queue.entry_kind_reg)
);
