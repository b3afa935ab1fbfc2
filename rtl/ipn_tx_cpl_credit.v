// Completion credits of the egress arbiter.
// The local completer and the returned completions share CPLH and CPLD. Each check is made a
// cycle ahead for every outcome of this cycle's grant (nothing issued, the local completion
// issued, or the returned head issued, when the entry behind it is checked), and the
// registered outcome picks one, so both sources can issue in consecutive cycles.

`include "ipn_defs.vh"

module ipn_tx_cpl_credit (
    input wire clk,
    input wire rst_n,

    input wire [ `IPN_HDR_CRED_W-1:0] limit_cplh,
    input wire [`IPN_DATA_CRED_W-1:0] limit_cpld,
    input wire                        infinite_cplh,
    input wire                        infinite_cpld,

    input wire [`IPN_RCPL_DATA_CRED_W-1:0] cpl_credits,
    input wire [`IPN_RCPL_DATA_CRED_W-1:0] return_need,
    input wire [`IPN_RCPL_DATA_CRED_W-1:0] return_next_need,
    input wire                             cpl_issue,
    input wire                             return_issue,

    output wire cpl_credit_ok,
    output wire return_credit_ok
);

  localparam integer HdrWidth = `IPN_HDR_CRED_W;
  localparam integer DataWidth = `IPN_DATA_CRED_W;
  localparam integer CreditWidth = `IPN_RCPL_DATA_CRED_W;
  localparam reg [HdrWidth-1:0] OneHeader = 1;
  localparam reg [HdrWidth-1:0] TwoHeaders = 2;

  // Flow control check of the interface specification, on a precomputed consumed + need
  function automatic credit_ok_hdr(input reg [HdrWidth-1:0] limit, input reg [HdrWidth-1:0] sum);
    reg [HdrWidth-1:0] margin;
    begin
      margin = limit - sum;
      credit_ok_hdr = !margin[HdrWidth-1] || (margin[HdrWidth-2:0] == 0);
    end
  endfunction

  function automatic credit_ok_data(input reg [DataWidth-1:0] limit, input reg [DataWidth-1:0] sum);
    reg [DataWidth-1:0] margin;
    begin
      margin = limit - sum;
      credit_ok_data = !margin[DataWidth-1] || (margin[DataWidth-2:0] == 0);
    end
  endfunction

  // Consumed counters and the outcome of the last cycle
  reg  [ HdrWidth-1:0] cplh_consumed_reg;
  reg  [DataWidth-1:0] cpld_consumed_reg;
  reg                  cpl_issue_reg;
  reg                  return_issue_reg;

  // Sums of every outcome
  wire [ HdrWidth-1:0] cplh_sum_one;
  wire [ HdrWidth-1:0] cplh_sum_two;
  wire [DataWidth-1:0] cpld_sum_local;
  wire [DataWidth-1:0] cpld_sum_return;
  wire [DataWidth-1:0] cpld_sum_both;
  wire [DataWidth-1:0] cpld_sum_returns;
  wire [CreditWidth:0] local_return_need;
  wire [CreditWidth:0] returns_need;

  assign local_return_need = {1'b0, return_need} + {{CreditWidth{1'b0}}, cpl_credits[0]};
  assign returns_need = {1'b0, return_need} + {1'b0, return_next_need};
  assign cplh_sum_one = cplh_consumed_reg + OneHeader;
  assign cplh_sum_two = cplh_consumed_reg + TwoHeaders;
  assign cpld_sum_local = cpld_consumed_reg + {{(DataWidth - CreditWidth) {1'b0}}, cpl_credits};
  assign cpld_sum_return = cpld_consumed_reg + {{(DataWidth - CreditWidth) {1'b0}}, return_need};
  assign cpld_sum_both = cpld_consumed_reg + {
    {(DataWidth - CreditWidth - 1) {1'b0}}, local_return_need
  };
  assign cpld_sum_returns = cpld_consumed_reg + {
    {(DataWidth - CreditWidth - 1) {1'b0}}, returns_need
  };

  // Checks a cycle ahead
  reg cplh_ok_one_reg;
  reg cplh_ok_two_reg;
  reg cpld_ok_local_reg;
  reg cpld_ok_return_reg;
  reg cpld_ok_both_reg;
  reg cpld_ok_returns_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cplh_ok_one_reg     <= 1'b0;
      cplh_ok_two_reg     <= 1'b0;
      cpld_ok_local_reg   <= 1'b0;
      cpld_ok_return_reg  <= 1'b0;
      cpld_ok_both_reg    <= 1'b0;
      cpld_ok_returns_reg <= 1'b0;
    end else begin
      cplh_ok_one_reg     <= infinite_cplh || credit_ok_hdr(limit_cplh, cplh_sum_one);
      cplh_ok_two_reg     <= infinite_cplh || credit_ok_hdr(limit_cplh, cplh_sum_two);
      cpld_ok_local_reg   <= infinite_cpld || credit_ok_data(limit_cpld, cpld_sum_local);
      cpld_ok_return_reg  <= infinite_cpld || credit_ok_data(limit_cpld, cpld_sum_return);
      cpld_ok_both_reg    <= infinite_cpld || credit_ok_data(limit_cpld, cpld_sum_both);
      cpld_ok_returns_reg <= infinite_cpld || credit_ok_data(limit_cpld, cpld_sum_returns);
    end
  end

  assign cpl_credit_ok = return_issue_reg ? (cplh_ok_two_reg && cpld_ok_both_reg) :
      (cplh_ok_one_reg && cpld_ok_local_reg);
  assign return_credit_ok = return_issue_reg ? (cplh_ok_two_reg && cpld_ok_returns_reg) :
      cpl_issue_reg ? (cplh_ok_two_reg && cpld_ok_both_reg) :
      (cplh_ok_one_reg && cpld_ok_return_reg);

  // Counters
  always @(posedge clk) begin
    if (!rst_n) begin
      cplh_consumed_reg <= 0;
      cpld_consumed_reg <= 0;
      cpl_issue_reg     <= 1'b0;
      return_issue_reg  <= 1'b0;
    end else begin
      cpl_issue_reg    <= cpl_issue;
      return_issue_reg <= return_issue;
      if (cpl_issue || return_issue) begin
        cplh_consumed_reg <= cplh_sum_one;
      end
      if (cpl_issue) begin
        cpld_consumed_reg <= cpld_sum_local;
      end else if (return_issue) begin
        cpld_consumed_reg <= cpld_sum_return;
      end
    end
  end

endmodule
