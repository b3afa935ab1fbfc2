// Audit log of 256 records in two RAM banks of even and odd slots, so the two records of a
// cycle always land in different banks. Arrival records are stored in the cycle they come,
// the slow record only when a slot is left, and records that find the log full are counted.
// The oldest record sits in a register and the one behind it is read every cycle, so a pop
// refills the head at once and LOG_DATA can be read in any cycle.

`include "ipn_defs.vh"

module ipn_audit_log (
    input wire clk,
    input wire rst_n,

    // arrival records
    input wire                       host_rec_valid,
    input wire [     `IPN_HDR_W-1:0] host_rec_header,
    input wire [  `IPN_REASON_W-1:0] host_rec_reason,
    input wire [`IPN_ERR_TYPE_W-1:0] host_rec_err_type,
    input wire                       host_rec_epoch,
    input wire                       host_rec_posted,
    input wire                       secure_rec_valid,
    input wire [     `IPN_HDR_W-1:0] secure_rec_header,
    input wire [  `IPN_REASON_W-1:0] secure_rec_reason,
    input wire [`IPN_ERR_TYPE_W-1:0] secure_rec_err_type,
    input wire                       secure_rec_epoch,
    input wire                       secure_rec_posted,

    // slow records
    input  wire                       slow_rec_valid,
    output wire                       slow_rec_ready,
    input  wire [     `IPN_HDR_W-1:0] slow_rec_header,
    input  wire [  `IPN_REASON_W-1:0] slow_rec_reason,
    input  wire [`IPN_ERR_TYPE_W-1:0] slow_rec_err_type,
    input  wire                       slow_rec_port,
    input  wire                       slow_rec_epoch,
    input  wire                       slow_rec_posted,

    // records lost on the way, counted as dropped
    input wire [3:0] rec_lost_count,

    input wire [31:0] time_us,

    // register side
    output wire [  8:0] log_count,
    output wire [ 15:0] log_dropped,
    output wire [255:0] log_data,
    input  wire         log_pop,
    output wire         log_written,
    output wire         log_drop_event
);

  localparam integer HeaderWidth = `IPN_HDR_W;
  localparam integer FieldsWidth = 12;
  localparam integer RecordWidth = HeaderWidth + FieldsWidth + 32;
  localparam integer IndexWidth = 8;
  localparam integer CountWidth = IndexWidth + 1;
  localparam integer RowWidth = IndexWidth - 1;
  localparam integer Rows = 128;
  localparam integer DroppedWidth = 16;
  localparam reg [CountWidth-1:0] Capacity = {1'b1, {IndexWidth{1'b0}}};

  // Record as stored: header, word 4 fields, TIME_US
  function automatic [RecordWidth-1:0] pack;
    input [HeaderWidth-1:0] header;
    input [`IPN_REASON_W-1:0] reason;
    input [`IPN_ERR_TYPE_W-1:0] err_type;
    input port;
    input epoch;
    input posted;
    input [31:0] time_stamp;
    begin
      pack = {time_stamp, posted, epoch, port, err_type, reason, header};
    end
  endfunction

  reg  [  IndexWidth-1:0] head_plus1_reg;
  reg  [  IndexWidth-1:0] head_plus2_reg;
  reg  [  IndexWidth-1:0] tail_reg;
  reg  [  CountWidth-1:0] count_reg;
  reg  [DroppedWidth-1:0] dropped_reg;

  // Slot assignment
  // Records of one cycle are ordered host, secure, slow.
  wire [ RecordWidth-1:0] host_record;
  wire [ RecordWidth-1:0] secure_record;
  wire [ RecordWidth-1:0] slow_record;
  wire [ RecordWidth-1:0] first_record;
  wire [ RecordWidth-1:0] second_record;
  wire                    slow_take;
  wire [             1:0] offered;
  wire [  CountWidth-1:0] space;
  wire                    store_first;
  wire                    store_second;
  wire [             1:0] stored;
  wire [             1:0] dropped_now;

  assign host_record = pack(
      host_rec_header,
      host_rec_reason,
      host_rec_err_type,
      `IPN_SIDE_HOST,
      host_rec_epoch,
      host_rec_posted,
      time_us
  );
  assign secure_record = pack(
      secure_rec_header,
      secure_rec_reason,
      secure_rec_err_type,
      `IPN_SIDE_SECURE,
      secure_rec_epoch,
      secure_rec_posted,
      time_us
  );
  assign slow_record = pack(
      slow_rec_header,
      slow_rec_reason,
      slow_rec_err_type,
      slow_rec_port,
      slow_rec_epoch,
      slow_rec_posted,
      time_us
  );

  assign slow_rec_ready = !(host_rec_valid && secure_rec_valid);
  assign slow_take = slow_rec_valid && slow_rec_ready;
  assign offered = {1'b0, host_rec_valid} + {1'b0, secure_rec_valid} + {1'b0, slow_take};
  assign first_record = host_rec_valid ? host_record :
      secure_rec_valid ? secure_record : slow_record;
  assign second_record = (host_rec_valid && secure_rec_valid) ? secure_record : slow_record;

  // A pop frees its slot only for the next cycle.
  assign space = Capacity - count_reg;
  assign store_first = (offered != 2'd0) && (space != {CountWidth{1'b0}});
  assign store_second = (offered == 2'd2) && (space > {{(CountWidth - 1) {1'b0}}, 1'b1});
  assign stored = {1'b0, store_first} + {1'b0, store_second};
  assign dropped_now = offered - stored;

  // Bank writes
  // The first record goes to slot tail and the second to tail + 1, one per bank.
  wire [   RowWidth-1:0] tail_row;
  wire [   RowWidth-1:0] tail_row_next;
  wire                   even_wr_en;
  wire [   RowWidth-1:0] even_wr_row;
  wire [RecordWidth-1:0] even_wr_data;
  wire                   odd_wr_en;
  wire [   RowWidth-1:0] odd_wr_row;
  wire [RecordWidth-1:0] odd_wr_data;

  assign tail_row = tail_reg[IndexWidth-1:1];
  assign tail_row_next = tail_row + {{(RowWidth - 1) {1'b0}}, 1'b1};
  assign even_wr_en = tail_reg[0] ? store_second : store_first;
  assign even_wr_row = tail_reg[0] ? tail_row_next : tail_row;
  assign even_wr_data = tail_reg[0] ? second_record : first_record;
  assign odd_wr_en = tail_reg[0] ? store_first : store_second;
  assign odd_wr_row = tail_row;
  assign odd_wr_data = tail_reg[0] ? first_record : second_record;

  // Reads of the records behind the head
  // Slots head + 1 and head + 2 lie in different banks, so every cycle we read both, and
  // the next cycle takes the one that follows the head after that cycle's pop. The pop
  // is late in the cycle, so it only steers the choice after the RAMs. When one of the
  // two slots is being written its read is skipped and the written record is caught
  // instead, because the RAMs must never read and write one address together. Those
  // slots can only be written while the log holds at most two records, so the log cannot
  // be full and every offered record is stored.
  wire                   any_offered;
  wire                   two_offered;
  wire                   count_is_0;
  wire                   count_is_1;
  wire                   count_is_2;
  wire                   catch_next;
  wire                   catch_after;
  wire [RecordWidth-1:0] catch_next_record;
  wire [RecordWidth-1:0] catch_after_record;
  wire                   next_bank;
  wire [   RowWidth-1:0] even_rd_row;
  wire [   RowWidth-1:0] odd_rd_row;
  wire                   even_rd_en;
  wire                   odd_rd_en;
  wire [RecordWidth-1:0] even_rd_data;
  wire [RecordWidth-1:0] odd_rd_data;

  assign any_offered = host_rec_valid || secure_rec_valid || slow_rec_valid;
  assign two_offered = (host_rec_valid && secure_rec_valid) ||
      ((host_rec_valid || secure_rec_valid) && slow_rec_valid);
  assign count_is_0 = (count_reg == {CountWidth{1'b0}});
  assign count_is_1 = (count_reg == {{(CountWidth - 1) {1'b0}}, 1'b1});
  assign count_is_2 = (count_reg == {{(CountWidth - 2) {1'b0}}, 2'd2});

  assign catch_next = (count_is_1 && any_offered) || (count_is_0 && two_offered);
  assign catch_after = (count_is_2 && any_offered) || (count_is_1 && two_offered);
  assign catch_next_record = count_is_1 ? first_record : second_record;
  assign catch_after_record = count_is_2 ? first_record : second_record;

  assign next_bank = head_plus1_reg[0];
  assign even_rd_row = next_bank ? head_plus2_reg[IndexWidth-1:1] : head_plus1_reg[IndexWidth-1:1];
  assign odd_rd_row = next_bank ? head_plus1_reg[IndexWidth-1:1] : head_plus2_reg[IndexWidth-1:1];
  assign even_rd_en = next_bank ? !catch_after : !catch_next;
  assign odd_rd_en = next_bank ? !catch_next : !catch_after;

  ipn_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(RecordWidth)
  ) u_even_bank (
      .clk    (clk),
      .wr_en  (even_wr_en),
      .wr_addr(even_wr_row),
      .wr_data(even_wr_data),
      .rd_en  (even_rd_en),
      .rd_addr(even_rd_row),
      .rd_data(even_rd_data)
  );

  ipn_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(RecordWidth)
  ) u_odd_bank (
      .clk    (clk),
      .wr_en  (odd_wr_en),
      .wr_addr(odd_wr_row),
      .wr_data(odd_wr_data),
      .rd_en  (odd_rd_en),
      .rd_addr(odd_rd_row),
      .rd_data(odd_rd_data)
  );

  wire                   do_pop;
  reg                    popped_reg;
  reg                    next_bank_reg;
  reg                    caught_next_reg;
  reg                    caught_after_reg;
  reg  [RecordWidth-1:0] caught_next_record_reg;
  reg  [RecordWidth-1:0] caught_after_record_reg;
  wire [RecordWidth-1:0] read_next_record;
  wire [RecordWidth-1:0] read_after_record;
  wire [RecordWidth-1:0] next_record;

  assign do_pop = log_pop && !count_is_0;

  always @(posedge clk) begin
    if (!rst_n) begin
      popped_reg       <= 1'b0;
      next_bank_reg    <= 1'b0;
      caught_next_reg  <= 1'b0;
      caught_after_reg <= 1'b0;
    end else begin
      popped_reg       <= do_pop;
      next_bank_reg    <= next_bank;
      caught_next_reg  <= catch_next;
      caught_after_reg <= catch_after;
    end
  end

  always @(posedge clk) begin
    if (catch_next) begin
      caught_next_record_reg <= catch_next_record;
    end
    if (catch_after) begin
      caught_after_record_reg <= catch_after_record;
    end
  end

  // The record now behind the head
  assign read_next_record = next_bank_reg ? odd_rd_data : even_rd_data;
  assign read_after_record = next_bank_reg ? even_rd_data : odd_rd_data;
  assign next_record = popped_reg ?
      (caught_after_reg ? caught_after_record_reg : read_after_record) :
      (caught_next_reg ? caught_next_record_reg : read_next_record);

  // Head record
  // An empty log, or one whose only record is popped, takes the first record written in
  // this cycle as its head. The pop comes late from the AXI write, so at every edge we
  // keep both heads, the one without a pop and the one a pop would bring, and the pop
  // registered in popped_reg picks between them in the next cycle.
  reg  [RecordWidth-1:0] head_kept_reg;
  reg  [RecordWidth-1:0] head_popped_reg;
  wire [RecordWidth-1:0] head_record;

  assign head_record = popped_reg ? head_popped_reg : head_kept_reg;

  always @(posedge clk) begin
    head_kept_reg   <= count_is_0 ? first_record : head_record;
    head_popped_reg <= (count_is_0 || count_is_1) ? first_record : next_record;
  end

  // Pointers, count and drops
  // The drops of a cycle are held in a register and added to the count a cycle later,
  // because the offers come late. The count shown adds the held drops, so it is the same
  // as if they had been added at once.
  reg  [           1:0] dropped_held_reg;
  wire [DroppedWidth:0] dropped_sum;
  wire [DroppedWidth:0] dropped_shown;

  assign dropped_sum = {1'b0, dropped_reg} + {{(DroppedWidth - 1) {1'b0}}, dropped_held_reg} +
      {{(DroppedWidth - 3) {1'b0}}, rec_lost_count};
  assign dropped_shown = {1'b0, dropped_reg} + {{(DroppedWidth - 1) {1'b0}}, dropped_held_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_plus1_reg   <= {{(IndexWidth - 1) {1'b0}}, 1'b1};
      head_plus2_reg   <= {{(IndexWidth - 2) {1'b0}}, 2'd2};
      tail_reg         <= {IndexWidth{1'b0}};
      count_reg        <= {CountWidth{1'b0}};
      dropped_reg      <= {DroppedWidth{1'b0}};
      dropped_held_reg <= 2'd0;
    end else begin
      dropped_held_reg <= dropped_now;
      if (do_pop) begin
        head_plus1_reg <= head_plus2_reg;
        head_plus2_reg <= head_plus2_reg + {{(IndexWidth - 1) {1'b0}}, 1'b1};
      end
      tail_reg <= tail_reg + {{(IndexWidth - 2) {1'b0}}, stored};
      count_reg <= count_reg + {{(CountWidth - 2) {1'b0}}, stored} -
          {{(CountWidth - 1) {1'b0}}, do_pop};
      dropped_reg <= dropped_sum[DroppedWidth] ? {DroppedWidth{1'b1}} :
          dropped_sum[DroppedWidth-1:0];
    end
  end

  // Register view
  wire [31:0] fields_word;

  assign fields_word = {{(32 - FieldsWidth) {1'b0}}, head_record[HeaderWidth+:FieldsWidth]};

  assign log_count = count_reg;
  assign log_dropped = dropped_shown[DroppedWidth] ? {DroppedWidth{1'b1}} :
      dropped_shown[DroppedWidth-1:0];
  assign log_data = count_is_0 ? 256'd0 : {
    64'd0, head_record[HeaderWidth+FieldsWidth+:32], fields_word,
    head_record[0+:HeaderWidth]
  };
  assign log_written = store_first;
  assign log_drop_event = (dropped_now != 2'd0) || (rec_lost_count != 4'd0);

endmodule
