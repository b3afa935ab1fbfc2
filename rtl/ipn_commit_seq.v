// Commit sequencer.
// A commit checks the shadow set against the lock, holds new non-posted requests to the
// windows it changes, waits until their reads have drained, has the shadow copied into
// the inactive live bank and flips the epoch. Posted writes are never held here, because
// a held write stops the partner's posted credits and with them the completions the
// drain waits for. Entering one-way mode also waits for both read paths, filters the
// future receiver's posted requests and waits until the queue toward the new sender is
// empty. Once only the new sender's own register writes hold the flip, its RX stream is
// held until the flip, so that they drain. Leaving it stops the pacer until the old
// sender's credits allow the flip.

`include "ipn_defs.vh"

module ipn_commit_seq (
    input wire clk,
    input wire rst_n,

    // register decode
    input wire                    commit_start,
    input wire                    shadow_write,
    input wire [`IPN_SCOPE_W-1:0] shadow_scope,
    input wire                    lock,

    // lock check: the shadow host direct window and both sets of secure ranges
    input wire [               `IPN_WIN_CTRL_W-1:0] check_ctrl,
    input wire [                   `IPN_PAGE_W-1:0] check_target,
    input wire [            `IPN_SECURE_RANGES-1:0] shadow_range_enable,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_base,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_limit,
    input wire [            `IPN_SECURE_RANGES-1:0] live_range_enable,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_base,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_limit,

    // segment tables: copy into the inactive epoch with the lock scan of the host table
    output wire seg_copy_start,
    output wire seg_copy_epoch,
    input  wire seg_copy_done,
    input  wire seg_scan_hit,

    // drain: reads outstanding per window of each side
    input wire [`IPN_WINDOWS-1:0] host_win_busy,
    input wire [`IPN_WINDOWS-1:0] secure_win_busy,

    // one-way mode: live and shadow {direction, enable}, the drains of its entry and exit
    input  wire [1:0] live_mode,
    input  wire [1:0] shadow_mode,
    input  wire       h2s_reads_empty,
    input  wire       s2h_reads_empty,
    input  wire       to_host_send_empty,
    input  wire       to_secure_send_empty,
    input  wire       to_host_others_quiet,
    input  wire       to_secure_others_quiet,
    input  wire       host_exit_ready,
    input  wire       secure_exit_ready,
    output wire       host_posted_filter,
    output wire       secure_posted_filter,
    output wire       pacer_stop,
    output wire       host_rx_hold,
    output wire       secure_rx_hold,

    // hold of new non-posted requests per window of each side
    output wire [`IPN_WINDOWS-1:0] host_hold,
    output wire [`IPN_WINDOWS-1:0] secure_hold,

    // copy and flip
    output wire copy_enable,
    output wire live_epoch,

    // status and events
    output wire        busy,
    output wire        refused,
    output wire [15:0] commits_done,
    output wire        done_event,
    output wire        refused_event
);

  localparam integer PageWidth = `IPN_PAGE_W;
  localparam integer SizeWidth = `IPN_WIN_SIZE_W;
  localparam integer ScopeWidth = `IPN_SCOPE_W;

  // States
  localparam reg [2:0] StateIdle = 3'd0;
  localparam reg [2:0] StateCheck = 3'd1;
  localparam reg [2:0] StateHold = 3'd2;
  localparam reg [2:0] StateDrain = 3'd3;
  localparam reg [2:0] StateCopy = 3'd4;
  localparam reg [2:0] StateFlip = 3'd5;
  localparam reg [2:0] StateFilter = 3'd6;

  // Check steps: one to register the window range, one per secure range, two to drain
  // the compare pipeline.
  localparam reg [2:0] CheckDecide = 3'd6;

  // Requests that passed the hold before it rose are at most this many cycles from
  // showing up in the window busy flags (hold, translator, queue push, flag register).
  localparam reg [4:0] DrainGuard = 5'd16;

  // Posted records decided before the receiver filter rose reach the posted queue and its
  // empty flag within the same bound (filter register, translator, queue push, flag).
  localparam reg [4:0] FilterGuard = DrainGuard;

  // The old bank is written again no earlier than this many cycles after a flip, because
  // TLPs that sampled the old epoch may still be reading it.
  localparam reg [3:0] BankGuard = 4'd8;

  // x <= y on 52-bit pages, split in halves so that the compare spans two cycles:
  // {upper less, upper equal, lower less or equal}
  function automatic [2:0] page_le_parts;
    input [PageWidth-1:0] x;
    input [PageWidth-1:0] y;
    begin
      page_le_parts = {
        x[PageWidth-1:PageWidth/2] < y[PageWidth-1:PageWidth/2],
        x[PageWidth-1:PageWidth/2] == y[PageWidth-1:PageWidth/2],
        x[PageWidth/2-1:0] <= y[PageWidth/2-1:0]
      };
    end
  endfunction

  function automatic page_le;
    input [2:0] parts;
    begin
      page_le = parts[2] || (parts[1] && parts[0]);
    end
  endfunction

  reg [           2:0] state_reg;
  reg [           2:0] check_step_reg;
  reg [           4:0] guard_reg;
  reg [           3:0] flip_age_reg;
  reg                  live_epoch_reg;
  reg                  refused_reg;
  reg [          15:0] commits_done_reg;
  reg [ScopeWidth-1:0] dirty_reg;
  reg [ScopeWidth-1:0] affected_reg;

  // Scope of the pending changes
  always @(posedge clk) begin
    if (!rst_n) begin
      dirty_reg <= {ScopeWidth{1'b0}};
    end else if (state_reg == StateFlip) begin
      dirty_reg <= {ScopeWidth{1'b0}};
    end else if (shadow_write) begin
      dirty_reg <= dirty_reg | shadow_scope;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      affected_reg <= {ScopeWidth{1'b0}};
    end else if (commit_start) begin
      affected_reg <= dirty_reg;
    end
  end

  // One-way mode change, captured with the COMMIT write because the shadow is frozen and
  // the live set changes only at the flip
  wire mode_enters;
  wire mode_leaves;
  reg  entering_reg;
  reg  leaving_reg;
  reg  new_sender_reg;
  reg  old_sender_reg;

  assign mode_enters = shadow_mode[0] && (!live_mode[0] || (live_mode[1] != shadow_mode[1]));
  assign mode_leaves = live_mode[0] && (!shadow_mode[0] || (live_mode[1] != shadow_mode[1]));

  always @(posedge clk) begin
    if (!rst_n) begin
      entering_reg   <= 1'b0;
      leaving_reg    <= 1'b0;
      new_sender_reg <= `IPN_SIDE_HOST;
      old_sender_reg <= `IPN_SIDE_HOST;
    end else if (commit_start) begin
      entering_reg   <= mode_enters;
      leaving_reg    <= mode_leaves;
      new_sender_reg <= shadow_mode[1];
      old_sender_reg <= live_mode[1];
    end
  end

  wire [`IPN_WINDOWS-1:0] host_affected;
  wire [`IPN_WINDOWS-1:0] secure_affected;
  wire                    holding;

  assign host_affected[`IPN_WIN_DIRECT] = affected_reg[`IPN_SCOPE_HOST_DIRECT] ||
      affected_reg[`IPN_SCOPE_ALL];
  assign host_affected[`IPN_WIN_LUT] = affected_reg[`IPN_SCOPE_HOST_LUT] ||
      affected_reg[`IPN_SCOPE_ALL];
  assign secure_affected[`IPN_WIN_DIRECT] = affected_reg[`IPN_SCOPE_SECURE_DIRECT] ||
      affected_reg[`IPN_SCOPE_ALL];
  assign secure_affected[`IPN_WIN_LUT] = affected_reg[`IPN_SCOPE_SECURE_LUT] ||
      affected_reg[`IPN_SCOPE_ALL];

  assign holding = (state_reg == StateHold) || (state_reg == StateDrain) ||
      (state_reg == StateFilter) || (state_reg == StateCopy) || (state_reg == StateFlip);

  // The hold leaves from flops, because it steers every request into translation. It rises
  // a cycle after the check, which the drain guard covers, and drops a cycle after the flip.
  reg [`IPN_WINDOWS-1:0] host_hold_reg;
  reg [`IPN_WINDOWS-1:0] secure_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_hold_reg   <= {`IPN_WINDOWS{1'b0}};
      secure_hold_reg <= {`IPN_WINDOWS{1'b0}};
    end else begin
      host_hold_reg   <= holding ? host_affected : {`IPN_WINDOWS{1'b0}};
      secure_hold_reg <= holding ? secure_affected : {`IPN_WINDOWS{1'b0}};
    end
  end

  assign host_hold   = host_hold_reg;
  assign secure_hold = secure_hold_reg;

  // The receiver filter leaves from flops as well and drops together with the hold, so
  // TLPs that sampled the old epoch in the flip cycle are still filtered.
  wire filtering;
  reg  host_filter_reg;
  reg  secure_filter_reg;

  assign filtering = entering_reg && ((state_reg == StateFilter) || (state_reg == StateCopy) ||
      (state_reg == StateFlip));

  always @(posedge clk) begin
    if (!rst_n) begin
      host_filter_reg   <= 1'b0;
      secure_filter_reg <= 1'b0;
    end else begin
      host_filter_reg   <= filtering && (new_sender_reg == `IPN_SIDE_SECURE);
      secure_filter_reg <= filtering && (new_sender_reg == `IPN_SIDE_HOST);
    end
  end

  // Lock check
  reg                  window_open_reg;
  reg  [PageWidth-1:0] window_first_reg;
  reg  [PageWidth-1:0] window_last_reg;
  reg                  stage_valid_reg;
  reg                  stage_armed_reg;
  reg                  stage_mismatch_reg;
  reg  [          8:0] stage_parts_reg;
  reg                  refuse_reg;

  wire [SizeWidth-1:0] check_size;
  wire                 check_size_ok;
  wire [PageWidth-1:0] check_mask;
  wire [          1:0] check_range;
  wire                 check_issue;
  wire                 range_enable;
  wire [PageWidth-1:0] range_base;
  wire [PageWidth-1:0] range_limit;
  wire                 range_mismatch;
  wire                 range_overlap;
  wire                 check_decide;
  wire                 commit_refused;

  assign check_size = check_ctrl[3+:SizeWidth];
  assign check_size_ok = (check_size >= `IPN_WIN_SIZE_MIN) && (check_size <= `IPN_WIN_SIZE_MAX);
  assign check_mask = ~({PageWidth{1'b1}} << (check_size - 6'd12));

  assign check_range = check_step_reg[1:0] - 2'd1;
  assign check_issue = (state_reg == StateCheck) && (check_step_reg >= 3'd1) &&
      (check_step_reg <= 3'd4);
  assign range_enable = shadow_range_enable[check_range];
  assign range_base = shadow_range_base[check_range*PageWidth+:PageWidth];
  assign range_limit = shadow_range_limit[check_range*PageWidth+:PageWidth];
  assign range_mismatch = (range_enable != live_range_enable[check_range]) ||
      (range_base != live_range_base[check_range*PageWidth+:PageWidth]) ||
      (range_limit != live_range_limit[check_range*PageWidth+:PageWidth]);

  // Overlap of the window pages [first, last] with [base, limit]: first <= limit,
  // base <= last, and base <= limit so that an inverted range counts as empty.
  assign range_overlap = stage_armed_reg && page_le(
      stage_parts_reg[8:6]
  ) && page_le(
      stage_parts_reg[5:3]
  ) && page_le(
      stage_parts_reg[2:0]
  );

  // The segment copy writes the inactive bank, so it waits until that bank has been out
  // of use long enough. Every segment is checked while it is copied.
  reg  seg_done_reg;
  wire bank_free;

  assign bank_free = (flip_age_reg >= BankGuard);
  assign seg_copy_start = (state_reg == StateCheck) && (check_step_reg == 3'd0) && bank_free;
  assign seg_copy_epoch = !live_epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_done_reg <= 1'b0;
    end else if (commit_start) begin
      seg_done_reg <= 1'b0;
    end else if (seg_copy_done) begin
      seg_done_reg <= 1'b1;
    end
  end

  assign check_decide = (state_reg == StateCheck) && (check_step_reg == CheckDecide) &&
      seg_done_reg;
  assign commit_refused = check_decide && lock && (refuse_reg || seg_scan_hit);

  always @(posedge clk) begin
    if (!rst_n) begin
      window_open_reg    <= 1'b0;
      window_first_reg   <= {PageWidth{1'b0}};
      window_last_reg    <= {PageWidth{1'b0}};
      stage_valid_reg    <= 1'b0;
      stage_armed_reg    <= 1'b0;
      stage_mismatch_reg <= 1'b0;
      stage_parts_reg    <= 9'd0;
      refuse_reg         <= 1'b0;
    end else begin
      if ((state_reg == StateCheck) && (check_step_reg == 3'd0)) begin
        window_open_reg  <= check_ctrl[0] && (check_ctrl[1] || check_ctrl[2]) && check_size_ok;
        window_first_reg <= check_target & ~check_mask;
        window_last_reg  <= check_target | check_mask;
      end

      stage_valid_reg <= check_issue;
      if (check_issue) begin
        stage_armed_reg <= window_open_reg && range_enable;
        stage_mismatch_reg <= range_mismatch;
        stage_parts_reg <= {
          page_le_parts(window_first_reg, range_limit),
          page_le_parts(range_base, window_last_reg),
          page_le_parts(range_base, range_limit)
        };
      end

      if (commit_start) begin
        refuse_reg <= 1'b0;
      end else if (stage_valid_reg && (stage_mismatch_reg || range_overlap)) begin
        refuse_reg <= 1'b1;
      end
    end
  end

  // Drain
  wire drained;
  wire reads_empty;
  wire sender_send_empty;
  wire sender_exit_ready;
  wire flip_ready;

  assign drained = ((host_win_busy & host_affected) == {`IPN_WINDOWS{1'b0}}) &&
      ((secure_win_busy & secure_affected) == {`IPN_WINDOWS{1'b0}});
  assign reads_empty = h2s_reads_empty && s2h_reads_empty;

  // An entry flips with the read paths still empty and the queue toward the new sender
  // empty, an exit once the old sender is ready
  assign sender_send_empty = (new_sender_reg == `IPN_SIDE_SECURE) ? to_secure_send_empty :
      to_host_send_empty;
  assign sender_exit_ready = (old_sender_reg == `IPN_SIDE_SECURE) ? secure_exit_ready :
      host_exit_ready;
  assign flip_ready = (!entering_reg || (reads_empty && sender_send_empty)) &&
      (!leaving_reg || sender_exit_ready);

  // The flags come from the ports and queues, so they are registered before they enable
  // the wide copy into the live bank, and the flip follows two cycles after the flags. The
  // new sender's register writes may still queue while the commit waits, so its flag covers
  // the BAR0 writes that can be decided in those two cycles.
  reg flip_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flip_ready_reg <= 1'b0;
    end else begin
      flip_ready_reg <= flip_ready;
    end
  end

  // Sequence
  assign copy_enable = (state_reg == StateCopy) && bank_free && flip_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= StateIdle;
      check_step_reg   <= 3'd0;
      guard_reg        <= 5'd0;
      live_epoch_reg   <= 1'b0;
      refused_reg      <= 1'b0;
      commits_done_reg <= 16'd0;
      flip_age_reg     <= BankGuard;
    end else begin
      if (state_reg == StateFlip) begin
        flip_age_reg <= 4'd1;
      end else if (flip_age_reg != 4'hF) begin
        flip_age_reg <= flip_age_reg + 4'd1;
      end

      case (state_reg)
        StateIdle: begin
          if (commit_start) begin
            state_reg      <= StateCheck;
            check_step_reg <= 3'd0;
          end
        end
        StateCheck: begin
          if (check_decide) begin
            if (commit_refused) begin
              state_reg   <= StateIdle;
              refused_reg <= 1'b1;
            end else begin
              state_reg <= StateHold;
              guard_reg <= DrainGuard;
            end
          end else if ((check_step_reg != CheckDecide) &&
                       ((check_step_reg != 3'd0) || bank_free)) begin
            check_step_reg <= check_step_reg + 3'd1;
          end
        end
        StateHold: begin
          if (guard_reg == 5'd0) begin
            state_reg <= StateDrain;
          end else begin
            guard_reg <= guard_reg - 5'd1;
          end
        end
        StateDrain: begin
          if (drained) begin
            if (!entering_reg) begin
              state_reg <= StateCopy;
            end else if (reads_empty) begin
              state_reg <= StateFilter;
              guard_reg <= FilterGuard;
            end
          end
        end
        StateFilter: begin
          if (guard_reg == 5'd0) begin
            state_reg <= StateCopy;
          end else begin
            guard_reg <= guard_reg - 5'd1;
          end
        end
        StateCopy: begin
          if (copy_enable) begin
            state_reg <= StateFlip;
          end
        end
        StateFlip: begin
          state_reg        <= StateIdle;
          live_epoch_reg   <= !live_epoch_reg;
          refused_reg      <= 1'b0;
          commits_done_reg <= commits_done_reg + 16'd1;
        end
        default: state_reg <= StateIdle;
      endcase
    end
  end

  // RX hold of the new sender
  // The queue toward the new sender and the register writes of the receiver are quiet, so
  // only the new sender's own register writes keep the flip waiting. Holding its RX stream
  // stops it from queueing more behind its data, and the hold ends with the flip step, so
  // the stream takes beats again in the flip cycle.
  wire sender_others_quiet;
  reg  rx_hold_reg;

  assign sender_others_quiet = (new_sender_reg == `IPN_SIDE_SECURE) ? to_secure_others_quiet :
      to_host_others_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_hold_reg <= 1'b0;
    end else begin
      rx_hold_reg <= entering_reg && (state_reg == StateCopy) &&
          (rx_hold_reg || (reads_empty && sender_others_quiet && !sender_send_empty));
    end
  end

  assign host_rx_hold   = rx_hold_reg && (new_sender_reg == `IPN_SIDE_HOST);
  assign secure_rx_hold = rx_hold_reg && (new_sender_reg == `IPN_SIDE_SECURE);

  // Pacer stop, from the cycle after the COMMIT write of a leaving commit to its end
  reg pacer_stop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pacer_stop_reg <= 1'b0;
    end else if (commit_start) begin
      pacer_stop_reg <= mode_leaves;
    end else if ((state_reg == StateFlip) || commit_refused) begin
      pacer_stop_reg <= 1'b0;
    end
  end

  assign live_epoch           = live_epoch_reg;
  assign busy                 = (state_reg != StateIdle);
  assign refused              = refused_reg;
  assign commits_done         = commits_done_reg;
  assign done_event           = (state_reg == StateFlip);
  assign refused_event        = commit_refused;

  assign host_posted_filter   = host_filter_reg;
  assign secure_posted_filter = secure_filter_reg;
  assign pacer_stop           = pacer_stop_reg;

endmodule
