// Local completer of one port: UR and CA completions, BAR0 register reads and the
// credit release of dropped requests, in the order the decisions arrive.
// Decisions wait in a 32-entry queue with the completion's byte count and lower
// address already worked out. The head then moves through an execute stage (where a
// BAR0 read waits for the port's earlier register writes, then is issued and stamped),
// a data stage (where the register data lands one cycle later) and a skid register
// into the output stage, so one completion can leave every cycle.

`include "ipn_defs.vh"

module ipn_local_cpl (
    input wire clk,
    input wire rst_n,
    input wire oneway_sender,

    // decisions from the translator
    input wire                            np_valid,
    input wire [    `IPN_NP_ACTION_W-1:0] np_action,
    input wire [         `IPN_KIND_W-1:0] np_kind,
    input wire [          `IPN_RID_W-1:0] np_requester_id,
    input wire [      `IPN_REQ_TAG_W-1:0] np_tag,
    input wire [           `IPN_TC_W-1:0] np_tc,
    input wire [         `IPN_ATTR_W-1:0] np_attr,
    input wire [          `IPN_LEN_W-1:0] np_length,
    input wire [           `IPN_BE_W-1:0] np_first_be,
    input wire [           `IPN_BE_W-1:0] np_last_be,
    // only the BAR0 offset and the lower address bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `IPN_ADDR_W-1:0] np_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`IPN_TLP_DATA_CRED_W-1:0] np_data_credits,
    input wire [          `IPN_SEQ_W-1:0] np_stamp,

    // register writes still queued in the port's own posted queue, and that queue's counts
    input wire                  posted_registers_pending,
    input wire                  posted_registers_walk,
    input wire [`IPN_SEQ_W-1:0] posted_retire_count,
    input wire [`IPN_SEQ_W-1:0] posted_arrival_count,

    // BAR0 register read
    output wire                          bar0_rd_valid,
    output wire [`IPN_BAR0_OFFSET_W-3:0] bar0_rd_offset,
    input  wire [                  63:0] bar0_rd_data,
    input  wire [                  31:0] drop_count,
    input  wire [        `IPN_SEQ_W-1:0] return_arrival_count,

    // completions toward the egress arbiter
    output wire                         cpl_valid,
    input  wire                         cpl_ready,
    output wire [`IPN_CPL_STATUS_W-1:0] cpl_status,
    output wire [      `IPN_BCNT_W-1:0] cpl_byte_count,
    output wire [     `IPN_LADDR_W-1:0] cpl_lower_addr,
    output wire [       `IPN_RID_W-1:0] cpl_requester_id,
    output wire [   `IPN_REQ_TAG_W-1:0] cpl_tag,
    output wire [        `IPN_TC_W-1:0] cpl_tc,
    output wire [      `IPN_ATTR_W-1:0] cpl_attr,
    output wire [                  1:0] cpl_length,
    output wire [                 63:0] cpl_data,
    output wire                         cpl_locked,
    output wire                         cpl_stamp_en,
    output wire [       `IPN_SEQ_W-1:0] cpl_stamp,

    // non-posted credit release
    output wire                            np_release_valid,
    output wire [`IPN_TLP_DATA_CRED_W-1:0] np_release_data_credits
);

  localparam integer Depth = `IPN_NP_QUEUE_DEPTH;
  localparam integer PointerWidth = $clog2(Depth);
  localparam integer OffsetWidth = `IPN_BAR0_OFFSET_W - 2;
  localparam integer DropCountDw = {{(32 - `IPN_BAR0_OFFSET_W) {1'b0}}, `IPN_BAR0_DROP_COUNT} >> 2;

  localparam integer EntryWidth = 2 + `IPN_CPL_STATUS_W + 1 + `IPN_RID_W + `IPN_REQ_TAG_W +
      `IPN_TC_W + `IPN_ATTR_W + `IPN_BCNT_W + `IPN_LADDR_W + 2 + OffsetWidth +
      `IPN_TLP_DATA_CRED_W;
  localparam integer LanePad = `IPN_BCNT_W - 2;
  localparam reg [`IPN_LEN_W-1:0] OneDw = 1;
  localparam reg [`IPN_BCNT_W-1:0] OneByte = 1;
  localparam reg [`IPN_BCNT_W-1:0] FourBytes = 4;

  // ------------------------------------------------------------------
  // Byte count and lower address

  function automatic [1:0] first_enabled_byte(input reg [`IPN_BE_W-1:0] be);
    casez (be)
      4'b???1: first_enabled_byte = 2'd0;
      4'b??10: first_enabled_byte = 2'd1;
      4'b?100: first_enabled_byte = 2'd2;
      4'b1000: first_enabled_byte = 2'd3;
      default: first_enabled_byte = 2'd0;
    endcase
  endfunction

  function automatic [1:0] last_enabled_byte(input reg [`IPN_BE_W-1:0] be);
    casez (be)
      4'b1???: last_enabled_byte = 2'd3;
      4'b01??: last_enabled_byte = 2'd2;
      4'b001?: last_enabled_byte = 2'd1;
      default: last_enabled_byte = 2'd0;
    endcase
  endfunction

  // A read of Length 0 asks for 1024 DWs, whose 4096 bytes wrap to 0 in the field
  function automatic [`IPN_BCNT_W-1:0] read_byte_count(input reg [`IPN_LEN_W-1:0] length,
                                                       input reg [`IPN_BE_W-1:0] first_be,
                                                       input reg [`IPN_BE_W-1:0] last_be);
    if (length == OneDw) begin
      if (first_be == {`IPN_BE_W{1'b0}}) begin
        read_byte_count = OneByte;
      end else begin
        read_byte_count = {{LanePad{1'b0}}, last_enabled_byte(first_be)} -
            {{LanePad{1'b0}}, first_enabled_byte(first_be)} + OneByte;
      end
    end else begin
      read_byte_count = {length, 2'b00} - {{LanePad{1'b0}}, first_enabled_byte(first_be)} -
          {{LanePad{1'b0}}, 2'd3 - last_enabled_byte(last_be)};
    end
  endfunction

  wire                    entry_memory_read;
  wire                    entry_cas;
  reg  [ `IPN_BCNT_W-1:0] entry_byte_count;
  reg  [`IPN_LADDR_W-1:0] entry_lower_addr;

  assign entry_memory_read = (np_kind == `IPN_KIND_MRD) || (np_kind == `IPN_KIND_MRD_LOCKED);
  assign entry_cas = (np_kind == `IPN_KIND_ATOMIC_CAS);

  always @* begin
    if (entry_memory_read) begin
      entry_byte_count = read_byte_count(np_length, np_first_be, np_last_be);
      entry_lower_addr = {np_addr[6:2], first_enabled_byte(np_first_be)};
    end else if (entry_cas) begin
      entry_byte_count = {1'b0, np_length, 1'b0};
      entry_lower_addr = {`IPN_LADDR_W{1'b0}};
    end else if (np_kind == `IPN_KIND_ATOMIC) begin
      entry_byte_count = {np_length, 2'b00};
      entry_lower_addr = {`IPN_LADDR_W{1'b0}};
    end else begin
      entry_byte_count = FourBytes;
      entry_lower_addr = {`IPN_LADDR_W{1'b0}};
    end
  end

  reg [`IPN_CPL_STATUS_W-1:0] entry_status;

  always @* begin
    case (np_action)
      `IPN_NP_CA:        entry_status = `IPN_CPL_CA;
      `IPN_NP_BAR0_READ: entry_status = `IPN_CPL_SC;
      default:           entry_status = `IPN_CPL_UR;
    endcase
  end

  wire [EntryWidth-1:0] entry_word;

  assign entry_word = {
    np_action == `IPN_NP_DROP,
    np_action == `IPN_NP_BAR0_READ,
    entry_status,
    np_kind == `IPN_KIND_MRD_LOCKED,
    np_requester_id,
    np_tag,
    np_tc,
    np_attr,
    entry_byte_count,
    entry_lower_addr,
    np_length[1:0],
    np_addr[`IPN_BAR0_OFFSET_W-1:2],
    np_data_credits
  };

  // ------------------------------------------------------------------
  // Decision queue

  wire                        queue_push;
  wire                        queue_pop;
  reg  [    PointerWidth-1:0] queue_write_ptr_reg;
  reg  [    PointerWidth-1:0] queue_read_ptr_reg;
  reg  [      PointerWidth:0] queue_count_reg;
  reg  [Depth*EntryWidth-1:0] queue_entries_reg;
  reg  [Depth*`IPN_SEQ_W-1:0] queue_stamps_reg;

  // Forwarded requests belong to the non-posted queue, never to this unit
  assign queue_push = np_valid && (np_action != `IPN_NP_FORWARD);

  always @(posedge clk) begin
    if (queue_push) begin
      queue_entries_reg[queue_write_ptr_reg*EntryWidth+:EntryWidth] <= entry_word;
      queue_stamps_reg[queue_write_ptr_reg*`IPN_SEQ_W+:`IPN_SEQ_W]  <= np_stamp;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_write_ptr_reg <= {PointerWidth{1'b0}};
      queue_read_ptr_reg  <= {PointerWidth{1'b0}};
      queue_count_reg     <= {(PointerWidth + 1) {1'b0}};
    end else begin
      if (queue_push) begin
        queue_write_ptr_reg <= queue_write_ptr_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_read_ptr_reg <= queue_read_ptr_reg + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (!queue_push && queue_pop) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Pipeline control

  // The data stage hands over through a skid register, so that cpl_ready never
  // reaches the BAR0 read strobe and the stages behind it.
  reg  execute_valid_reg;
  reg  data_valid_reg;
  reg  skid_valid_reg;
  reg  out_valid_reg;
  wire out_drop;
  wire out_advance;
  wire out_free;
  wire data_advance;
  wire execute_waits;
  wire execute_advance;

  assign out_advance = out_valid_reg && (out_drop || cpl_ready);
  assign out_free = !out_valid_reg || out_advance;
  assign data_advance = data_valid_reg && !skid_valid_reg;
  assign execute_advance = execute_valid_reg && !execute_waits && (!data_valid_reg || data_advance);
  assign queue_pop = (queue_count_reg != {(PointerWidth + 1) {1'b0}}) &&
      (!execute_valid_reg || execute_advance);

  always @(posedge clk) begin
    if (!rst_n) begin
      execute_valid_reg <= 1'b0;
      data_valid_reg    <= 1'b0;
      skid_valid_reg    <= 1'b0;
      out_valid_reg     <= 1'b0;
    end else begin
      if (queue_pop) begin
        execute_valid_reg <= 1'b1;
      end else if (execute_advance) begin
        execute_valid_reg <= 1'b0;
      end

      if (execute_advance) begin
        data_valid_reg <= 1'b1;
      end else if (data_advance) begin
        data_valid_reg <= 1'b0;
      end

      if (out_free) begin
        skid_valid_reg <= 1'b0;
      end else if (data_advance) begin
        skid_valid_reg <= 1'b1;
      end

      if (out_free) begin
        out_valid_reg <= skid_valid_reg || data_advance;
      end
    end
  end

  // ------------------------------------------------------------------
  // Execute stage

  reg  [ EntryWidth-1:0] execute_entry_reg;
  reg  [ `IPN_SEQ_W-1:0] execute_stamp_reg;
  wire                   execute_read;
  wire [OffsetWidth-1:0] execute_offset;

  always @(posedge clk) begin
    if (queue_pop) begin
      execute_entry_reg <= queue_entries_reg[queue_read_ptr_reg*EntryWidth+:EntryWidth];
      execute_stamp_reg <= queue_stamps_reg[queue_read_ptr_reg*`IPN_SEQ_W+:`IPN_SEQ_W];
    end
  end

  assign execute_read   = execute_entry_reg[EntryWidth-2];
  assign execute_offset = execute_entry_reg[`IPN_TLP_DATA_CRED_W+:OffsetWidth];

  // Register writes ahead of a read
  // A BAR0 read waits until the register writes of this port that arrived before it have
  // left the posted queue: none is queued, or the retire count has reached the read's
  // stamp. Both counts take a retirement a cycle after the write was applied, so the read
  // sees it. The walk after a reset of the other port applies writes whose entries the
  // retire count has already passed, so the stamp settles nothing while it runs. Once clear
  // the read stays clear, because the 8-bit counts could wrap past its stamp while the data
  // stage holds it back.
  wire [`IPN_SEQ_W-1:0] stamp_distance;
  wire [`IPN_SEQ_W-1:0] queued_distance;
  wire                  registers_settled;
  reg                   execute_settled_reg;

  assign stamp_distance = execute_stamp_reg - posted_retire_count;
  assign queued_distance = posted_arrival_count - posted_retire_count;
  assign registers_settled = !posted_registers_pending ||
      (!posted_registers_walk && ((stamp_distance == 0) || (stamp_distance > queued_distance)));
  assign execute_waits = execute_read && !execute_settled_reg && !registers_settled;

  always @(posedge clk) begin
    if (!rst_n || queue_pop) begin
      execute_settled_reg <= 1'b0;
    end else if (registers_settled) begin
      execute_settled_reg <= 1'b1;
    end
  end

  assign bar0_rd_valid  = execute_advance && execute_read;
  assign bar0_rd_offset = execute_offset;

  // ------------------------------------------------------------------
  // Data stage

  reg  [ EntryWidth-1:0] data_entry_reg;
  reg                    data_fresh_reg;
  reg                    data_stamp_en_reg;
  reg  [ `IPN_SEQ_W-1:0] data_stamp_reg;
  reg  [           63:0] data_payload_reg;
  wire                   data_read;
  wire [            1:0] data_length;
  wire [OffsetWidth-1:0] data_offset;

  assign data_read   = data_entry_reg[EntryWidth-2];
  assign data_length = data_entry_reg[`IPN_TLP_DATA_CRED_W+OffsetWidth+:2];
  assign data_offset = data_entry_reg[`IPN_TLP_DATA_CRED_W+:OffsetWidth];

  // The register data is on bar0_rd_data in the first cycle of a read in this stage
  wire [31:0] read_low;
  wire [31:0] read_high;
  wire [63:0] read_payload;
  wire [63:0] data_payload;

  assign read_low = (data_offset == DropCountDw[OffsetWidth-1:0]) ? drop_count : bar0_rd_data[31:0];
  assign read_high = (data_length != 2'd2) ? 32'd0 :
      (data_offset + 1'b1 == DropCountDw[OffsetWidth-1:0]) ? drop_count : bar0_rd_data[63:32];
  assign read_payload = {read_high, read_low};
  assign data_payload = !data_read ? 64'd0 : data_fresh_reg ? read_payload : data_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_fresh_reg <= 1'b0;
    end else begin
      data_fresh_reg <= execute_advance && execute_read;
    end
  end

  always @(posedge clk) begin
    if (execute_advance) begin
      data_entry_reg    <= execute_entry_reg;
      data_stamp_en_reg <= execute_read && !oneway_sender;
      data_stamp_reg    <= execute_read ? return_arrival_count : {`IPN_SEQ_W{1'b0}};
    end
    if (data_fresh_reg) begin
      data_payload_reg <= read_payload;
    end
  end

  // ------------------------------------------------------------------
  // Skid and output stage

  localparam integer ResultWidth = EntryWidth + 1 + `IPN_SEQ_W + 64;

  wire [ResultWidth-1:0] data_result;
  reg  [ResultWidth-1:0] skid_result_reg;
  reg  [ResultWidth-1:0] out_result_reg;

  assign data_result = {data_entry_reg, data_stamp_en_reg, data_stamp_reg, data_payload};

  always @(posedge clk) begin
    if (out_free) begin
      out_result_reg <= skid_valid_reg ? skid_result_reg : data_result;
    end
    if (!out_free && data_advance) begin
      skid_result_reg <= data_result;
    end
  end

  wire                            out_read;
  wire [                     1:0] out_length;
  // the BAR0 offset is not needed past the data stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         OffsetWidth-1:0] out_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`IPN_TLP_DATA_CRED_W-1:0] out_credits;

  assign {out_drop, out_read, cpl_status, cpl_locked, cpl_requester_id, cpl_tag, cpl_tc, cpl_attr,
          cpl_byte_count, cpl_lower_addr, out_length, out_offset, out_credits, cpl_stamp_en,
          cpl_stamp, cpl_data} = out_result_reg;

  assign cpl_valid = out_valid_reg && !out_drop;
  assign cpl_length = out_read ? out_length : 2'd0;

  // ------------------------------------------------------------------
  // Credit release

  reg                            release_valid_reg;
  reg [`IPN_TLP_DATA_CRED_W-1:0] release_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= 1'b0;
    end else begin
      release_valid_reg <= out_advance;
    end
  end

  always @(posedge clk) begin
    release_credits_reg <= out_credits;
  end

  assign np_release_valid        = release_valid_reg;
  assign np_release_data_credits = release_credits_reg;

endmodule
