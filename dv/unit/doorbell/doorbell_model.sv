// Reference model of one side's doorbells, MSI-X table and PBA, and of the scratchpads

`include "ipn_defs.vh"

package doorbell_model_pkg;

  localparam int Doorbells = `IPN_DOORBELLS;
  localparam int Vectors = `IPN_MSIX_VECTORS;
  localparam int Scratchpads = `IPN_SCRATCHPADS;
  localparam int StatusDw = `IPN_BAR0_DB_STATUS / 4;
  localparam int MaskDw = `IPN_BAR0_DB_MASK / 4;
  localparam int ScratchDw = `IPN_BAR0_SCRATCH / 4;
  localparam int TableDw = `IPN_BAR0_MSIX_TABLE / 4;
  localparam int PbaDw = `IPN_BAR0_MSIX_PBA / 4;

  // One DW of a BAR0 write: the DW offset, its data and its byte enables
  typedef struct {
    int        offset;
    bit [31:0] data;
    bit [3:0]  be;
  } dw_write_t;

  function automatic bit [31:0] bytes_of(bit [3:0] be);
    bit [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = be[b] ? 8'hFF : 8'h00;
    return result;
  endfunction

  // A write covers one DW, or two when its high byte enables are not all zero
  function automatic void split_write(input int offset, input bit [63:0] data, input bit [7:0] be,
                                      output dw_write_t dws[$]);
    dw_write_t dw;
    dws.delete();
    dw.offset = offset;
    dw.data = data[31:0];
    dw.be = be[3:0];
    dws.push_back(dw);
    if (be[7:4] != 0) begin
      dw.offset = offset + 1;
      dw.data = data[63:32];
      dw.be = be[7:4];
      dws.push_back(dw);
    end
  endfunction

  class scratch_model;
    bit [31:0] words[Scratchpads];

    function void reset();
      foreach (words[i]) words[i] = 0;
    endfunction

    // Host bytes first, then secure bytes on top, so a byte written by both is secure's
    function void apply(input bit host_valid, input int host_offset, input bit [63:0] host_data,
                        input bit [7:0] host_be, input bit secure_valid, input int secure_offset,
                        input bit [63:0] secure_data, input bit [7:0] secure_be);
      if (host_valid) write_side(host_offset, host_data, host_be);
      if (secure_valid) write_side(secure_offset, secure_data, secure_be);
    endfunction

    function void write_side(input int offset, input bit [63:0] data, input bit [7:0] be);
      dw_write_t dws[$];
      split_write(offset, data, be, dws);
      foreach (dws[i]) begin
        int word = dws[i].offset - ScratchDw;
        if (word >= 0 && word < Scratchpads) begin
          bit [31:0] bytes = bytes_of(dws[i].be);
          words[word] = (words[word] & ~bytes) | (dws[i].data & bytes);
        end
      end
    endfunction

    function bit [Scratchpads*32-1:0] flat();
      bit [Scratchpads*32-1:0] result;
      foreach (words[i]) result[32*i+:32] = words[i];
      return result;
    endfunction
  endclass

  class side_model;
    string name;

    // doorbells
    bit [Doorbells-1:0] status;
    bit [Doorbells-1:0] mask;

    // MSI-X table and owed messages
    bit [31:0] address_low[Vectors];
    bit [31:0] address_high[Vectors];
    bit [31:0] message_data[Vectors];
    bit vector_masked[Vectors];
    bit owed[Vectors];
    bit was_pending[Vectors];

    // the message offered to the egress
    bit msix_valid;
    bit [63:0] msix_addr;
    bit [31:0] msix_data;
    int msix_vector;

    // read data due in the next cycle
    bit read_valid;
    bit [63:0] read_data;

    // what happened, for the coverage report
    int events;
    int events_pending;
    int sent;
    int sent_after_pending;
    int ring_clear_same_cycle;
    int unmask_events;
    int ring_unmask_same_cycle;
    int table_mask_event_same_cycle;
    int held_cycles;

    function new(string name);
      this.name = name;
      reset();
    endfunction

    function void reset();
      status = 0;
      mask   = '1;
      for (int v = 0; v < Vectors; v++) begin
        address_low[v] = 0;
        address_high[v] = 0;
        message_data[v] = 0;
        vector_masked[v] = 1;
        owed[v] = 0;
        was_pending[v] = 0;
      end
      msix_valid = 0;
      read_valid = 0;
    endfunction

    function bit allowed(bit msix_en, bit function_mask, bit bus_master_en, bit blocked);
      return msix_en && !function_mask && bus_master_en && !blocked;
    endfunction

    function bit [31:0] pba(bit port_allowed);
      bit [31:0] result = 0;
      for (int v = 0; v < Vectors; v++) begin
        result[v] = owed[v] && (vector_masked[v] || !port_allowed);
      end
      return result;
    endfunction

    function bit [31:0] dw_value(int offset, bit [Scratchpads*32-1:0] scratch, bit port_allowed);
      if (offset == StatusDw) return 32'(status);
      if (offset == MaskDw) return 32'(mask);
      if (offset >= ScratchDw && offset < ScratchDw + Scratchpads) begin
        return scratch[32*(offset-ScratchDw)+:32];
      end
      if (offset >= TableDw && offset < TableDw + 4 * Vectors) begin
        int entry = (offset - TableDw) / 4;
        case ((offset - TableDw) % 4)
          0: return address_low[entry];
          1: return address_high[entry];
          2: return message_data[entry];
          default: return 32'(vector_masked[entry]);
        endcase
      end
      if (offset == PbaDw) return pba(port_allowed);
      return 0;
    endfunction

    // One clock edge. Every input is the value sampled at that edge.
    function void step(
        input bit in_reset, input bit wr_valid, input int wr_offset, input bit [63:0] wr_data,
        input bit [7:0] wr_be, input bit ring_valid, input bit [31:0] ring_bits, input bit rd_valid,
        input int rd_offset, input bit [Scratchpads*32-1:0] scratch, input bit msix_en,
        input bit function_mask, input bit bus_master_en, input bit blocked, input bit msix_ready);
      dw_write_t dws[$];
      bit [Doorbells-1:0] ring;
      bit [Doorbells-1:0] clear;
      bit [Doorbells-1:0] new_status;
      bit [Doorbells-1:0] new_mask;
      bit [Doorbells-1:0] doorbell_event;
      bit port_allowed;
      bit table_mask_written[Vectors];
      int taken;

      if (in_reset) begin
        reset();
        return;
      end

      port_allowed = allowed(msix_en, function_mask, bus_master_en, blocked);

      // reads see the state before this edge
      read_valid   = rd_valid;
      if (rd_valid) begin
        read_data[31:0] = dw_value(rd_offset, scratch, port_allowed);
        read_data[63:32] = (rd_offset % 2 == 0) ? dw_value(rd_offset + 1, scratch, port_allowed) :
            0;
      end

      // doorbells
      ring = (ring_valid && !blocked) ? ring_bits[Doorbells-1:0] : 0;
      clear = 0;
      new_mask = mask;
      foreach (table_mask_written[v]) table_mask_written[v] = 0;
      if (wr_valid) begin
        split_write(wr_offset, wr_data, wr_be, dws);
        foreach (dws[i]) begin
          bit [31:0] bytes = bytes_of(dws[i].be);
          if (dws[i].offset == StatusDw) clear = dws[i].data & bytes;
          if (dws[i].offset == MaskDw) new_mask = (mask & ~bytes) | (dws[i].data & bytes);
        end
      end
      new_status = (status & ~clear) | ring;
      doorbell_event = (ring & ~mask) | (mask & ~new_mask & new_status);
      if ((ring & clear) != 0) ring_clear_same_cycle++;
      if ((mask & ~new_mask & new_status) != 0) unmask_events++;
      if ((ring & mask & ~new_mask) != 0) ring_unmask_same_cycle++;

      // the channel: held until ready, a new message only once it is empty. The pick sees
      // the messages owed before this edge, so an event's message goes a cycle later, and
      // an event of the vector being taken merges into its message.
      taken = -1;
      if (msix_valid) begin
        if (msix_ready) msix_valid = 0;
        else held_cycles++;
      end else begin
        for (int v = 0; v < Vectors; v++) begin
          if (owed[v] && !vector_masked[v] && port_allowed) begin
            msix_valid = 1;
            msix_vector = v;
            msix_addr = {address_high[v], address_low[v]};
            msix_data = message_data[v];
            owed[v] = 0;
            taken = v;
            sent++;
            if (was_pending[v]) sent_after_pending++;
            was_pending[v] = 0;
            break;
          end
        end
      end

      // events owe a message to their vector
      for (int v = 0; v < Vectors && v < Doorbells; v++) begin
        if (doorbell_event[v]) begin
          events++;
          if (vector_masked[v] || !port_allowed) events_pending++;
          if (v != taken) owed[v] = 1;
        end
        if (owed[v] && (vector_masked[v] || !port_allowed)) was_pending[v] = 1;
      end

      // table writes land after the decisions above, which saw the old entries
      if (wr_valid) begin
        foreach (dws[i]) begin
          bit [31:0] bytes = bytes_of(dws[i].be);
          int offset = dws[i].offset;
          if (offset >= TableDw && offset < TableDw + 4 * Vectors) begin
            int entry = (offset - TableDw) / 4;
            case ((offset - TableDw) % 4)
              0:
              address_low[entry] = ((address_low[entry] & ~bytes) | (dws[i].data & bytes)) &
                  32'hFFFF_FFFC;
              1: address_high[entry] = (address_high[entry] & ~bytes) | (dws[i].data & bytes);
              2: message_data[entry] = (message_data[entry] & ~bytes) | (dws[i].data & bytes);
              default:
              if (dws[i].be[0]) begin
                if (doorbell_event[entry]) table_mask_event_same_cycle++;
                vector_masked[entry] = dws[i].data[0];
              end
            endcase
          end
        end
      end

      status = new_status;
      mask   = new_mask;
    endfunction

    function int owed_count();
      int count = 0;
      foreach (owed[v]) count += owed[v];
      return count;
    endfunction
  endclass

endpackage
