// Overflow groups of the posted queue: the credits of receiver overflows, held until
// every record queued ahead of them has retired. The front group counts those records down
// and is released once none is left, a share per cycle that leaves room in the release
// fields for a record retiring in the same cycle. Later overflows gather in the back group,
// which moves up when the front one is empty, so a partner that keeps overrunning cannot
// hold the front group back.

`include "ipn_defs.vh"

module ipn_overflow_groups (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire dropping,

    input wire                            overflow_valid,
    input wire [`IPN_TLP_DATA_CRED_W-1:0] overflow_credits,
    input wire [       `IPN_PQ_ENTRY_W:0] queued_records,
    input wire                            retire,

    output wire                       due,
    output wire [ `IPN_REL_HDR_W-1:0] share_headers,
    output wire [`IPN_REL_DATA_W-1:0] share_data
);

  localparam integer QueuedW = `IPN_PQ_ENTRY_W;
  localparam integer HdrW = `IPN_HDR_CRED_W;
  localparam integer DataW = `IPN_DATA_CRED_W;
  localparam integer CreditPad = DataW - `IPN_TLP_DATA_CRED_W;
  localparam integer RelHdrPad = HdrW - `IPN_REL_HDR_W;
  localparam integer RelDataPad = DataW - `IPN_REL_DATA_W;
  localparam reg [HdrW-1:0] OneHeader = 1;
  localparam reg [QueuedW:0] OneRecord = 1;

  // Largest data credits of one record (Length 0, 1024 DWs)
  localparam reg [DataW-1:0] RecordDataMax = 1 << (`IPN_TLP_DATA_CRED_W - 1);

  // Largest share of a cycle, leaving room for one retiring record
  localparam reg [HdrW-1:0] TakeHeadersMax = {{RelHdrPad{1'b0}}, {`IPN_REL_HDR_W{1'b1}}} -
      OneHeader;
  localparam reg [DataW-1:0] TakeDataMax = {{RelDataPad{1'b0}}, {`IPN_REL_DATA_W{1'b1}}} -
      RecordDataMax;

  reg              front_valid_reg;
  reg  [QueuedW:0] front_ahead_reg;
  reg  [ HdrW-1:0] front_headers_reg;
  reg  [DataW-1:0] front_data_reg;
  reg              back_valid_reg;
  reg  [QueuedW:0] back_ahead_reg;
  reg  [ HdrW-1:0] back_headers_reg;
  reg  [DataW-1:0] back_data_reg;
  reg              front_valid_next;
  reg  [QueuedW:0] front_ahead_next;
  reg  [ HdrW-1:0] front_headers_next;
  reg  [DataW-1:0] front_data_next;
  reg              back_valid_next;
  reg  [QueuedW:0] back_ahead_next;
  reg  [ HdrW-1:0] back_headers_next;
  reg  [DataW-1:0] back_data_next;

  wire             front_due;
  wire             front_done;
  wire [ HdrW-1:0] take_headers;
  wire [DataW-1:0] take_data;
  wire [QueuedW:0] front_ahead_less;
  wire [QueuedW:0] back_ahead_less;
  wire [QueuedW:0] queued_less;
  wire [QueuedW:0] front_ahead_left;
  wire [QueuedW:0] back_ahead_left;
  wire [QueuedW:0] overflow_ahead;
  wire [   HdrW:0] back_headers_base;
  wire [  DataW:0] back_data_base;
  wire [   HdrW:0] back_headers_sum;
  wire [  DataW:0] back_data_sum;

  assign front_due = front_valid_reg && (front_ahead_reg == 0) && !dropping;
  assign take_headers = (front_headers_reg > TakeHeadersMax) ? TakeHeadersMax : front_headers_reg;
  assign take_data = (front_data_reg > TakeDataMax) ? TakeDataMax : front_data_reg;
  assign front_done = front_due && (front_headers_reg <= TakeHeadersMax) &&
      (front_data_reg <= TakeDataMax);

  // Retirement comes late, so it only picks between counts formed from registers
  assign front_ahead_less = front_ahead_reg - OneRecord;
  assign back_ahead_less = back_ahead_reg - OneRecord;
  assign queued_less = queued_records - OneRecord;
  assign front_ahead_left = (retire && (front_ahead_reg != 0)) ? front_ahead_less : front_ahead_reg;
  assign back_ahead_left = (retire && (back_ahead_reg != 0)) ? back_ahead_less : back_ahead_reg;
  assign overflow_ahead = dropping ? {(QueuedW + 1) {1'b0}} : retire ? queued_less : queued_records;

  // Counts saturate, as only a partner far beyond its credits could fill them. The sums are
  // formed from the registers, and the front group's completion, which the queue's drop
  // decides late, only picks between them and the new overflow's own credits.
  assign back_headers_base = {1'b0, back_headers_reg} + {1'b0, OneHeader};
  assign back_data_base = {1'b0, back_data_reg} + {{(CreditPad + 1) {1'b0}}, overflow_credits};
  assign back_headers_sum = front_done ? {1'b0, OneHeader} : back_headers_base;
  assign back_data_sum = front_done ? {{(CreditPad + 1) {1'b0}}, overflow_credits} : back_data_base;

  always @* begin
    front_valid_next   = front_valid_reg;
    front_ahead_next   = dropping ? {(QueuedW + 1) {1'b0}} : front_ahead_left;
    front_headers_next = front_headers_reg;
    front_data_next    = front_data_reg;
    back_valid_next    = back_valid_reg;
    back_ahead_next    = dropping ? {(QueuedW + 1) {1'b0}} : back_ahead_left;
    back_headers_next  = back_headers_reg;
    back_data_next     = back_data_reg;

    if (front_done) begin
      front_valid_next   = back_valid_reg;
      front_ahead_next   = back_ahead_next;
      front_headers_next = back_headers_reg;
      front_data_next    = back_data_reg;
      back_valid_next    = 1'b0;
      back_ahead_next    = {(QueuedW + 1) {1'b0}};
      back_headers_next  = {HdrW{1'b0}};
      back_data_next     = {DataW{1'b0}};
    end else if (front_due) begin
      front_headers_next = front_headers_reg - take_headers;
      front_data_next    = front_data_reg - take_data;
    end

    if (overflow_valid) begin
      if (front_valid_next) begin
        back_valid_next = 1'b1;
        back_ahead_next = overflow_ahead;
        back_headers_next = back_headers_sum[HdrW] ? {HdrW{1'b1}} :
            back_headers_sum[HdrW-1:0];
        back_data_next    = back_data_sum[DataW] ? {DataW{1'b1}} :
            back_data_sum[DataW-1:0];
      end else begin
        front_valid_next   = 1'b1;
        front_ahead_next   = overflow_ahead;
        front_headers_next = OneHeader;
        front_data_next    = {{CreditPad{1'b0}}, overflow_credits};
      end
    end
  end

  // A drop of the queue leaves nothing ahead, and a reset of the ingress port clears both
  // groups, as its controller restarts its credits.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      front_valid_reg   <= 1'b0;
      front_ahead_reg   <= {(QueuedW + 1) {1'b0}};
      front_headers_reg <= {HdrW{1'b0}};
      front_data_reg    <= {DataW{1'b0}};
      back_valid_reg    <= 1'b0;
      back_ahead_reg    <= {(QueuedW + 1) {1'b0}};
      back_headers_reg  <= {HdrW{1'b0}};
      back_data_reg     <= {DataW{1'b0}};
    end else begin
      front_valid_reg   <= front_valid_next;
      front_ahead_reg   <= front_ahead_next;
      front_headers_reg <= front_headers_next;
      front_data_reg    <= front_data_next;
      back_valid_reg    <= back_valid_next;
      back_ahead_reg    <= back_ahead_next;
      back_headers_reg  <= back_headers_next;
      back_data_reg     <= back_data_next;
    end
  end

  assign due = front_due;
  assign share_headers = take_headers[`IPN_REL_HDR_W-1:0];
  assign share_data = take_data[`IPN_REL_DATA_W-1:0];

endmodule
