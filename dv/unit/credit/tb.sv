// Unit testbench of the receive credits: posted releases, the one-way pacer, the exit and the
// non-posted overflow check

`include "ipn_defs.vh"

module tb;

  localparam int Headers = 0;
  localparam int Data = 1;
  localparam longint FieldMax[2] = '{(1 << `IPN_REL_HDR_W) - 1, (1 << `IPN_REL_DATA_W) - 1};
  localparam longint Advertised[2] = '{`IPN_INIT_PH, `IPN_INIT_PD};
  localparam longint NpAdvertised[2] = '{`IPN_INIT_NPH, `IPN_INIT_NPD};
  localparam int QueueEntries = `IPN_PQ_ENTRIES;
  localparam int Intervals[6] = '{0, 1, 2, 256, 7, 1000};

  // Run size (plusargs)
  int phases = 24;
  int sender_cycles = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT signals
  logic                            posted_release_valid = 1'b0;
  logic [      `IPN_REL_HDR_W-1:0] posted_release_ph = '0;
  logic [     `IPN_REL_DATA_W-1:0] posted_release_pd = '0;
  logic                            posted_release_retired = 1'b0;
  logic [      `IPN_REL_HDR_W-1:0] posted_other_ph = '0;
  logic [     `IPN_REL_DATA_W-1:0] posted_other_pd = '0;
  logic                            np_release_valid = 1'b0;
  logic [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits = '0;
  logic                            read_release_valid = 1'b0;
  logic                            rx_posted_valid = 1'b0;
  logic [`IPN_TLP_DATA_CRED_W-1:0] rx_posted_data_credits = '0;
  logic                            rx_posted_queued = 1'b0;
  logic                            rx_np_valid = 1'b0;
  logic [`IPN_TLP_DATA_CRED_W-1:0] rx_np_data_credits = '0;
  wire                             rx_np_room;
  logic                            oneway_sender = 1'b0;
  logic                            pacer_stop = 1'b0;
  logic [      `IPN_REL_HDR_W-1:0] pacer_header_credits = 8'd4;
  logic [     `IPN_REL_DATA_W-1:0] pacer_data_credits = 12'd64;
  logic [                    15:0] pacer_interval = 16'd256;
  wire                             exit_ready;
  wire  [      `IPN_REL_HDR_W-1:0] rx_release_ph;
  wire  [     `IPN_REL_DATA_W-1:0] rx_release_pd;
  wire  [      `IPN_REL_HDR_W-1:0] rx_release_nph;
  wire  [     `IPN_REL_DATA_W-1:0] rx_release_npd;
  wire  [     `IPN_HDR_CRED_W-1:0] rx_init_ph;
  wire  [    `IPN_DATA_CRED_W-1:0] rx_init_pd;
  wire  [     `IPN_HDR_CRED_W-1:0] rx_init_nph;
  wire  [    `IPN_DATA_CRED_W-1:0] rx_init_npd;
  wire  [     `IPN_HDR_CRED_W-1:0] rx_init_cplh;
  wire  [    `IPN_DATA_CRED_W-1:0] rx_init_cpld;

  // The queue offers its release in one of two slots and flags which. The other slot holds
  // noise, so a count that reads the wrong one fails.
  wire  [      `IPN_REL_HDR_W-1:0] posted_retired_ph;
  wire  [     `IPN_REL_DATA_W-1:0] posted_retired_pd;
  wire  [      `IPN_REL_HDR_W-1:0] posted_quiet_ph;
  wire  [     `IPN_REL_DATA_W-1:0] posted_quiet_pd;

  assign posted_retired_ph = posted_release_retired ? posted_release_ph : posted_other_ph;
  assign posted_retired_pd = posted_release_retired ? posted_release_pd : posted_other_pd;
  assign posted_quiet_ph   = posted_release_retired ? posted_other_ph : posted_release_ph;
  assign posted_quiet_pd   = posted_release_retired ? posted_other_pd : posted_release_pd;

  ipn_rx_credit u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .posted_release_valid   (posted_release_valid),
      .posted_release_retired (posted_release_retired),
      .posted_retired_ph      (posted_retired_ph),
      .posted_retired_pd      (posted_retired_pd),
      .posted_quiet_ph        (posted_quiet_ph),
      .posted_quiet_pd        (posted_quiet_pd),
      .np_release_valid       (np_release_valid),
      .np_release_data_credits(np_release_data_credits),
      .read_release_valid     (read_release_valid),
      .rx_posted_valid        (rx_posted_valid),
      .rx_posted_data_credits (rx_posted_data_credits),
      .rx_posted_queued       (rx_posted_queued),
      .rx_np_valid            (rx_np_valid),
      .rx_np_data_credits     (rx_np_data_credits),
      .rx_np_room             (rx_np_room),
      .oneway_sender          (oneway_sender),
      .pacer_stop             (pacer_stop),
      .pacer_header_credits   (pacer_header_credits),
      .pacer_data_credits     (pacer_data_credits),
      .pacer_interval         (pacer_interval),
      .exit_ready             (exit_ready),
      .rx_release_ph          (rx_release_ph),
      .rx_release_pd          (rx_release_pd),
      .rx_release_nph         (rx_release_nph),
      .rx_release_npd         (rx_release_npd),
      .rx_init_ph             (rx_init_ph),
      .rx_init_pd             (rx_init_pd),
      .rx_init_nph            (rx_init_nph),
      .rx_init_npd            (rx_init_npd),
      .rx_init_cplh           (rx_init_cplh),
      .rx_init_cpld           (rx_init_cpld)
  );

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic longint smaller(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint clamped(longint value, longint most);
    return (value < 0) ? 0 : smaller(value, most);
  endfunction

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // ------------------------------------------------------------------
  // Reference model
  // The partner is owed every credit of a posted TLP it sent, from the cycle after its start
  // beat, until a release gives it back. Out of one-way mode the queue's releases pass one
  // cycle later. As the sender, a pacer that runs while no commit leaves the mode grants the
  // smaller of its fields and the owed count once per interval. The first cycle out of the
  // mode returns everything owed beyond the queued records, as far as the fields carry. If
  // the queue held more than was owed, the queue's releases are kept back by that much.
  // A non-posted request finds room while fewer than the advertised headers, and its data
  // within the advertised data, are received and not yet released on the outputs. Without
  // room its credits come back two cycles later.

  longint owed[2];
  longint queued[2];
  longint exit_left[2];
  longint due[2];
  longint due_nph;
  longint due_npd;
  bit     was_sender;
  bit     was_running;
  int     elapsed;

  // Coverage of the cases the test is meant to reach
  int     grants_by_field;
  int     grants_by_owed;
  int     grants_of_zero_field;
  int     grants_at_interval[6];
  int     resumes;
  int     exits;
  int     exits_spilled;
  int     exits_short;
  int     exits_with_queue;
  int     misses_sender;
  int     misses_two_way;
  int     misses_exit_short;
  int     resets_sender;
  int     resets_exit;
  bit     arrival_valid;
  bit     arrival_queued;
  int     arrival_credits;
  longint np_held[2];
  bit     np_overflow_before;
  int     np_overflow_credits;
  int     np_local[$];
  int     np_reads;
  int     np_accepted;
  int     np_refused_headers;
  int     np_refused_data;

  function automatic void model_reset();
    for (int c = 0; c < 2; c++) begin
      owed[c] = 0;
      queued[c] = 0;
      exit_left[c] = 0;
      due[c] = 0;
    end
    due_nph = 0;
    due_npd = 0;
    was_sender = 0;
    was_running = 0;
    elapsed = 0;
    arrival_valid = 0;
    np_held = '{0, 0};
    np_overflow_before = 0;
    np_local.delete();
    np_reads = 0;
  endfunction

  always @(posedge clk) begin
    longint queue_release[2];
    longint received[2];
    longint lump[2];
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (oneway_sender) resets_sender++;
      if (exit_left[Headers] != 0 || exit_left[Data] != 0) resets_exit++;
      model_reset();
    end else begin
      // the outputs of this cycle
      if (rx_release_ph != due[Headers] || rx_release_pd != due[Data])
        fail($sformatf("posted release %0d/%0d, expected %0d/%0d", rx_release_ph, rx_release_pd,
                       due[Headers], due[Data]));
      if (rx_release_nph != due_nph || rx_release_npd != due_npd)
        fail($sformatf("non-posted release %0d/%0d, expected %0d/%0d", rx_release_nph,
                       rx_release_npd, due_nph, due_npd));
      for (int c = 0; c < 2; c++) owed[c] -= due[c];
      if (exit_ready != (!oneway_sender || (owed[Headers] >= queued[Headers] &&
                                            owed[Data] >= queued[Data])))
        fail($sformatf("exit_ready %0d with %0d/%0d owed and %0d/%0d queued", exit_ready,
                       owed[Headers], owed[Data], queued[Headers], queued[Data]));

      // what this cycle brings
      queue_release[Headers] = posted_release_valid ? longint'(posted_release_ph) : 0;
      queue_release[Data] = posted_release_valid ? longint'(posted_release_pd) : 0;
      // arrivals count from the cycle after their start beat
      received[Headers] = arrival_valid ? 1 : 0;
      received[Data] = arrival_valid ? longint'(arrival_credits) : 0;

      // the release of the next cycle
      if (oneway_sender && !pacer_stop) begin
        int interval;
        interval = (pacer_interval == 0) ? 1 : int'(pacer_interval);
        if (!was_running && was_sender) resumes++;
        elapsed++;
        if (elapsed >= interval) begin
          elapsed = 0;
          due[Headers] = smaller(longint'(pacer_header_credits), owed[Headers]);
          due[Data] = smaller(longint'(pacer_data_credits), owed[Data]);
          if (owed[Headers] > pacer_header_credits && pacer_header_credits != 0)
            grants_by_field++;
          if (owed[Headers] != 0 && owed[Headers] < pacer_header_credits) grants_by_owed++;
          if (pacer_header_credits == 0 && pacer_data_credits == 0 && owed[Headers] != 0)
            grants_of_zero_field++;
          foreach (Intervals[i]) if (pacer_interval == Intervals[i]) grants_at_interval[i]++;
        end else begin
          due[Headers] = 0;
          due[Data] = 0;
        end
        for (int c = 0; c < 2; c++) exit_left[c] = 0;
      end else if (oneway_sender) begin
        elapsed = 0;
        for (int c = 0; c < 2; c++) begin
          due[c] = 0;
          exit_left[c] = 0;
        end
      end else begin
        elapsed = 0;
        if (was_sender) begin
          exits++;
          if (owed[Headers] < queued[Headers] || owed[Data] < queued[Data]) exits_short++;
          if (queue_release[Headers] != 0) exits_with_queue++;
          for (int c = 0; c < 2; c++) lump[c] = owed[c] - queued[c];
          if (lump[Headers] + queue_release[Headers] > FieldMax[Headers] ||
              lump[Data] + queue_release[Data] > FieldMax[Data])
            exits_spilled++;
        end else begin
          for (int c = 0; c < 2; c++) lump[c] = exit_left[c];
        end
        if (rx_posted_valid && !rx_posted_queued && lump[Headers] + queue_release[Headers] < 0)
          misses_exit_short++;
        for (int c = 0; c < 2; c++) begin
          due[c] = clamped(queue_release[c] + lump[c], FieldMax[c]);
          exit_left[c] = queue_release[c] + lump[c] - due[c];
        end
      end
      due_nph = (np_release_valid ? 1 : 0) + (read_release_valid ? 1 : 0) +
          (np_overflow_before ? 1 : 0);
      due_npd = (np_release_valid ? longint'(np_release_data_credits) : 0) +
          (np_overflow_before ? np_overflow_credits : 0);

      // non-posted arrival of this cycle
      np_overflow_before = 0;
      if (rx_np_valid) begin
        bit room;
        room = np_held[Headers] < NpAdvertised[Headers] &&
            np_held[Data] + longint'(rx_np_data_credits) <= NpAdvertised[Data];
        if (rx_np_room != room)
          fail($sformatf("non-posted room %0d with %0d/%0d held and %0d needed, expected %0d",
                         rx_np_room, np_held[Headers], np_held[Data], rx_np_data_credits, room));
        if (room) begin
          np_accepted++;
          if (rx_np_data_credits == 0 && chance(50)) np_reads++;
          else np_local.push_back(int'(rx_np_data_credits));
        end else begin
          if (np_held[Headers] >= NpAdvertised[Headers]) np_refused_headers++;
          else np_refused_data++;
          np_overflow_before = 1;
          np_overflow_credits = int'(rx_np_data_credits);
        end
        np_held[Headers] += 1;
        np_held[Data] += longint'(rx_np_data_credits);
      end
      np_held[Headers] -= longint'(rx_release_nph);
      np_held[Data] -= longint'(rx_release_npd);

      if (arrival_valid && !arrival_queued) begin
        if (oneway_sender) misses_sender++;
        else misses_two_way++;
      end
      for (int c = 0; c < 2; c++) begin
        owed[c] += received[c];
        queued[c] -= queue_release[c];
        if (arrival_valid && arrival_queued) queued[c] += received[c];
      end
      arrival_valid = rx_posted_valid;
      arrival_queued = rx_posted_queued;
      arrival_credits = rx_posted_data_credits;
      was_sender  = oneway_sender;
      was_running = oneway_sender && !pacer_stop;
    end
  end

  // ------------------------------------------------------------------
  // Partner controller and posted queue

  longint partner_limit[2];
  longint partner_used[2];
  int     queue_credits[$];
  longint queue_data;
  int     send_percent = 50;
  int     drain_percent = 40;
  int     lump_percent = 0;
  int     refuse_percent = 0;
  int     big_percent = 10;
  bit     flood = 0;

  function automatic void partner_reset();
    for (int c = 0; c < 2; c++) begin
      partner_limit[c] = Advertised[c];
      partner_used[c] = 0;
    end
    queue_credits.delete();
    queue_data = 0;
  endfunction

  int     np_percent = 30;
  int     np_release_percent = 30;

  function automatic int pick_np_credits();
    int pick = $urandom % 100;
    if (pick < 60) return 0;
    if (pick < 90) return 1 + $urandom % 2;
    if (pick < 98) return 8;
    return 256;
  endfunction

  function automatic int pick_credits();
    int pick = $urandom % 100;
    if (pick < 10) return 0;
    if (pick < 10 + big_percent) return flood ? 64 : 256;
    if (pick < 70) return 1 + $urandom % 4;
    return 1 + $urandom % 64;
  endfunction

  always @(negedge clk) begin
    // the controller restarts from its advertised credits after a reset, and adds the
    // releases on the outputs to its limits
    if (!rst_n) partner_reset();
    partner_limit[Headers] += longint'(rx_release_ph);
    partner_limit[Data] += longint'(rx_release_pd);

    // the queue retires records that came in earlier cycles, one or all at once
    posted_release_valid <= 1'b0;
    posted_release_ph <= 8'($urandom);
    posted_release_pd <= 12'($urandom);
    posted_release_retired <= 1'($urandom);
    posted_other_ph <= 8'($urandom);
    posted_other_pd <= 12'($urandom);
    if (rst_n && queue_credits.size() != 0) begin
      if (chance(lump_percent)) begin
        posted_release_valid <= 1'b1;
        posted_release_ph <= 8'(queue_credits.size());
        posted_release_pd <= 12'(queue_data);
        queue_credits.delete();
        queue_data = 0;
      end else if (chance(drain_percent)) begin
        int credits;
        credits = queue_credits.pop_front();
        posted_release_valid <= 1'b1;
        posted_release_ph <= 8'd1;
        posted_release_pd <= 12'(credits);
        queue_data -= credits;
      end
    end

    // a posted TLP within the partner's credits, and its entry if the queue has room
    rx_posted_valid <= 1'b0;
    rx_posted_data_credits <= 9'($urandom);
    rx_posted_queued <= 1'($urandom);
    if (rst_n && chance(send_percent)) begin
      int credits;
      credits = pick_credits();
      if (flood || (partner_used[Headers] + 1 <= partner_limit[Headers] &&
                    partner_used[Data] + credits <= partner_limit[Data])) begin
        bit room;
        room = queue_credits.size() < QueueEntries && queue_data + credits <= Advertised[Data] &&
            !chance(refuse_percent);
        partner_used[Headers] += 1;
        partner_used[Data] += credits;
        rx_posted_valid <= 1'b1;
        rx_posted_data_credits <= 9'(credits);
        rx_posted_queued <= room;
        if (room) begin
          queue_credits.push_back(credits);
          queue_data += credits;
        end
      end
    end

    // non-posted requests with no regard to credits, released one local and one forwarded
    // at a time
    rx_np_valid <= rst_n && chance(np_percent);
    rx_np_data_credits <= pick_np_credits();
    np_release_valid <= 1'b0;
    np_release_data_credits <= 9'($urandom);
    read_release_valid <= 1'b0;
    if (rst_n && np_local.size() != 0 && chance(np_release_percent)) begin
      np_release_valid <= 1'b1;
      np_release_data_credits <= 9'(np_local.pop_front());
    end
    if (rst_n && np_reads != 0 && chance(np_release_percent)) begin
      read_release_valid <= 1'b1;
      np_reads--;
    end
  end

  // ------------------------------------------------------------------
  // Mode sequence, as the commit sequencer drives it

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic port_reset();
    rst_n <= 1'b0;
    wait_cycles(1 + $urandom % 4);
    rst_n <= 1'b1;
  endtask

  task automatic pick_fields(int phase);
    case (phase % 4)
      0: begin
        pacer_header_credits <= 8'd4;
        pacer_data_credits   <= 12'd64;
      end
      1: begin
        pacer_header_credits <= '1;
        pacer_data_credits   <= '1;
      end
      2: begin
        pacer_header_credits <= '0;
        pacer_data_credits   <= '0;
      end
      default: begin
        pacer_header_credits <= 8'($urandom % 20);
        pacer_data_credits   <= 12'($urandom % 300);
      end
    endcase
  endtask

  // Leave the mode: stop the pacer, wait until the queue covers what is owed, then flip.
  // An early leave has the pacer return every owed credit while the queue keeps its
  // records, so the exit starts short of them, and the partner then sends TLPs that find
  // no queue entry before the queue's releases make up the difference.
  task automatic leave(bit early, bit reset_after);
    int guard = 0;
    if (early) begin
      drain_percent = 0;
      refuse_percent = 0;
      send_percent = 100;
      pacer_stop <= 1'b0;
      wait_cycles(30);
      send_percent = 0;
      pacer_interval <= 16'd1;
      pacer_header_credits <= '1;
      pacer_data_credits <= '1;
      wait_cycles(20);
    end
    pacer_stop <= 1'b1;
    drain_percent = early ? 0 : 30;
    wait_cycles(1 + $urandom % 3);
    while (!early && !exit_ready && guard < 20000) begin
      wait_cycles(1);
      guard++;
    end
    if (guard >= 20000) fail("exit_ready never came");
    wait_cycles($urandom % 8);
    oneway_sender <= 1'b0;
    if (early) begin
      send_percent = 100;
      refuse_percent = 100;
      wait_cycles(10 + $urandom % 20);
      send_percent = 50;
      refuse_percent = 0;
      drain_percent = 30;
    end
    if (reset_after) begin
      // the partner's reset while the exit is still being released
      wait_cycles(2);
      port_reset();
    end
    wait_cycles(1 + $urandom % 6);
    pacer_stop <= 1'b0;
  endtask

  initial begin
    void'($value$plusargs("phases=%d", phases));
    void'($value$plusargs("sender_cycles=%d", sender_cycles));
    model_reset();
    wait_cycles(4);
    rst_n <= 1'b1;

    for (int phase = 0; phase < phases; phase++) begin
      bit early;
      early = (phase % 7 == 5);

      // two-way traffic, now and then a partner beyond its credits
      send_percent = 20 + $urandom % 70;
      drain_percent = 20 + $urandom % 70;
      lump_percent = chance(30) ? 2 : 0;
      refuse_percent = (phase % 3 == 1) ? 1 : 0;
      big_percent = 10;
      np_percent = 10 + $urandom % 60;
      np_release_percent = 10 + $urandom % 60;
      wait_cycles(300 + $urandom % 500);

      // into the mode
      pacer_interval <= 16'(Intervals[phase % 6]);
      pick_fields(phase);
      drain_percent = $urandom % 60;
      refuse_percent = 3;
      wait_cycles(1);
      oneway_sender <= 1'b1;
      for (int step = 0; step < sender_cycles; step++) begin
        @(negedge clk);
        // a refused commit stops the pacer for a while
        if (phase % 3 == 0 && $urandom % 1000 < 2 && !pacer_stop) begin
          pacer_stop <= 1'b1;
          fork
            begin
              wait_cycles(1 + $urandom % 40);
              pacer_stop <= 1'b0;
            end
          join_none
        end
        if (step == sender_cycles / 2 && phase % 5 == 2) begin
          pacer_header_credits <= 8'($urandom);
          pacer_data_credits   <= 12'($urandom);
          if (chance(50)) pacer_interval <= 16'(1 + $urandom % 5);
        end
        if (step == sender_cycles / 3 && phase % 6 == 4) port_reset();
      end
      wait fork;

      // a partner far beyond its credits while a commit leaves, so the exit spills
      if (phase % 4 == 3) begin
        pacer_stop <= 1'b1;
        drain_percent = 0;
        flood = 1;
        send_percent = 100;
        big_percent = 40;
        wait_cycles(300 + $urandom % 100);
        flood = 0;
        send_percent = 50;
      end

      leave(early, phase % 8 == 7);
    end

    send_percent = 0;
    drain_percent = 100;
    wait_cycles(200);

    $display("non-posted: %0d with room, %0d without a header, %0d without data", np_accepted,
             np_refused_headers, np_refused_data);
    if (np_accepted == 0 || np_refused_headers == 0 || np_refused_data == 0)
      fail("a case of the non-posted check was never seen");
    $display("grants: %0d by the field, %0d by the owed count, %0d of zero fields", grants_by_field,
             grants_by_owed, grants_of_zero_field);
    foreach (Intervals[i])
      $display("grants at interval %0d: %0d", Intervals[i], grants_at_interval[i]);
    $display("exits: %0d, %0d spilled over cycles, %0d before the queue was covered, %0d with a queue release",
             exits, exits_spilled, exits_short, exits_with_queue);
    $display("resumes %0d, misses %0d as the sender, %0d out of the mode and %0d in a short exit, resets %0d as the sender and %0d in an exit",
             resumes, misses_sender, misses_two_way, misses_exit_short, resets_sender, resets_exit);
    if (grants_by_field == 0 || grants_by_owed == 0 || grants_of_zero_field == 0)
      fail("a kind of grant was never seen");
    foreach (grants_at_interval[i])
      if (grants_at_interval[i] == 0) fail($sformatf("no grant at interval %0d", Intervals[i]));
    if (exits == 0 || exits_spilled == 0 || exits_short == 0 || exits_with_queue == 0)
      fail("a kind of exit was never seen");
    if (resumes == 0 || misses_sender == 0 || misses_two_way == 0 || misses_exit_short == 0 ||
        resets_sender == 0 || resets_exit == 0)
      fail("a case of the mode was never seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
