// Stimulus and bookkeeping of one port for the isolation testbench
package iso_pkg;

  // Kinds of TLP a port can be told to send
  typedef enum int {
    K_WRITE_DIRECT,
    K_WRITE_LUT,
    K_WRITE_OUTSIDE,
    K_READ_WINDOW,
    K_READ_OUTSIDE,
    K_BAR0_WRITE,
    K_RING,
    K_SCRATCH,
    K_BAR0_READ,
    K_BAR0_BAD_SIZE,
    K_MALFORMED,
    K_POISONED,
    K_UNSUPPORTED,
    K_MESSAGE,
    K_CPL_STALE,
    K_CPL_FOREIGN,
    K_REPLY,
    K_CPL_LATE,
    K_CPL_UNUSED,
    K_CPL_BAD,
    K_CPL_POISONED,
    K_OVERRUN,
    K_COUNT
  } kind_e;

  typedef int weights_t[K_COUNT];

  localparam int WINDOW_PAGES = 256;  // 1 MB windows (size exponent 20)
  localparam int SEGMENTS = 128;

  // Xorshift generator. Each stimulus source owns one, so no source shifts another's draws.
  class iso_rng;
    bit [31:0] state;

    function new(bit [31:0] seed);
      state = (seed == 0) ? 32'h2545_F491 : seed;
      repeat (8) void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  class iso_tlp;
    bit [31:0] dw[$];  // header, payload and digest as they go on the wire
    bit [2:0] bar_hit;
    int poison_beat = -1;
    bit hole_in_bv;  // last beat's byte_valid not contiguous
    bit truncated;  // first beat only, no end beat
    int ph, pd, nph, npd;
    kind_e kind;

    function int beats();
      return truncated ? 1 : (dw.size() + 15) / 16;
    endfunction
  endclass

  function automatic bit [31:0] header_dw0(bit [2:0] fmt, bit [4:0] typ, int length, bit [2:0] tc,
                                           bit [2:0] attr, bit td = 0, bit ep = 0, bit [1:0] at = 0);
    return {fmt, typ, 1'b0, tc, 1'b0, attr[2], 1'b0, 1'b0, td, ep, attr[1:0], at, 10'(length)};
  endfunction

  function automatic int data_credits(int dws);
    return (dws + 3) / 4;
  endfunction

  // A read piece the bridge issued on a port, as the port's controller saw it
  class iso_piece;
    bit [7:0] tag;
    bit [15:0] requester;
    bit [63:0] address;
    int length;
    bit [3:0] first_be, last_be;
    bit [2:0] tc, attr;
    int seen;  // cycle its start beat was taken
  endclass

  function automatic int leading_off(bit [3:0] be);
    for (int i = 0; i < 4; i++) if (be[i]) return i;
    return 0;
  endfunction

  function automatic int trailing_off(bit [3:0] be);
    for (int i = 3; i >= 0; i--) if (be[i]) return 3 - i;
    return 0;
  endfunction

  // Byte Count of a memory read, PCI Express Base Specification section 2.2.9
  function automatic int read_bytes(int length, bit [3:0] first_be, bit [3:0] last_be);
    if (length == 1) return first_be == 0 ? 1 : 4 - leading_off(first_be) - trailing_off(first_be);
    return 4 * length - leading_off(first_be) - trailing_off(last_be);
  endfunction

  // One port's controller: sends TLPs within the bridge's credits, takes the bridge's TLPs
  // and error requests, and hands back partner credits at a set pace.
  class iso_agent;
    virtual ipn_port_if vif;
    string name;
    iso_rng stim;
    iso_rng ctrl;

    // Identity and BARs
    bit [63:0] bar0, bar2, bar4;
    bit [15:0] requester;
    int valid_segments;

    // Behaviour
    weights_t weight;
    bit traffic_on;
    int gap_percent;
    int tx_ready_percent = 100;
    int err_ready_percent = 100;
    int return_interval = 1;  // 0 withholds every partner credit
    int return_headers = 1000;
    int return_data = 100000;
    bit port_reset;
    int scratch_next;

    // Completer of the read pieces issued on this port
    bit answering;
    int answer_percent = 80;  // the rest are never answered and time out
    int late_percent = 30;  // of the answered ones
    int fast_low = 8, fast_high = 64, late_low = 200, late_high = 700;
    iso_rng answer_rng;
    iso_tlp replies[$];
    int reply_due[$];
    iso_piece unanswered[$];
    bit tag_seen[256];
    int tag_last_seen[256];
    int pieces_seen, pieces_answered, replies_sent;
    int quarantine_cycles;  // a tag is surely still in quarantine this long after its piece
    int stale_in_quarantine;
    int overrun_left;  // 1-DW writes still to send without looking at credits
    int now;

    // Bridge's credits toward this port's traffic
    int limit_ph, limit_pd, limit_nph, limit_npd;
    int used_ph, used_pd, used_nph, used_npd;

    // Partner credits granted to the bridge
    localparam int GRANT_PH = 16, GRANT_PD = 128, GRANT_NPH = 8, GRANT_NPD = 8;
    int grant_ph, grant_pd, grant_nph, grant_npd;
    int owed_ph, owed_pd, owed_nph, owed_npd;

    // RX stream
    iso_tlp current, pending;
    int beat;
    bit [7:0] tag;

    // Counts
    int sent[K_COUNT];
    int sent_posted;
    int received_posted, received_np, received_cpl, received_ca, received_ur, received_sc;
    int received_long_data;  // completions of more than 2 DWs, which no BAR0 read gets
    int errors_taken[32];
    int cycles_stalled;

    function new(string name, virtual ipn_port_if vif, bit [31:0] seed);
      this.name = name;
      this.vif = vif;
      stim = new(seed);
      ctrl = new(seed ^ 32'h9E37_79B9);
      answer_rng = new(seed ^ 32'h85EB_CA6B);
      foreach (weight[k]) weight[k] = 0;
      restart();
    endfunction

    function void reseed(bit [31:0] seed);
      stim = new(seed);
      ctrl = new(seed ^ 32'h9E37_79B9);
    endfunction

    function void restart();
      limit_ph = 64;
      limit_pd = 1024;
      limit_nph = 32;
      limit_npd = 32;
      used_ph = 0;
      used_pd = 0;
      used_nph = 0;
      used_npd = 0;
      grant_ph = GRANT_PH;
      grant_pd = GRANT_PD;
      grant_nph = GRANT_NPH;
      grant_npd = GRANT_NPD;
      owed_ph = 0;
      owed_pd = 0;
      owed_nph = 0;
      owed_npd = 0;
      current = null;
      beat = 0;
      replies.delete();
      reply_due.delete();
      overrun_left = 0;
    endfunction

    function void drive_defaults(bit [7:0] bus, bit [4:0] device);
      vif.rst_n = 1'b0;
      vif.rx_data = '0;
      vif.rx_valid = 1'b0;
      vif.rx_sop = 1'b0;
      vif.rx_eop = 1'b0;
      vif.rx_byte_valid = '0;
      vif.rx_bar_hit = '0;
      vif.rx_poison = 1'b0;
      vif.tx_ready = 1'b0;
      vif.partner_ph_limit = 12'(GRANT_PH);
      vif.partner_pd_limit = 16'(GRANT_PD);
      vif.partner_nph_limit = 12'(GRANT_NPH);
      vif.partner_npd_limit = 16'(GRANT_NPD);
      vif.partner_cplh_limit = '0;
      vif.partner_cpld_limit = '0;
      vif.partner_infinite = 6'b110000;
      vif.cfg_bus = bus;
      vif.cfg_device = device;
      vif.cfg_bar0_base = bar0;
      vif.cfg_bar2_base = bar2;
      vif.cfg_bar4_base = bar4;
      vif.cfg_mps = 3'd1;
      vif.cfg_mrrs = 3'd2;
      vif.cfg_bus_master_en = 1'b1;
      vif.cfg_msix_en = 1'b1;
      vif.cfg_msix_mask = 1'b0;
      vif.cfg_ext_tag_en = 1'b1;
      vif.err_ready = 1'b0;
    endfunction

    // TLP builders

    function bit [15:0] own_id();
      return {vif.cfg_bus, vif.cfg_device, 3'b000};
    endfunction

    function int draw_length(int max_dws);
      int pick = stim.range(0, 9);
      if (pick < 2) return 1;
      if (pick < 5) return max_dws;
      return stim.range(1, max_dws);
    endfunction

    function void add_payload(iso_tlp t, int dws);
      repeat (dws) t.dw.push_back(stim.next());
    endfunction

    function iso_tlp memory(bit write, bit [63:0] address, int length, bit [3:0] first_be,
                            bit [3:0] last_be, bit [2:0] bar_hit);
      iso_tlp t = new();
      bit four = address[63:32] != 0;
      bit td = write && stim.chance(10);
      t.dw.push_back(header_dw0({1'b0, write, four}, 5'b00000, length, 3'(stim.range(0, 7)),
                                3'(stim.range(0, 7)), td));
      t.dw.push_back({requester, tag, last_be, first_be});
      if (four) t.dw.push_back(address[63:32]);
      t.dw.push_back({address[31:2], 2'b00});
      if (write) begin
        add_payload(t, length);
        if (td) t.dw.push_back(stim.next());
        t.ph = 1;
        t.pd = data_credits(length);
      end else begin
        t.nph = 1;
      end
      t.bar_hit = bar_hit;
      tag++;
      return t;
    endfunction

    function iso_tlp window_request(bit write, int window, int max_dws);
      bit [63:0] address;
      int length = draw_length(max_dws);
      int page = (window == 0) ? stim.range(0, WINDOW_PAGES - 1)
                               : 2 * stim.range(0, valid_segments - 1) + stim.range(0, 1);
      bit [3:0] first_be = (length == 1) ? 4'(stim.range(0, 15)) : 4'(stim.range(1, 15));
      bit [3:0] last_be = (length == 1) ? 4'h0 : 4'(stim.range(1, 15));
      address = (window == 0 ? bar2 : bar4) + 64'(page) * 4096 + 64'(4 * stim.range(0, 1024 - length));
      return memory(write, address, length, first_be, last_be, window == 0 ? 3'b010 : 3'b100);
    endfunction

    // Beyond the direct window inside its BAR, an invalid segment, or no BAR at all
    function iso_tlp outside_request(bit write);
      iso_tlp t;
      bit [63:0] address;
      bit [2:0] bar_hit;
      int length = stim.range(1, 16);
      case (stim.range(0, 2))
        0: begin
          address = bar2 + 64'(stim.range(WINDOW_PAGES, 2 * WINDOW_PAGES - 1)) * 4096;
          bar_hit = 3'b010;
        end
        1: begin
          address = bar4 + 64'(stim.range(valid_segments, SEGMENTS - 1)) * 8192;
          bar_hit = 3'b100;
        end
        default: begin
          address = 64'h0000_00C0_0000_0000 + 64'(stim.range(0, 4095)) * 4096;
          bar_hit = 3'b000;
        end
      endcase
      t = memory(write, address + 64'(4 * stim.range(0, 64)), length,
                 4'hF, length == 1 ? 4'h0 : 4'hF, bar_hit);
      return t;
    endfunction

    function iso_tlp bar0_write(int offset, int dws);
      iso_tlp t = memory(1'b1, bar0 + 64'(offset), dws, 4'hF, dws == 1 ? 4'h0 : 4'hF, 3'b001);
      return t;
    endfunction

    function iso_tlp bar0_read(int offset, int dws);
      return memory(1'b0, bar0 + 64'(offset), dws, 4'hF, dws == 1 ? 4'h0 : 4'hF, 3'b001);
    endfunction

    function int register_offset();
      case (stim.range(0, 7))
        0: return 'h000;
        1: return 'h004;
        2: return 'h008;
        3: return 'h00C;
        4: return 'h100 + 4 * stim.range(0, 15);
        5: return 'h2000 + 4 * stim.range(0, 127);
        6: return 'h3000 + 4 * stim.range(0, 1);
        default: return 4 * stim.range(0, 4095);
      endcase
    endfunction

    function iso_tlp malformed();
      iso_tlp t;
      int length;
      case (stim.range(0, 7))
        0: begin
          // Length differs from the payload present
          length = stim.range(2, 40);
          t = window_request(1'b1, 0, 1);
          t.dw[0][9:0] = 10'(length);
          t.dw[0][15] = 1'b0;
          while (t.dw.size() > 3 + (t.dw[0][29] ? 1 : 0)) void'(t.dw.pop_back());
          add_payload(t, length + (stim.chance(50) ? 1 : -1));
          t.pd = data_credits(length);
        end
        1: begin
          // 320 bytes, over the port's Max Payload Size
          t = memory(1'b1, bar2 + 64'(stim.range(0, WINDOW_PAGES - 1)) * 4096, 80, 4'hF, 4'hF,
                     3'b010);
        end
        2: begin
          // Crosses a 4 KB boundary
          t = memory(1'b1, bar2 + 64'(stim.range(1, WINDOW_PAGES - 1)) * 4096 - 8, 8, 4'hF, 4'hF,
                     3'b010);
        end
        3: begin
          // Length 1 with a Last DW BE
          t = memory(stim.chance(50), bar2 + 64'(4 * stim.range(0, 4095)), 1, 4'hF, 4'h3, 3'b010);
        end
        4: begin
          // A TLP prefix, whose class is unknown
          t = new();
          t.dw.push_back({3'b100, 5'(stim.range(0, 31)), 24'(stim.next())});
          repeat (stim.range(0, 3)) t.dw.push_back(stim.next());
        end
        5: begin
          t = window_request(1'b1, 0, 64);
          t.hole_in_bv = 1'b1;
        end
        6: begin
          // Only the start beat; the next TLP's start beat ends it
          t = memory(1'b1, bar2 + 64'(stim.range(0, WINDOW_PAGES - 1)) * 4096, 40, 4'hF, 4'hF,
                     3'b010);
          t.truncated = 1'b1;
        end
        default: begin
          // Read with a payload
          t = window_request(1'b0, 0, 8);
          add_payload(t, stim.range(1, 4));
        end
      endcase
      return t;
    endfunction

    function iso_tlp unsupported();
      iso_tlp t = new();
      bit [63:0] address = bar2 + 64'(4 * stim.range(0, 4095));
      case (stim.range(0, 5))
        0: begin
          t.dw = '{header_dw0(3'b000, 5'b00010, 1, 0, 0), {requester, tag, 4'h0, 4'hF},
                   {16'h0000, 16'(4 * stim.range(0, 255))}};
          t.nph = 1;
        end
        1: begin
          t.dw = '{header_dw0(3'b010, 5'b00010, 1, 0, 0), {requester, tag, 4'h0, 4'hF},
                   {16'h0000, 16'(4 * stim.range(0, 255))}, stim.next()};
          t.nph = 1;
          t.npd = 1;
        end
        2: begin
          t.dw = '{header_dw0(3'b000, 5'b00100, 1, 0, 0), {requester, tag, 4'h0, 4'hF},
                   {own_id(), 4'h0, 12'(4 * stim.range(0, 63))}};
          t.nph = 1;
        end
        3: begin
          t.dw = '{header_dw0(3'b000, 5'b00001, 4, 0, 0), {requester, tag, 4'hF, 4'hF},
                   {address[31:2], 2'b00}};
          t.nph = 1;
          t.bar_hit = 3'b010;
        end
        4: begin
          t.dw = '{header_dw0(3'b010, 5'b01100, 1, 0, 0), {requester, tag, 4'h0, 4'hF},
                   {address[31:3], 3'b000}, stim.next()};
          t.nph = 1;
          t.npd = 1;
          t.bar_hit = 3'b010;
        end
        default: begin
          // Posted write with a translated address
          t = window_request(1'b1, 0, 16);
          t.dw[0][11:10] = 2'(stim.range(1, 3));
        end
      endcase
      tag++;
      return t;
    endfunction

    function iso_tlp message();
      iso_tlp t = new();
      int length = stim.range(1, 4);
      bit [7:0] code;
      bit with_data = 1'b0;
      case (stim.range(0, 3))
        0: code = 8'h20;
        1: code = 8'h7F;
        2: begin
          code = 8'h7E;
          with_data = 1'b1;
        end
        default: begin
          code = 8'h7F;
          with_data = 1'b1;
        end
      endcase
      t.dw = '{header_dw0({1'b0, with_data, 1'b1}, 5'b10100, with_data ? length : 0, 0, 0),
               {requester, tag, code}, 32'h0000_1AB4, stim.next()};
      if (with_data) add_payload(t, length);
      t.ph = 1;
      t.pd = with_data ? data_credits(length) : 0;
      tag++;
      return t;
    endfunction

    function iso_tlp completion(bit foreign);
      iso_tlp t = new();
      int length = stim.range(1, 8);
      bit with_data = stim.chance(70);
      bit [2:0] status = with_data ? 3'b000 : (stim.chance(50) ? 3'b001 : 3'b100);
      bit [15:0] target = foreign ? 16'(stim.next()) : own_id();
      t.dw = '{header_dw0({1'b0, with_data, 1'b0}, 5'b01010, with_data ? length : 0, 0, 0),
               {16'h0A00, status, 1'b0, 12'(4 * length)},
               {target, 8'(stim.next()), 1'b0, 7'(4 * stim.range(0, 31))}};
      if (with_data) add_payload(t, length);
      return t;
    endfunction

    // Completions of the pieces issued on this port. Each answers every byte of its piece, in
    // completions that end on 64-byte boundaries and carry at most 128 bytes.
    function void reply(iso_piece piece, int due);
      bit [63:0] address = piece.address;
      bit [63:0] stop;
      bit [63:0] last = piece.address + 64'(4 * piece.length);
      int left = read_bytes(piece.length, piece.first_be, piece.last_be);
      int skip = leading_off(piece.first_be);
      int dws;
      while (address < last) begin
        iso_tlp t = new();
        stop = (address & ~64'h3F) + 128;
        if (stop > last) stop = last;
        dws = int'((stop - address) / 4);
        t.dw = '{header_dw0(3'b010, 5'b01010, dws, piece.tc, piece.attr),
                 {own_id(), 3'b000, 1'b0, 12'(left)},
                 {piece.requester, piece.tag, 1'b0, 7'(address[6:0] + 7'(skip))}};
        repeat (dws) t.dw.push_back(answer_rng.next());
        t.kind = K_REPLY;
        replies.push_back(t);
        reply_due.push_back(due);
        left -= 4 * dws - skip;
        skip = 0;
        address = stop;
      end
    endfunction

    function void take_piece();
      iso_piece piece = new();
      bit [31:0] dw0 = vif.tx_data[31:0];
      piece.length = dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
      piece.tc = dw0[22:20];
      piece.attr = {dw0[18], dw0[13:12]};
      piece.requester = vif.tx_data[63:48];
      piece.tag = vif.tx_data[47:40];
      piece.last_be = vif.tx_data[39:36];
      piece.first_be = vif.tx_data[35:32];
      piece.address = dw0[29] ? {vif.tx_data[95:64], vif.tx_data[127:98], 2'b00}
                              : {32'h0, vif.tx_data[95:66], 2'b00};
      piece.seen = now;
      tag_seen[piece.tag] = 1'b1;
      tag_last_seen[piece.tag] = now;
      pieces_seen++;
      if (answering && answer_rng.chance(answer_percent)) begin
        pieces_answered++;
        if (answer_rng.chance(late_percent)) reply(piece, now + answer_rng.range(late_low, late_high));
        else reply(piece, now + answer_rng.range(fast_low, fast_high));
      end else begin
        unanswered.push_back(piece);
      end
    endfunction

    // Its tag went to no later piece, and its timeout and one more period cannot have passed
    function bit quarantined(iso_piece piece, int cycle);
      return piece.seen == tag_last_seen[piece.tag] && cycle < piece.seen + quarantine_cycles;
    endfunction

    function int quarantined_tags(int cycle);
      int count = 0;
      foreach (unanswered[k]) if (quarantined(unanswered[k], cycle)) count++;
      return count;
    endfunction

    function int unused_tags();
      int count = 0;
      foreach (tag_seen[k]) if (!tag_seen[k]) count++;
      return count;
    endfunction

    // The first completion a piece would have had, sent after its read ended. Tags still in
    // quarantine go first.
    function iso_tlp stale_reply(bit take);
      int index, first;
      int choices[$];
      iso_piece piece;
      iso_tlp t;
      if (unanswered.size() == 0) return null;
      foreach (unanswered[k]) if (quarantined(unanswered[k], now)) choices.push_back(k);
      if (choices.size() == 0) foreach (unanswered[k]) choices.push_back(k);
      index = choices[stim.range(0, choices.size() - 1)];
      piece = unanswered[index];
      if (take) begin
        unanswered.delete(index);
        if (quarantined(piece, now)) stale_in_quarantine++;
      end
      first = replies.size();
      reply(piece, 0);
      t = replies[first];
      while (replies.size() > first) begin
        void'(replies.pop_back());
        void'(reply_due.pop_back());
      end
      return t;
    endfunction

    // Up to 40 DWs, so that it takes several beats
    function iso_tlp unused_tag_reply();
      int tags[$];
      int length;
      iso_tlp t;
      foreach (tag_seen[k]) if (!tag_seen[k]) tags.push_back(k);
      if (tags.size() == 0) return null;
      length = stim.range(1, 40);
      t = new();
      t.dw = '{header_dw0(3'b010, 5'b01010, length, 0, 0), {16'h0A00, 3'b000, 1'b0, 12'(4 * length)},
               {own_id(), 8'(tags[stim.range(0, tags.size() - 1)]), 1'b0, 7'(4 * stim.range(0, 31))}};
      add_payload(t, length);
      return t;
    endfunction

    function iso_tlp make(kind_e kind);
      iso_tlp t;
      int dws;
      case (kind)
        K_WRITE_DIRECT: t = window_request(1'b1, 0, 64);
        K_WRITE_LUT: t = window_request(1'b1, 1, 64);
        K_WRITE_OUTSIDE: t = outside_request(1'b1);
        K_READ_WINDOW: t = window_request(1'b0, stim.range(0, 1), 32);
        K_READ_OUTSIDE: t = outside_request(1'b0);
        K_BAR0_WRITE: begin
          case (stim.range(0, 4))
            0: t = bar0_write('h004, 1);
            1: t = bar0_write('h000, stim.range(1, 2));
            2, 3: t = bar0_write('h2000 + 8 * stim.range(0, 63), stim.range(1, 2));
            default: t = bar0_write(4 * stim.range(0, 4095), 1);
          endcase
        end
        K_RING: begin
          t = bar0_write('h008, 1);
          if (stim.chance(40)) t.dw[t.dw.size()-1] = 32'hFFFF_FFFF;
        end
        K_SCRATCH: begin
          dws = stim.chance(25) ? 2 : 1;
          t = bar0_write('h100 + 4 * (dws == 2 ? (scratch_next & 14) : scratch_next), dws);
          scratch_next = (scratch_next + dws) % 16;
        end
        K_BAR0_READ: begin
          dws = stim.chance(30) ? 2 : 1;
          t = bar0_read(dws == 2 ? (register_offset() & ~7) : register_offset(), dws);
        end
        K_BAR0_BAD_SIZE: begin
          dws = stim.range(2, 4);
          if (stim.chance(50)) t = bar0_write('h104 + 8 * stim.range(0, 6), dws);
          else t = bar0_read('h104 + 8 * stim.range(0, 6), dws);
        end
        K_MALFORMED: t = malformed();
        K_POISONED: begin
          t = window_request(1'b1, stim.range(0, 1), 64);
          if (stim.chance(50)) t.dw[0][14] = 1'b1;
          else t.poison_beat = stim.range(0, t.beats() - 1);
        end
        K_UNSUPPORTED: t = unsupported();
        K_MESSAGE: t = message();
        K_CPL_STALE: t = completion(1'b0);
        K_CPL_LATE, K_CPL_BAD, K_CPL_POISONED: begin
          t = stale_reply(kind == K_CPL_LATE);
          if (t == null) begin
            t = unused_tag_reply();
            kind = K_CPL_UNUSED;
          end
          if (t == null) begin
            t = completion(1'b0);
            kind = K_CPL_STALE;
          end else if (kind == K_CPL_BAD) begin
            // One DW more or fewer than Length
            if (t.dw.size() > 4 && stim.chance(50)) void'(t.dw.pop_back());
            else t.dw.push_back(stim.next());
          end else if (kind == K_CPL_POISONED) begin
            if (stim.chance(50)) t.dw[0][14] = 1'b1;
            else t.poison_beat = 0;
          end
        end
        K_CPL_UNUSED: begin
          t = unused_tag_reply();
          if (t == null) begin
            t = completion(1'b0);
            kind = K_CPL_STALE;
          end
        end
        default: t = completion(1'b1);
      endcase
      t.kind = kind;
      return t;
    endfunction

    function iso_tlp draw();
      int total = 0;
      int pick;
      foreach (weight[k]) total += weight[k];
      if (total == 0) return null;
      pick = stim.range(0, total - 1);
      foreach (weight[k]) begin
        if (pick < weight[k]) return make(kind_e'(k));
        pick -= weight[k];
      end
      return null;
    endfunction

    function bit fits(iso_tlp t);
      return used_ph + t.ph <= limit_ph && used_pd + t.pd <= limit_pd &&
             used_nph + t.nph <= limit_nph && used_npd + t.npd <= limit_npd;
    endfunction

    // TX stream: count what the bridge sends and owe it the credits back
    function void take_tx_beat();
      bit [31:0] dw0 = vif.tx_data[31:0];
      bit [4:0] typ = dw0[28:24];
      int length = dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
      int data = dw0[30] ? data_credits(length) : 0;
      if (typ == 5'b01010 || typ == 5'b01011) begin
        received_cpl++;
        if (dw0[30] && length > 2) received_long_data++;
        case (vif.tx_data[47:45])
          3'b000: received_sc++;
          3'b001: received_ur++;
          3'b100: received_ca++;
          default: ;
        endcase
      end else if (typ[4:3] == 2'b10 || (typ == 5'b00000 && dw0[30])) begin
        received_posted++;
        owed_ph++;
        owed_pd += data;
      end else begin
        received_np++;
        owed_nph++;
        owed_npd += data;
        if (typ == 5'b00000 && !dw0[30]) take_piece();
      end
    endfunction

    function int give(ref int owed, input int most);
      int amount = owed < most ? owed : most;
      owed -= amount;
      return amount;
    endfunction

    function void return_credits(int cycle);
      if (return_interval == 0 || cycle % return_interval != 0) return;
      grant_ph += give(owed_ph, return_headers);
      grant_pd += give(owed_pd, return_data);
      grant_nph += give(owed_nph, return_headers);
      grant_npd += give(owed_npd, return_data);
    endfunction

    task drive_beat();
      bit [511:0] data = '0;
      bit [63:0] valid = '1;
      int first, count, last_dws;
      if (current == null) begin
        vif.rx_valid <= 1'b0;
        vif.rx_sop <= 1'b0;
        vif.rx_eop <= 1'b0;
        vif.rx_byte_valid <= '0;
        vif.rx_bar_hit <= '0;
        vif.rx_poison <= 1'b0;
        return;
      end
      first = 16 * beat;
      count = current.dw.size() - first;
      if (count > 16) count = 16;
      for (int i = 0; i < count; i++) data[32*i+:32] = current.dw[first+i];
      if (beat == current.beats() - 1 && !current.truncated) begin
        last_dws = count;
        valid = (last_dws == 16) ? '1 : (64'd1 << (4 * last_dws)) - 1;
        if (current.hole_in_bv && last_dws > 1) valid[4*(last_dws-2)+:4] = 4'h0;
      end
      vif.rx_data <= data;
      vif.rx_valid <= 1'b1;
      vif.rx_sop <= beat == 0;
      vif.rx_eop <= beat == current.beats() - 1 && !current.truncated;
      vif.rx_byte_valid <= valid;
      vif.rx_bar_hit <= current.bar_hit;
      vif.rx_poison <= beat == current.poison_beat;
    endtask

    function int due_reply(int cycle);
      foreach (reply_due[k]) if (reply_due[k] <= cycle) return k;
      return -1;
    endfunction

    // One clock edge. Reads what the port showed in the cycle that ends here.
    task step(int cycle, bit global_reset_n);
      bit in_reset = !global_reset_n || port_reset || !vif.rst_n;
      int due;

      now = cycle;

      if (in_reset) restart();
      vif.rst_n <= global_reset_n && !port_reset;
      vif.partner_ph_limit <= 12'(grant_ph);
      vif.partner_pd_limit <= 16'(grant_pd);
      vif.partner_nph_limit <= 12'(grant_nph);
      vif.partner_npd_limit <= 16'(grant_npd);
      vif.tx_ready <= ctrl.chance(tx_ready_percent);
      vif.err_ready <= ctrl.chance(err_ready_percent);
      if (in_reset) begin
        drive_beat();
        return;
      end

      // Credits the bridge released in that cycle
      limit_ph += vif.release_ph;
      limit_pd += vif.release_pd;
      limit_nph += vif.release_nph;
      limit_npd += vif.release_npd;

      if (vif.tx_valid && vif.tx_ready && vif.tx_sop) take_tx_beat();
      if (vif.err_valid && vif.err_ready) errors_taken[vif.err_type]++;
      return_credits(cycle);

      if (current != null && vif.rx_valid && vif.rx_ready) begin
        beat++;
        if (beat == current.beats()) current = null;
      end

      // Replies and overruns go ahead of the drawn traffic, without credits
      due = due_reply(cycle);
      if (current == null && due >= 0) begin
        current = replies[due];
        replies.delete(due);
        reply_due.delete(due);
        beat = 0;
        replies_sent++;
      end
      if (current == null && overrun_left > 0) begin
        current = window_request(1'b1, 0, 1);
        current.kind = K_OVERRUN;
        beat = 0;
        overrun_left--;
        used_ph++;
        used_pd++;
        sent[K_OVERRUN]++;
        sent_posted++;
      end

      if (current == null && traffic_on) begin
        if (pending == null) pending = draw();
        if (pending != null && !ctrl.chance(gap_percent)) begin
          if (fits(pending)) begin
            current = pending;
            pending = null;
            beat = 0;
            used_ph += current.ph;
            used_pd += current.pd;
            used_nph += current.nph;
            used_npd += current.npd;
            sent[current.kind]++;
            if (current.ph != 0) sent_posted++;
          end else begin
            cycles_stalled++;
          end
        end
      end
      drive_beat();
    endtask

    function void report();
      string line;
      line = $sformatf("%s: sent", name);
      foreach (sent[k]) begin
        kind_e kind = kind_e'(k);
        if (sent[k] != 0) line = {line, $sformatf(" %s=%0d", kind.name(), sent[k])};
      end
      $display("%s", line);
      $display("%s: received posted=%0d np=%0d cpl=%0d (sc=%0d ur=%0d ca=%0d), credit stalls=%0d",
               name, received_posted, received_np, received_cpl, received_sc, received_ur,
               received_ca, cycles_stalled);
      if (pieces_seen != 0)
        $display("%s: read pieces issued here %0d, answered %0d, never answered %0d, replies sent %0d",
                 name, pieces_seen, pieces_answered, pieces_seen - pieces_answered, replies_sent);
      line = $sformatf("%s: error requests taken", name);
      foreach (errors_taken[k])
        if (errors_taken[k] != 0) line = {line, $sformatf(" %0d:%0d", k, errors_taken[k])};
      $display("%s", line);
    endfunction
  endclass

endpackage
