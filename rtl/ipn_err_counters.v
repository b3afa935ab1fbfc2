// Counter block of one port and its BAR0 DROP_COUNT.
// The events of a cycle are summed into one increment per counter, which is registered
// before the add, so a counter changes two cycles after its events. Only the global reset
// clears the counters, and a clear in the same cycle as an increment keeps the increment.

`include "ipn_defs.vh"

module ipn_err_counters (
    input wire clk,
    input wire rst_n,

    // translator event
    input wire                       ev_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] ev_err_type,
    input wire [  `IPN_REASON_W-1:0] ev_reason,
    input wire                       ev_posted,
    input wire                       ev_forwarded,

    // completion record of the parser and its error, if it has one
    input wire                       cpl_valid,
    input wire                       cpl_error,
    input wire [`IPN_ERR_TYPE_W-1:0] cpl_err_type,

    // read path events
    input wire                       ev_cpl_valid,
    input wire [`IPN_ERR_TYPE_W-1:0] ev_cpl_err_type,
    input wire                       ev_timeout_valid,
    input wire                       ev_abort_valid,

    // discards, drops and sent requests
    input wire       overflow_drop,
    input wire [7:0] reset_discard,
    input wire       bme_discard,
    input wire       err_sent,

    input  wire [           `IPN_CNT_COUNT-1:0] counter_clear,
    output wire [`IPN_CNT_COUNT*`IPN_CNT_W-1:0] counters,
    output wire [               `IPN_CNT_W-1:0] drop_count
);

  localparam integer CountWidth = `IPN_CNT_W;
  localparam integer CountersPerPort = `IPN_CNT_COUNT;
  localparam integer StepWidth = 8;
  localparam integer Types = 1 << `IPN_ERR_TYPE_W;
  localparam reg [Types-1:0] OneType = 1;

  function automatic [StepWidth-1:0] step_of;
    input hit;
    begin
      step_of = {{(StepWidth - 1) {1'b0}}, hit};
    end
  endfunction

  function automatic dropped_posted;
    input [`IPN_REASON_W-1:0] reason;
    begin
      case (reason)
        `IPN_REASON_ONEWAY_RECEIVER_BAR0,
        `IPN_REASON_DEST_UNAVAILABLE,
        `IPN_REASON_ONEWAY_OR_CONTAINED,
        `IPN_REASON_POLICY,
        `IPN_REASON_SECURE_RANGE:
        dropped_posted = 1'b1;
        default: dropped_posted = 1'b0;
      endcase
    end
  endfunction

  // Error type hits of each source
  wire [Types-1:0] event_hits;
  wire [Types-1:0] record_hits;
  wire [Types-1:0] read_hits;

  assign event_hits = (ev_valid && (ev_err_type != `IPN_ERR_NONE)) ? (OneType << ev_err_type) :
      {Types{1'b0}};
  assign record_hits = (cpl_valid && cpl_error) ? (OneType << cpl_err_type) : {Types{1'b0}};
  assign read_hits = ev_cpl_valid ? (OneType << ev_cpl_err_type) : {Types{1'b0}};

  // A poisoned non-posted request is reported as poisoned but answered UR
  wire poisoned_request = event_hits[`IPN_ERR_POISONED] && !ev_posted;

  // Error codes that no counter tracks
  wire unused_hits = ^{event_hits, record_hits, read_hits};

  // Increments
  wire [CountersPerPort*StepWidth-1:0] increment;

  assign increment[`IPN_CNT_RX_TLP*StepWidth+:StepWidth] = step_of(ev_valid) + step_of(cpl_valid);
  assign increment[`IPN_CNT_FWD_POSTED*StepWidth+:StepWidth] = step_of(
      ev_valid && ev_posted && ev_forwarded
  );
  assign increment[`IPN_CNT_FWD_NP*StepWidth+:StepWidth] = step_of(
      ev_valid && !ev_posted && ev_forwarded
  );
  assign increment[`IPN_CNT_DROP_POSTED*StepWidth+:StepWidth] = step_of(
      ev_valid && ev_posted && dropped_posted(ev_reason)
  );
  assign increment[`IPN_CNT_UR*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_UNSUPPORTED] || poisoned_request
  ) + step_of(
      record_hits[`IPN_ERR_UNSUPPORTED]
  );
  assign increment[`IPN_CNT_CA*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_COMPLETER_ABORT]
  ) + step_of(
      record_hits[`IPN_ERR_COMPLETER_ABORT]
  ) + step_of(
      ev_abort_valid
  );
  assign increment[`IPN_CNT_MALFORMED*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_MALFORMED]
  ) + step_of(
      record_hits[`IPN_ERR_MALFORMED]
  );
  assign increment[`IPN_CNT_POISONED*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_POISONED]
  ) + step_of(
      record_hits[`IPN_ERR_POISONED]
  ) + step_of(
      read_hits[`IPN_ERR_POISONED]
  );
  assign increment[`IPN_CNT_UNEXPECTED_CPL*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_UNEXPECTED_CPL]
  ) + step_of(
      record_hits[`IPN_ERR_UNEXPECTED_CPL]
  ) + step_of(
      read_hits[`IPN_ERR_UNEXPECTED_CPL]
  );
  assign increment[`IPN_CNT_CPL_TIMEOUT*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_CPL_TIMEOUT]
  ) + step_of(
      ev_timeout_valid
  );
  assign increment[`IPN_CNT_OVERFLOW*StepWidth+:StepWidth] = step_of(
      event_hits[`IPN_ERR_RECEIVER_OVERFLOW]
  ) + step_of(
      record_hits[`IPN_ERR_RECEIVER_OVERFLOW]
  );
  assign increment[`IPN_CNT_OVERFLOW_DROP*StepWidth+:StepWidth] = step_of(overflow_drop);
  assign increment[`IPN_CNT_RESET_DISCARD*StepWidth+:StepWidth] = reset_discard;
  assign increment[`IPN_CNT_BME_DISCARD*StepWidth+:StepWidth] = step_of(bme_discard);
  assign increment[`IPN_CNT_ERR_SENT*StepWidth+:StepWidth] = step_of(err_sent);

  // Counters
  // Increments are registered first, because the events arrive late in their cycle
  // from the parsers, translators, read paths and egress. A clear only drops the old
  // value, so an increment landing in the same cycle survives it.
  //
  // The clear comes late from the AXI address decode, so it is registered too and applied
  // a cycle later. In that cycle the counter shows the value it would have had (the
  // increment that arrived with the clear), and its register takes that increment and
  // the next one, so the delay cannot be seen from outside. The sum of the two increments
  // is registered, so the clear selects after the counter's adder and never shares it.
  reg [    CountersPerPort*StepWidth-1:0] increment_reg;
  reg [    CountersPerPort*StepWidth-1:0] increment_last_reg;
  reg [CountersPerPort*(StepWidth+1)-1:0] increment_pair_reg;
  reg [              CountersPerPort-1:0] clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      increment_reg      <= {(CountersPerPort * StepWidth) {1'b0}};
      increment_last_reg <= {(CountersPerPort * StepWidth) {1'b0}};
      clear_reg          <= {CountersPerPort{1'b0}};
    end else begin
      increment_reg      <= increment;
      increment_last_reg <= increment_reg;
      clear_reg          <= counter_clear;
    end
  end

  genvar pair;
  generate
    for (pair = 0; pair < CountersPerPort; pair = pair + 1) begin : g_pair
      always @(posedge clk) begin
        increment_pair_reg[pair*(StepWidth+1)+:StepWidth+1] <=
            {1'b0, increment_reg[pair*StepWidth+:StepWidth]} +
            {1'b0, increment[pair*StepWidth+:StepWidth]};
      end
    end
  endgenerate

  genvar index;
  generate
    for (index = 0; index < CountersPerPort; index = index + 1) begin : g_counter
      reg  [CountWidth-1:0] value_reg;
      wire [ StepWidth-1:0] step = increment_reg[index*StepWidth+:StepWidth];
      wire [ StepWidth-1:0] step_last = increment_last_reg[index*StepWidth+:StepWidth];
      wire                  clear = clear_reg[index];
      wire [   StepWidth:0] since_clear = increment_pair_reg[index*(StepWidth+1)+:StepWidth+1];

      always @(posedge clk) begin
        if (!rst_n) begin
          value_reg <= {CountWidth{1'b0}};
        end else if (clear) begin
          value_reg <= {{(CountWidth - StepWidth - 1) {1'b0}}, since_clear};
        end else if (step != 0) begin
          value_reg <= value_reg + {{(CountWidth - StepWidth) {1'b0}}, step};
        end
      end

      assign counters[index*CountWidth+:CountWidth] = clear ?
          {{(CountWidth - StepWidth) {1'b0}}, step_last} : value_reg;
    end
  endgenerate

  // BAR0 DROP_COUNT, from the registered increment like the counters
  reg [CountWidth-1:0] drop_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_count_reg <= {CountWidth{1'b0}};
    end else if (increment_reg[`IPN_CNT_OVERFLOW_DROP*StepWidth]) begin
      drop_count_reg <= drop_count_reg + 1'b1;
    end
  end

  assign drop_count = drop_count_reg;

endmodule
