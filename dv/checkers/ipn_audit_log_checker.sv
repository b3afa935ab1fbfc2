// Assertions for ipn_audit_log

`include "ipn_defs.vh"

module ipn_audit_log_checker (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       host_rec_valid,
    input logic [     `IPN_HDR_W-1:0] host_rec_header,
    input logic [  `IPN_REASON_W-1:0] host_rec_reason,
    input logic [`IPN_ERR_TYPE_W-1:0] host_rec_err_type,
    input logic                       host_rec_epoch,
    input logic                       host_rec_posted,
    input logic                       secure_rec_valid,
    input logic [     `IPN_HDR_W-1:0] secure_rec_header,
    input logic [  `IPN_REASON_W-1:0] secure_rec_reason,
    input logic [`IPN_ERR_TYPE_W-1:0] secure_rec_err_type,
    input logic                       secure_rec_epoch,
    input logic                       secure_rec_posted,
    input logic                       slow_rec_valid,
    input logic                       slow_rec_ready,
    input logic [     `IPN_HDR_W-1:0] slow_rec_header,
    input logic [  `IPN_REASON_W-1:0] slow_rec_reason,
    input logic [`IPN_ERR_TYPE_W-1:0] slow_rec_err_type,
    input logic                       slow_rec_port,
    input logic                       slow_rec_epoch,
    input logic                       slow_rec_posted,
    input logic [                3:0] rec_lost_count,
    input logic [               31:0] time_us,
    input logic [                8:0] log_count,
    input logic [               15:0] log_dropped,
    input logic [              255:0] log_data,
    input logic                       log_pop,
    input logic                       log_written,
    input logic                       log_drop_event,
    input logic                       even_wr_en,
    input logic [                6:0] even_wr_row,
    input logic                       even_rd_en,
    input logic [                6:0] even_rd_row,
    input logic                       odd_wr_en,
    input logic [                6:0] odd_wr_row,
    input logic                       odd_rd_en,
    input logic [                6:0] odd_rd_row
);

  function automatic logic [255:0] image(input logic [127:0] header, input logic [3:0] reason,
                                         input logic [4:0] err_type, input logic port,
                                         input logic epoch, input logic posted,
                                         input logic [31:0] stamp);
    return {64'd0, stamp, 20'd0, posted, epoch, port, err_type, reason, header};
  endfunction

  // Records offered in this cycle, in the order they must be kept
  logic [255:0] offered[3];
  int offered_count;
  int stored;
  logic slow_take;

  always_comb begin
    offered_count = 0;
    offered[0] = '0;
    offered[1] = '0;
    offered[2] = '0;
    slow_take = slow_rec_valid && slow_rec_ready;
    if (host_rec_valid) begin
      offered[offered_count] = image(host_rec_header, host_rec_reason, host_rec_err_type, 1'b0,
                                     host_rec_epoch, host_rec_posted, time_us);
      offered_count++;
    end
    if (secure_rec_valid) begin
      offered[offered_count] = image(secure_rec_header, secure_rec_reason, secure_rec_err_type,
                                     1'b1, secure_rec_epoch, secure_rec_posted, time_us);
      offered_count++;
    end
    if (slow_take) begin
      offered[offered_count] = image(slow_rec_header, slow_rec_reason, slow_rec_err_type,
                                     slow_rec_port, slow_rec_epoch, slow_rec_posted, time_us);
      offered_count++;
    end
    stored = (offered_count < 256 - log_count) ? offered_count : 256 - log_count;
  end

  // Mirror of the log, filled from the offered records
  logic [255:0] mirror[256];
  logic [7:0] mirror_head;
  logic [8:0] mirror_count;
  logic [16:0] mirror_dropped;
  logic past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mirror_head <= 0;
      mirror_count <= 0;
      mirror_dropped <= 0;
      past_valid <= 0;
    end else begin
      automatic int pop = log_pop && (mirror_count != 0);
      automatic int dropped = mirror_dropped + offered_count - stored + rec_lost_count;
      past_valid <= 1;
      for (int i = 0; i < stored; i++) mirror[8'(mirror_head+mirror_count+i)] <= offered[i];
      mirror_head <= mirror_head + 8'(pop);
      mirror_count <= mirror_count + 9'(stored) - 9'(pop);
      mirror_dropped <= (dropped > 16'hFFFF) ? 17'hFFFF : 17'(dropped);
    end
  end

  // Occupancy and drop count
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= 9'd256);
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> log_count == mirror_count);
  a_pop_empty_no_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && log_pop && log_count == 0 |=> log_count == 9'($past(stored)));
  a_dropped_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid |-> log_dropped == mirror_dropped[15:0]);

  // Order: the head is always the oldest record kept
  a_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && log_count != 0 |-> log_data == mirror[mirror_head]);
  a_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) log_count == 0 |-> log_data == '0);

  // Write slots and events
  a_slow_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      slow_rec_ready == !(host_rec_valid && secure_rec_valid));
  a_written :
  assert property (@(posedge clk) disable iff (!rst_n) log_written == (stored != 0));
  a_drop_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_drop_event == ((stored != offered_count) || (rec_lost_count != 0)));

  // The RAMs never see a read and a write of one row in a cycle
  a_even_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(even_wr_en && even_rd_en && even_wr_row == even_rd_row));
  a_odd_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(odd_wr_en && odd_rd_en && odd_wr_row == odd_rd_row));

  c_full : cover property (@(posedge clk) disable iff (!rst_n) log_count == 9'd256);
  c_pop_two_writes :
  cover property (@(posedge clk) disable iff (!rst_n) log_pop && log_count != 0 && stored == 2);
  c_pop_empty : cover property (@(posedge clk) disable iff (!rst_n) log_pop && log_count == 0);

endmodule

bind ipn_audit_log ipn_audit_log_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_rec_valid     (host_rec_valid),
    .host_rec_header    (host_rec_header),
    .host_rec_reason    (host_rec_reason),
    .host_rec_err_type  (host_rec_err_type),
    .host_rec_epoch     (host_rec_epoch),
    .host_rec_posted    (host_rec_posted),
    .secure_rec_valid   (secure_rec_valid),
    .secure_rec_header  (secure_rec_header),
    .secure_rec_reason  (secure_rec_reason),
    .secure_rec_err_type(secure_rec_err_type),
    .secure_rec_epoch   (secure_rec_epoch),
    .secure_rec_posted  (secure_rec_posted),
    .slow_rec_valid     (slow_rec_valid),
    .slow_rec_ready     (slow_rec_ready),
    .slow_rec_header    (slow_rec_header),
    .slow_rec_reason    (slow_rec_reason),
    .slow_rec_err_type  (slow_rec_err_type),
    .slow_rec_port      (slow_rec_port),
    .slow_rec_epoch     (slow_rec_epoch),
    .slow_rec_posted    (slow_rec_posted),
    .rec_lost_count     (rec_lost_count),
    .time_us            (time_us),
    .log_count          (log_count),
    .log_dropped        (log_dropped),
    .log_data           (log_data),
    .log_pop            (log_pop),
    .log_written        (log_written),
    .log_drop_event     (log_drop_event),
    .even_wr_en         (even_wr_en),
    .even_wr_row        (even_wr_row),
    .even_rd_en         (even_rd_en),
    .even_rd_row        (even_rd_row),
    .odd_wr_en          (odd_wr_en),
    .odd_wr_row         (odd_wr_row),
    .odd_rd_en          (odd_rd_en),
    .odd_rd_row         (odd_rd_row)
);
