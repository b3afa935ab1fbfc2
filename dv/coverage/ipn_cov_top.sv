// Cover points bound into ipn_top: resets and MPS changes against the commit state

`include "ipn_defs.vh"

module ipn_cov_top (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  host_rst_n,
    input wire                  secure_rst_n,
    input wire [`IPN_MPS_W-1:0] host_cfg_mps,
    input wire [`IPN_MPS_W-1:0] secure_cfg_mps
);

  // Commit states, as in ipn_commit_seq
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateCheck = 3'd1;
  localparam logic [2:0] StateHold = 3'd2;
  localparam logic [2:0] StateDrain = 3'd3;
  localparam logic [2:0] StateCopy = 3'd4;
  localparam logic [2:0] StateFlip = 3'd5;
  localparam logic [2:0] StateFilter = 3'd6;

  wire [2:0] state = ipn_cov_pkg::commit_state;

  // The state counts only once a commit has started after reset, because the random start
  // puts the sequencer in any state during the first reset
  logic active_reg = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) active_reg <= 1'b0;
    else if (state == StateCheck) active_reg <= 1'b1;
  end

  // A port reset counts only outside a global reset
  wire global_reset = active_reg && !rst_n;
  wire host_reset = active_reg && rst_n && !host_rst_n;
  wire secure_reset = active_reg && rst_n && !secure_rst_n;

  reset_global_in_check: cover property (@(posedge clk) global_reset && state == StateCheck);
  reset_global_in_hold: cover property (@(posedge clk) global_reset && state == StateHold);
  reset_global_in_drain: cover property (@(posedge clk) global_reset && state == StateDrain);
  reset_global_in_filter: cover property (@(posedge clk) global_reset && state == StateFilter);
  reset_global_in_copy: cover property (@(posedge clk) global_reset && state == StateCopy);
  reset_global_in_flip: cover property (@(posedge clk) global_reset && state == StateFlip);

  reset_host_in_check: cover property (@(posedge clk) host_reset && state == StateCheck);
  reset_host_in_hold: cover property (@(posedge clk) host_reset && state == StateHold);
  reset_host_in_drain: cover property (@(posedge clk) host_reset && state == StateDrain);
  reset_host_in_filter: cover property (@(posedge clk) host_reset && state == StateFilter);
  reset_host_in_copy: cover property (@(posedge clk) host_reset && state == StateCopy);
  reset_host_in_flip: cover property (@(posedge clk) host_reset && state == StateFlip);

  reset_secure_in_check: cover property (@(posedge clk) secure_reset && state == StateCheck);
  reset_secure_in_hold: cover property (@(posedge clk) secure_reset && state == StateHold);
  reset_secure_in_drain: cover property (@(posedge clk) secure_reset && state == StateDrain);
  reset_secure_in_filter: cover property (@(posedge clk) secure_reset && state == StateFilter);
  reset_secure_in_copy: cover property (@(posedge clk) secure_reset && state == StateCopy);
  reset_secure_in_flip: cover property (@(posedge clk) secure_reset && state == StateFlip);

  // MPS encodings grow with the size, so a smaller code is a smaller MPS
  logic [`IPN_MPS_W-1:0] host_mps_reg;
  logic [`IPN_MPS_W-1:0] secure_mps_reg;
  logic                  mps_seen_reg = 1'b0;

  always_ff @(posedge clk) begin
    host_mps_reg   <= host_cfg_mps;
    secure_mps_reg <= secure_cfg_mps;
    mps_seen_reg   <= 1'b1;
  end

  egress_mps_shrinks_in_commit: cover property (
      @(posedge clk) rst_n && active_reg && mps_seen_reg && state != StateIdle &&
      (host_cfg_mps < host_mps_reg || secure_cfg_mps < secure_mps_reg));

  // The same drop with forwarded writes waiting in the queue toward that port
  wire host_shrinks = host_cfg_mps < host_mps_reg && ipn_cov_pkg::to_host_writes_queued;
  wire secure_shrinks = secure_cfg_mps < secure_mps_reg && ipn_cov_pkg::to_secure_writes_queued;
  wire shrink_queued = rst_n && mps_seen_reg && state != StateIdle &&
      (host_shrinks || secure_shrinks);

  mps_shrink_commit_queued: cover property (@(posedge clk) shrink_queued);

  always @(posedge clk) begin
    if (shrink_queued) ipn_cov_pkg::mps_shrink_commit_queued++;
  end

endmodule

bind ipn_top ipn_cov_top u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_rst_n    (host_rst_n),
    .secure_rst_n  (secure_rst_n),
    .host_cfg_mps  (host_cfg_mps),
    .secure_cfg_mps(secure_cfg_mps)
);
