// Commit sequencer and shadow set: what a flip into one-way mode leaves at the entry

`include "ipn_defs.vh"

module ipn_commit_entry_harness #(
    // Cycles the hold of every window has lasted at the flip cycle of an entry
    parameter integer HOLD_CYCLES = 36,
    // Cycles the receiver's posted filter has lasted at the flip cycle of an entry
    parameter integer FILTER_CYCLES = 18,
    // 0 leaves out the helper invariants, which only the induction needs
    parameter integer INVARIANTS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                    commit_start,
    input wire                    set_write,
    input wire [             5:0] set_index,
    input wire [            31:0] set_data,
    input wire                    segment_write,
    input wire [`IPN_SCOPE_W-1:0] segment_scope,
    input wire                    lock,

    input wire [                `IPN_WIN_CTRL_W-1:0] check_ctrl,
    input wire [                    `IPN_PAGE_W-1:0] check_target,
    input wire [             `IPN_SECURE_RANGES-1:0] shadow_range_enable,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_base,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] shadow_range_limit,
    input wire [             `IPN_SECURE_RANGES-1:0] live_range_enable,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_base,
    input wire [`IPN_SECURE_RANGES*`IPN_PAGE_W-1:0] live_range_limit,

    input wire seg_copy_done,
    input wire seg_scan_hit,

    input wire [`IPN_WINDOWS-1:0] host_win_busy,
    input wire [`IPN_WINDOWS-1:0] secure_win_busy,

    input wire h2s_reads_empty,
    input wire s2h_reads_empty,
    input wire to_host_send_empty,
    input wire to_secure_send_empty,
    input wire to_host_others_quiet,
    input wire to_secure_others_quiet,
    input wire host_exit_ready,
    input wire secure_exit_ready
);

  localparam reg [2:0] StateHold = 3'd2;
  localparam reg [2:0] StateDrain = 3'd3;
  localparam reg [2:0] StateCopy = 3'd4;
  localparam reg [2:0] StateFlip = 3'd5;
  localparam reg [2:0] StateFilter = 3'd6;

  // Reset: held in the first cycle only
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  always @* assume (rst_n == started_reg);

  wire                    busy;
  wire                    done_event;
  wire                    copy_enable;
  wire                    live_epoch;
  wire [             1:0] live_mode;
  wire [             1:0] shadow_mode;
  wire [             1:0] oneway_enable;
  wire [             1:0] oneway_dir;
  wire [`IPN_SCOPE_W-1:0] set_scope;
  wire [`IPN_WINDOWS-1:0] host_hold;
  wire [`IPN_WINDOWS-1:0] secure_hold;
  wire                    host_posted_filter;
  wire                    secure_posted_filter;
  wire                    host_rx_hold;
  wire                    secure_rx_hold;

  // Register block: one write a cycle, and set, segment and COMMIT writes only while no
  // commit runs
  always @* begin
    assume (!(set_write && segment_write));
    assume (!(commit_start && (set_write || segment_write)));
    if (commit_start || set_write || segment_write) begin
      assume (!busy);
    end
  end

  // Bank the flip goes into, and the mode it holds
  wire [1:0] next_mode = {oneway_dir[!live_epoch], oneway_enable[!live_epoch]};
  wire mode_changes = done_event && (next_mode != live_mode);

  // Cycles of the hold of every window on both sides, the current one included
  wire hold_all = (host_hold == {`IPN_WINDOWS{1'b1}}) && (secure_hold == {`IPN_WINDOWS{1'b1}});
  reg  [5:0] hold_before_reg;
  wire [6:0] hold_age = hold_all ? {1'b0, hold_before_reg} + 7'd1 : 7'd0;

  always @(posedge clk) begin
    if (!rst_n || !hold_all) begin
      hold_before_reg <= 6'd0;
    end else if (hold_before_reg != 6'h3F) begin
      hold_before_reg <= hold_before_reg + 6'd1;
    end
  end

  reg run_d1_reg;
  reg flip_d1_reg;
  reg mode_change_d1_reg;
  reg [1:0] live_mode_d1_reg;
  reg commit_written_reg;

  always @(posedge clk) begin
    run_d1_reg <= rst_n;
    flip_d1_reg <= rst_n && done_event;
    mode_change_d1_reg <= rst_n && mode_changes;
    live_mode_d1_reg <= live_mode;
    if (!rst_n || done_event) begin
      commit_written_reg <= 1'b0;
    end else if (commit_start) begin
      commit_written_reg <= 1'b1;
    end
  end

  // Mode and flips
  always @(posedge clk) begin
    if (rst_n) begin
      // The live mode changes only in the cycle after a flip, and a flip needs a COMMIT
      // write since the last one
      if (run_d1_reg && (live_mode != live_mode_d1_reg)) begin
        a_mode_steady : assert (flip_d1_reg);
      end
      if (done_event) begin
        a_flip_by_commit : assert (commit_written_reg);
      end

      // A mode change holds every window at its flip and in the cycle after
      if (mode_changes) begin
        a_mode_hold_all : assert (hold_all);
      end
      if (mode_change_d1_reg) begin
        a_mode_hold_after : assert (hold_all);
      end
    end
  end

  // Entry of each side as the sender
  wire enters_now = shadow_mode[0] && (!live_mode[0] || (live_mode[1] != shadow_mode[1]));
  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_sender
      wire sender_mode_next = next_mode[0] && (next_mode[1] == side);
      wire sender_mode_live = live_mode[0] && (live_mode[1] == side);
      wire enters = done_event && sender_mode_next && !sender_mode_live;
      wire send_empty = (side == 0) ? to_host_send_empty : to_secure_send_empty;
      wire ready = h2s_reads_empty && s2h_reads_empty && send_empty;
      wire filter = (side == 0) ? secure_posted_filter : host_posted_filter;

      reg [1:0] ready_reg;
      reg       enters_d1_reg;
      reg [5:0] filter_before_reg;
      wire [6:0] filter_age = filter ? {1'b0, filter_before_reg} + 7'd1 : 7'd0;

      always @(posedge clk) begin
        ready_reg <= {ready_reg[0], ready};
        enters_d1_reg <= rst_n && enters;
        if (!rst_n || !filter) begin
          filter_before_reg <= 6'd0;
        end else if (filter_before_reg != 6'h3F) begin
          filter_before_reg <= filter_before_reg + 6'd1;
        end
      end

      // RX hold of the new sender
      // The hold rises only in the last step of a commit that makes this side the sender,
      // once the receiver has been filtered for 17 cycles, both read paths are empty and the
      // flip waits for nothing but this side's own register writes. It stays up until the
      // flip step and is low while no commit runs, so from the flip cycle on.
      wire others_quiet = (side == 0) ? to_host_others_quiet : to_secure_others_quiet;
      wire rx_hold = (side == 0) ? host_rx_hold : secure_rx_hold;
      wire sender_of = busy && enters_now && (shadow_mode[1] == side);
      wire last_step = sender_of && (filter_age >= FILTER_CYCLES - 1) && !done_event;
      wire hold_due = last_step && h2s_reads_empty && s2h_reads_empty && others_quiet &&
          !send_empty;

      reg rx_hold_d1_reg;
      reg hold_due_d1_reg;
      reg last_step_d1_reg;

      always @(posedge clk) begin
        rx_hold_d1_reg   <= rst_n && rx_hold;
        hold_due_d1_reg  <= rst_n && hold_due;
        last_step_d1_reg <= rst_n && last_step;
      end

      always @(posedge clk) begin
        if (rst_n) begin
          if (rx_hold) begin
            a_rx_hold_entry : assert (sender_of && last_step_d1_reg);
          end
          if (rx_hold && !rx_hold_d1_reg) begin
            a_rx_hold_rise : assert (hold_due_d1_reg);
          end
          if (hold_due_d1_reg) begin
            a_rx_hold_due : assert (rx_hold);
          end
          if (rx_hold_d1_reg && !rx_hold) begin
            a_rx_hold_until_flip : assert (flip_d1_reg);
          end
          if (!busy) begin
            a_rx_hold_idle : assert (!rx_hold);
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          // Both read paths and the queue toward the sender were empty two cycles before
          // the flip cycle (flip_ready in the cycle before the copy)
          if (enters) begin
            a_entry_drained : assert (ready_reg[1]);
            a_entry_hold : assert (hold_age >= HOLD_CYCLES);
            a_entry_filter : assert (filter_age >= FILTER_CYCLES);
          end
          if (enters_d1_reg) begin
            a_entry_after : assert (hold_all && filter);
          end
        end
      end

      // Helper invariants: the filter's age against the phase of an entering commit
      wire receiver_of = dut.entering_reg && (dut.new_sender_reg == side);
      wire [6:0] guard = {2'b00, dut.guard_reg};
      always @(posedge clk) begin
        if (rst_n && (INVARIANTS != 0) && receiver_of) begin
          if (dut.state_reg == StateFilter) assert (filter_age == 7'd16 - guard);
          if (dut.state_reg == StateCopy) assert (filter_age >= 7'd17);
          if (dut.state_reg == StateFlip) assert (filter_age >= 7'd18);
        end
      end
    end
  endgenerate

  // Helper invariants: the commit's scope and mode change against the shadow set, and the
  // hold's age against the phase of the commit
  wire affects_all = (dut.host_affected == {`IPN_WINDOWS{1'b1}}) &&
      (dut.secure_affected == {`IPN_WINDOWS{1'b1}});
  wire [2:0] state = dut.state_reg;
  wire [6:0] guard = {2'b00, dut.guard_reg};

  always @(posedge clk) begin
    if (rst_n && (INVARIANTS != 0)) begin
      assert (dut.dirty_reg[`IPN_SCOPE_ALL] || (shadow_mode == live_mode));
      assert (!busy || (commit_written_reg && (dut.affected_reg == dut.dirty_reg) &&
                        (dut.entering_reg == enters_now) &&
                        (dut.new_sender_reg == shadow_mode[1])));
      assert ((state != StateFlip) || (next_mode == shadow_mode));
      assert (dut.guard_reg <= 5'd16);
      assert (!dut.rx_hold_reg ||
              (dut.entering_reg && ((state == StateCopy) || (state == StateFlip))));
      if (affects_all) begin
        if (state == StateHold) assert (hold_age == 7'd16 - guard);
        if (state == StateDrain) assert (hold_age >= 7'd17);
        if (state == StateFilter) assert (hold_age >= 7'd34 - guard);
        if (state == StateCopy) assert (hold_age >= (dut.entering_reg ? 7'd35 : 7'd18));
        if (state == StateFlip) assert (hold_age >= (dut.entering_reg ? 7'd36 : 7'd19));
      end
    end
  end

  ipn_shadow_set u_shadow_set (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .write_index             (set_index),
      .write_data              (set_data),
      .write_enable            (set_write),
      .write_known             (),
      .write_scope             (set_scope),
      .copy_enable             (copy_enable),
      .live_epoch              (live_epoch),
      .shadow_host_dwin_ctrl   (),
      .shadow_host_dwin_page   (),
      .shadow_host_lwin_ctrl   (),
      .shadow_mode             (shadow_mode),
      .shadow_range_enable     (),
      .shadow_range_base       (),
      .shadow_range_limit      (),
      .live_mode               (live_mode),
      .live_range_enable       (),
      .live_range_base         (),
      .live_range_limit        (),
      .shadow_words            (),
      .bank_words              (),
      .host_dwin_enable        (),
      .host_dwin_allow_posted  (),
      .host_dwin_allow_np      (),
      .host_dwin_size          (),
      .host_dwin_target        (),
      .secure_dwin_enable      (),
      .secure_dwin_allow_posted(),
      .secure_dwin_allow_np    (),
      .secure_dwin_size        (),
      .secure_dwin_target      (),
      .oneway_enable           (oneway_enable),
      .oneway_dir              (oneway_dir),
      .secure_range_enable     (),
      .secure_range_base       (),
      .secure_range_limit      (),
      .host_lwin_enable        (),
      .host_lwin_allow_posted  (),
      .host_lwin_allow_np      (),
      .host_lwin_size          (),
      .secure_lwin_enable      (),
      .secure_lwin_allow_posted(),
      .secure_lwin_allow_np    (),
      .secure_lwin_size        ()
  );

  // The check fields stay free, because they only decide a refusal
  ipn_commit_seq dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .commit_start          (commit_start),
      .shadow_write          (set_write || segment_write),
      .shadow_scope          (set_write ? set_scope : segment_scope),
      .lock                  (lock),
      .check_ctrl            (check_ctrl),
      .check_target          (check_target),
      .shadow_range_enable   (shadow_range_enable),
      .shadow_range_base     (shadow_range_base),
      .shadow_range_limit    (shadow_range_limit),
      .live_range_enable     (live_range_enable),
      .live_range_base       (live_range_base),
      .live_range_limit      (live_range_limit),
      .seg_copy_start        (),
      .seg_copy_epoch        (),
      .seg_copy_done         (seg_copy_done),
      .seg_scan_hit          (seg_scan_hit),
      .host_win_busy         (host_win_busy),
      .secure_win_busy       (secure_win_busy),
      .live_mode             (live_mode),
      .shadow_mode           (shadow_mode),
      .h2s_reads_empty       (h2s_reads_empty),
      .s2h_reads_empty       (s2h_reads_empty),
      .to_host_send_empty    (to_host_send_empty),
      .to_secure_send_empty  (to_secure_send_empty),
      .to_host_others_quiet  (to_host_others_quiet),
      .to_secure_others_quiet(to_secure_others_quiet),
      .host_exit_ready       (host_exit_ready),
      .secure_exit_ready     (secure_exit_ready),
      .host_posted_filter    (host_posted_filter),
      .secure_posted_filter  (secure_posted_filter),
      .pacer_stop            (),
      .host_rx_hold          (host_rx_hold),
      .secure_rx_hold        (secure_rx_hold),
      .host_hold             (host_hold),
      .secure_hold           (secure_hold),
      .copy_enable           (copy_enable),
      .live_epoch            (live_epoch),
      .busy                  (busy),
      .refused               (),
      .commits_done          (),
      .done_event            (done_event),
      .refused_event         ()
  );

endmodule
