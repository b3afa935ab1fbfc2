// Controller models, monitors and management sequencer of the top-level testbench
package ipn_tb_pkg;

  localparam int MAX_DW = 1100;
  localparam int PORT_HOST = 0;
  localparam int PORT_SECURE = 1;

  // Gen4 x8 link: 15.754 GB/s at 425 MHz is 37.07 bytes a cycle, kept in hundredths
  localparam int LINK_CENTIBYTES = 3707;
  localparam int LINK_BURST_CENTIBYTES = 3707 * 10;
  localparam int FRAMING_BYTES = 8;

  // Reference model
  import "DPI-C" function void ipn_model_init(
    input int lut_window_en,
    input int doorbell_en,
    input int read_path_en
  );
  import "DPI-C" function void ipn_model_set_features(
    input int lut_window,
    input int doorbell,
    input int read_path
  );
  import "DPI-C" function void ipn_model_global_reset(input longint cycle);
  import "DPI-C" function void ipn_model_port_reset(
    input int port,
    input longint cycle
  );
  import "DPI-C" function void ipn_model_rx_cut(
    input int port,
    input longint start_cycle,
    input longint cycle,
    input int unsigned dw0
  );
  import "DPI-C" function void ipn_model_set_cfg(
    input int port,
    input longint cycle,
    input int bus,
    input int device,
    input longint bar0_base,
    input longint bar2_base,
    input longint bar4_base,
    input int mps,
    input int mrrs,
    input int bus_master_en,
    input int msix_en,
    input int msix_mask
  );
  import "DPI-C" function void ipn_model_set_ext_tag(
    input int port,
    input longint cycle,
    input int enable
  );
  import "DPI-C" function void ipn_model_tx_ready(
    input int port,
    input longint cycle,
    input int ready
  );
  import "DPI-C" function int ipn_model_axi_write(
    input longint cycle,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int ipn_model_axi_read(
    input longint cycle,
    input int addr,
    output int data,
    output int mask
  );
  import "DPI-C" function void ipn_model_axi_read_result(
    input longint cycle,
    input int addr,
    input int data
  );
  import "DPI-C" function void ipn_model_rx_tlp(
    input int port,
    input longint start_cycle,
    input longint cycle,
    input int unsigned dws[MAX_DW],
    input int ndw,
    input int bar_hit,
    input int poison
  );
  import "DPI-C" function int ipn_model_tx_tlp(
    input int port,
    input longint start_cycle,
    input longint cycle,
    input int unsigned dws[MAX_DW],
    input int ndw,
    input int poison
  );
  import "DPI-C" function void ipn_model_tx_offer(
    input int port,
    input longint cycle,
    input int unsigned header[4]
  );
  import "DPI-C" function int ipn_model_err_req(
    input int port,
    input longint cycle,
    input int err_type,
    input int unsigned header[4]
  );
  import "DPI-C" function void ipn_model_rx_release(
    input int port,
    input longint cycle,
    input int ph,
    input int pd,
    input int nph,
    input int npd
  );
  import "DPI-C" function int ipn_model_final_check(input longint cycle);
  import "DPI-C" function int ipn_model_error_count();
  import "DPI-C" function void ipn_model_settle(input longint cycle);
  import "DPI-C" function int ipn_model_open_reads();
  import "DPI-C" function void ipn_model_irq(
    input longint cycle,
    input int level
  );
  import "DPI-C" function longint ipn_model_commits_live();
  import "DPI-C" function longint ipn_model_commit_worst();

  // READ_PATH_EN of the design under test, set by the testbench top
  int build_read_path = 1;

  // Shared state
  longint tb_cycle;
  int tb_errors;
  bit verbose;

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("cycle %0d: %s", tb_cycle, message);
  endfunction

  function automatic string port_name(int port);
    return port == PORT_HOST ? "host" : "secure";
  endfunction

  function automatic bit [63:0] urandom64();
    return {$urandom(), $urandom()};
  endfunction

  // Credit classes as in the partner_infinite bit order
  localparam int CRED_PH = 0;
  localparam int CRED_PD = 1;
  localparam int CRED_NPH = 2;
  localparam int CRED_NPD = 3;
  localparam int CRED_CPLH = 4;
  localparam int CRED_CPLD = 5;

  localparam int CLASS_P = 0;
  localparam int CLASS_NP = 1;
  localparam int CLASS_CPL = 2;
  localparam int CLASS_NONE = 3;

  // Class of a TLP from its first header DW, CLASS_NONE for reserved encodings
  function automatic int tlp_class(bit [31:0] dw0);
    bit [2:0] fmt = dw0[31:29];
    bit [4:0] typ = dw0[28:24];
    if (fmt[2]) return CLASS_NONE;
    if (typ[4:3] == 2'b10) return fmt[0] ? CLASS_P : CLASS_NONE;
    case (typ)
      5'b00000: return fmt[1] ? CLASS_P : CLASS_NP;
      5'b00001: return fmt[1] ? CLASS_NONE : CLASS_NP;
      5'b00010, 5'b00100, 5'b00101: return fmt == 3'b000 || fmt == 3'b010 ? CLASS_NP : CLASS_NONE;
      5'b01100, 5'b01101, 5'b01110: return fmt[1] ? CLASS_NP : CLASS_NONE;
      5'b01010, 5'b01011: return fmt[0] ? CLASS_NONE : CLASS_CPL;
      default: return CLASS_NONE;
    endcase
  endfunction

  // All ten bits of a tag: T9 and T8 from DW0, Tag[7:0] from DW1 of a request or DW2 of a
  // completion
  function automatic bit [9:0] header_tag(bit [31:0] dw0, bit [31:0] tag_dw);
    return {dw0[23], dw0[19], tag_dw[15:8]};
  endfunction

  function automatic int data_credits(bit [31:0] dw0);
    int length_dw = dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
    if (!dw0[30]) return 0;
    return (length_dw + 3) / 4;
  endfunction

  // One TLP as the link partner sends it
  class ipn_tlp;
    bit [2:0] fmt;
    bit [4:0] typ;
    bit [2:0] tc;
    bit [2:0] attr;
    bit th;
    bit td;
    bit ep;
    bit [1:0] at;
    bit [9:0] length;
    bit [15:0] rid;
    bit [9:0] tag;
    bit [3:0] last_be;
    bit [3:0] first_be;
    bit [63:0] addr;
    bit [7:0] msg_code;
    bit [31:0] dw1_override;
    bit use_dw1_override;
    bit [31:0] dw2_override;
    bit use_dw2_override;
    bit [31:0] payload[$];
    int extra_dws;
    bit [2:0] bar_hit;
    bit poison_sideband;
    int poison_beat;

    // Stream faults: byte_valid rule broken, or the next start beat follows early
    int bv_fault;
    int cut_after_beats;
    int gap_before;

    function new();
      poison_beat = 0;
      cut_after_beats = 0;
    endfunction

    function automatic void words(ref int unsigned dws[$]);
      bit [31:0] dw0;
      dws.delete();
      dw0 = {fmt, typ, tag[9], tc, tag[8], attr[2], 1'b0, th, td, ep, attr[1:0], at, length};
      dws.push_back(dw0);
      if (use_dw1_override) dws.push_back(dw1_override);
      else if (typ[4:3] == 2'b10) dws.push_back({rid, tag[7:0], msg_code});
      else dws.push_back({rid, tag[7:0], last_be, first_be});
      if (use_dw2_override) begin
        dws.push_back(dw2_override);
      end else if (fmt[0]) begin
        dws.push_back(addr[63:32]);
        dws.push_back({addr[31:2], 2'b00});
      end else begin
        dws.push_back({addr[31:2], 2'b00});
      end
      foreach (payload[i]) dws.push_back(payload[i]);
      if (td) dws.push_back($urandom());
      if (extra_dws > 0) begin
        for (int i = 0; i < extra_dws; i++) dws.push_back($urandom());
      end else begin
        for (int i = 0; i < -extra_dws && dws.size() > 3; i++) void'(dws.pop_back());
      end
    endfunction

    function automatic int header_dws();
      return fmt[0] ? 4 : 3;
    endfunction

    // Bytes on the link: header, payload and digest plus framing and LCRC
    function automatic int link_bytes();
      return 4 * (header_dws() + payload.size() + (td ? 1 : 0)) + FRAMING_BYTES;
    endfunction
  endclass

  // Credit arithmetic of the specification's flow-control section
  function automatic bit credit_fits(int limit, int consumed, int need, int width);
    int modulus = 1 << width;
    int room = (limit - (consumed + need)) & (modulus - 1);
    return room <= (modulus >> 1);
  endfunction

  // RX driver: the link partner sending into the bridge
  class ipn_rx_driver;
    virtual ipn_port_if vif;
    int port;
    ipn_tlp pending[$];
    ipn_tlp current;
    bit [511:0] beat_data[$];
    bit [63:0] beat_valid[$];
    int beat_index;
    int beat_count;

    int limit_ph, limit_pd, limit_nph, limit_npd;
    int consumed_ph, consumed_pd, consumed_nph, consumed_npd;
    int budget;
    bit ignore_credits;
    bit paced;
    int idle_percent;
    int gap_left;
    bit was_in_reset;
    longint sent_tlps;
    longint last_start_cycle;

    function new(virtual ipn_port_if vif, int port);
      this.vif = vif;
      this.port = port;
      paced = 1;
      idle_percent = 0;
      was_in_reset = 1;
    endfunction

    function automatic bit idle();
      return current == null && pending.size() == 0;
    endfunction

    function automatic void push(ipn_tlp tlp);
      pending.push_back(tlp);
    endfunction

    function automatic void restart_credits();
      limit_ph = int'(vif.init_ph);
      limit_pd = int'(vif.init_pd);
      limit_nph = int'(vif.init_nph);
      limit_npd = int'(vif.init_npd);
      consumed_ph = 0;
      consumed_pd = 0;
      consumed_nph = 0;
      consumed_npd = 0;
    endfunction

    function automatic bit credits_allow(ipn_tlp tlp, ref int unsigned dws[$]);
      int cls = tlp_class(dws[0]);
      int data = data_credits(dws[0]);
      if (ignore_credits) return 1;
      case (cls)
        CLASS_P:
        return credit_fits(limit_ph, consumed_ph, 1, 12) &&
            credit_fits(limit_pd, consumed_pd, data, 16);
        CLASS_NP:
        return credit_fits(limit_nph, consumed_nph, 1, 12) &&
            credit_fits(limit_npd, consumed_npd, data, 16);
        default: return 1;
      endcase
    endfunction

    function automatic void consume(ref int unsigned dws[$]);
      int cls = tlp_class(dws[0]);
      int data = data_credits(dws[0]);
      if (cls == CLASS_P) begin
        consumed_ph = (consumed_ph + 1) & 12'hFFF;
        consumed_pd = (consumed_pd + data) & 16'hFFFF;
      end else if (cls == CLASS_NP) begin
        consumed_nph = (consumed_nph + 1) & 12'hFFF;
        consumed_npd = (consumed_npd + data) & 16'hFFFF;
      end
    endfunction

    function automatic void build_beats(ipn_tlp tlp, ref int unsigned dws[$]);
      int total = dws.size();
      int beats = (total + 15) / 16;
      beat_data.delete();
      beat_valid.delete();
      for (int b = 0; b < beats; b++) begin
        bit [511:0] data = '0;
        bit [63:0] valid = '0;
        for (int lane = 0; lane < 16; lane++) begin
          int index = b * 16 + lane;
          if (index < total) begin
            data[32*lane+:32] = dws[index];
            valid[4*lane+:4] = 4'hF;
          end
        end
        beat_data.push_back(data);
        beat_valid.push_back(valid);
      end

      // Byte-valid faults sit in payload lanes and always lose whole DWs
      case (tlp.bv_fault)
        1: if (beats > 1) beat_valid[0][63:60] = 4'h0;
        2: beat_valid[beats-1][(4*((total-1)%16))+:4] = 4'h3;
        3:
        if ((total - 1) % 16 >= 5) beat_valid[beats-1][4*4+:4] = 4'h0;
        else if (beats > 1) beat_valid[0][4*4+:4] = 4'h0;
        default: ;
      endcase
      beat_count = beats;
      if (tlp.cut_after_beats > 0 && tlp.cut_after_beats < beats) beat_count = tlp.cut_after_beats;
    endfunction

    task automatic run();
      forever begin
        @(negedge vif.clk);
        #1;
        step();
      end
    endtask

    task automatic step();
      int unsigned dws[$];
      bit in_reset = !vif.glob_rst_n || !vif.rst_n;

      if (in_reset) begin
        vif.rx_valid <= 1'b0;
        vif.rx_sop <= 1'b0;
        vif.rx_eop <= 1'b0;
        current = null;
        budget = 0;
        was_in_reset = 1;
        return;
      end
      if (was_in_reset) begin
        restart_credits();
        was_in_reset = 0;
      end

      // Releases of this cycle
      limit_ph = (limit_ph + int'(vif.release_ph)) & 12'hFFF;
      limit_pd = (limit_pd + int'(vif.release_pd)) & 16'hFFFF;
      limit_nph = (limit_nph + int'(vif.release_nph)) & 12'hFFF;
      limit_npd = (limit_npd + int'(vif.release_npd)) & 16'hFFFF;

      if (paced) begin
        budget += LINK_CENTIBYTES;
        if (budget > LINK_BURST_CENTIBYTES) budget = LINK_BURST_CENTIBYTES;
      end

      // Start the next TLP
      if (current == null && pending.size() != 0) begin
        ipn_tlp next = pending[0];
        if (gap_left == 0 && next.gap_before > 0) gap_left = next.gap_before + 1;
        if (gap_left > 1) begin
          gap_left--;
        end else if (idle_percent != 0 && $urandom_range(99) < idle_percent) begin
        end else begin
          int index = 0;
          next.words(dws);

          // Posted writes and completions may pass non-posted requests that wait for credit,
          // and keep their own order. A commit's hold can keep every non-posted credit.
          if (!credits_allow(next, dws) &&
              tlp_class({next.fmt, next.typ, 24'h0}) == CLASS_NP) begin
            for (int i = 1; i < pending.size(); i++) begin
              int cls = tlp_class({pending[i].fmt, pending[i].typ, 24'h0});
              if (cls == CLASS_NP) continue;
              index = i;
              next = pending[i];
              next.words(dws);
              break;
            end
          end
          if ((!paced || budget > 0) && credits_allow(next, dws)) begin
            pending.delete(index);
            gap_left = 0;
            current = next;
            consume(dws);
            build_beats(next, dws);
            beat_index = 0;
            if (paced) budget -= 100 * next.link_bytes();
          end
        end
      end

      // Drive a beat
      if (current != null) begin
        if (beat_index == 0) begin
          sent_tlps++;
          last_start_cycle = tb_cycle;
        end
        vif.rx_valid <= 1'b1;
        vif.rx_data <= beat_data[beat_index];
        vif.rx_byte_valid <= beat_valid[beat_index];
        vif.rx_sop <= beat_index == 0;
        vif.rx_eop <= beat_index == beat_data.size() - 1;
        vif.rx_bar_hit <= current.bar_hit;
        vif.rx_poison <= current.poison_sideband && beat_index == current.poison_beat;
        if (vif.rx_ready) begin
          beat_index++;
          if (beat_index >= beat_count) current = null;
        end
      end else begin
        vif.rx_valid <= 1'b0;
        vif.rx_sop <= 1'b0;
        vif.rx_eop <= 1'b0;
        vif.rx_poison <= 1'b0;
      end
    endtask
  endclass

  // A TLP received by the link partner, waiting for its buffer to drain
  class ipn_drain_entry;
    int cls;
    int header;
    int data;
    int bytes;
  endclass

  // TX sink: the link partner receiving from the bridge and returning credits
  class ipn_tx_sink;
    virtual ipn_port_if vif;
    int port;
    int ready_percent;
    int err_ready_percent;
    int advertised[6];
    bit [5:0] infinite;
    int limit[6];
    int consumed[6];
    bit withhold[3];
    int slow_divider;
    ipn_drain_entry drain[$];
    int budget;
    bit in_tlp;
    int tlp_class_now;
    longint tlps;

    function new(virtual ipn_port_if vif, int port);
      this.vif = vif;
      this.port = port;
      ready_percent = 100;
      err_ready_percent = 100;
      advertised = '{32, 512, 16, 64, 0, 0};
      infinite = 6'b110000;
      slow_divider = 1;
    endfunction

    function automatic void restart();
      for (int i = 0; i < 6; i++) begin
        limit[i] = advertised[i];
        consumed[i] = 0;
      end
      drain.delete();
      in_tlp = 0;
      budget = 0;
      drive_limits();
    endfunction

    function automatic void drive_limits();
      vif.partner_ph_limit <= 12'(limit[CRED_PH]);
      vif.partner_pd_limit <= 16'(limit[CRED_PD]);
      vif.partner_nph_limit <= 12'(limit[CRED_NPH]);
      vif.partner_npd_limit <= 16'(limit[CRED_NPD]);
      vif.partner_cplh_limit <= 12'(limit[CRED_CPLH]);
      vif.partner_cpld_limit <= 16'(limit[CRED_CPLD]);
      vif.partner_infinite <= infinite;
    endfunction

    function automatic bit drained();
      foreach (drain[i]) if (!withhold[drain[i].cls]) return 0;
      return 1;
    endfunction

    // Start beat of a TX TLP: it must fit the credits advertised so far
    function automatic void take_start(bit [31:0] dw0);
      int cls = tlp_class(dw0);
      int data = data_credits(dw0);
      int header_index;
      ipn_drain_entry entry;
      if (cls == CLASS_NONE) begin
        tb_fail($sformatf("%s TX: TLP with reserved Fmt/Type %08h", port_name(port), dw0));
        return;
      end
      header_index = 2 * cls;
      if (!infinite[header_index] &&
          !credit_fits(limit[header_index], consumed[header_index], 1, 12))
        tb_fail($sformatf("%s TX: header credit overrun, class %0d", port_name(port), cls));
      if (!infinite[header_index+1] &&
          !credit_fits(limit[header_index+1], consumed[header_index+1], data, 16))
        tb_fail($sformatf("%s TX: data credit overrun, class %0d", port_name(port), cls));
      consumed[header_index] = (consumed[header_index] + 1) & 12'hFFF;
      consumed[header_index+1] = (consumed[header_index+1] + data) & 16'hFFFF;
      entry = new();
      entry.cls = cls;
      entry.header = 1;
      entry.data = data;
      entry.bytes = 4 * ((dw0[29] ? 4 : 3) + (dw0[30] ? (dw0[9:0] == 0 ? 1024 : int'(dw0[9:0])) : 0)) + FRAMING_BYTES;
      drain.push_back(entry);
    endfunction

    task automatic run();
      restart();
      fork
        forever begin
          @(posedge vif.clk);
          if (vif.glob_rst_n && vif.rst_n && vif.tx_valid && vif.tx_ready) begin
            if (vif.tx_sop) begin
              take_start(vif.tx_data[31:0]);
              tlps++;
            end
          end
        end
        forever begin
          @(negedge vif.clk);
          #1;
          step();
        end
      join
    endtask

    task automatic step();
      bit in_reset = !vif.glob_rst_n || !vif.rst_n;
      if (in_reset) begin
        restart();
        vif.tx_ready <= 1'b0;
        vif.err_ready <= 1'b0;
        return;
      end
      vif.tx_ready <= ready_percent >= 100 || $urandom_range(99) < ready_percent;
      vif.err_ready <= err_ready_percent >= 100 || $urandom_range(99) < err_ready_percent;

      // Drain the partner buffer at link pace
      budget += LINK_CENTIBYTES / slow_divider;
      if (budget > LINK_BURST_CENTIBYTES) budget = LINK_BURST_CENTIBYTES;
      for (int i = 0; i < drain.size(); i++) begin
        ipn_drain_entry entry = drain[i];
        if (withhold[entry.cls]) continue;
        if (budget < 100 * entry.bytes) break;
        budget -= 100 * entry.bytes;
        if (!infinite[2*entry.cls]) limit[2*entry.cls] = (limit[2*entry.cls] + 1) & 12'hFFF;
        if (!infinite[2*entry.cls+1])
          limit[2*entry.cls+1] = (limit[2*entry.cls+1] + entry.data) & 16'hFFFF;
        drain.delete(i);
        i--;
      end
      if (drain.size() == 0 && budget > 0) budget = 0;
      drive_limits();
    endtask
  endclass


  // Expected AXI responses, in acceptance order
  class ipn_axi_expect;
    int addr;
    int resp;
    int data;
    int mask;
  endclass

  // One port's monitor: assembles TLPs and reports every event to the model
  class ipn_port_monitor;
    virtual ipn_port_if vif;
    int port;
    int unsigned rx_words[$];
    bit rx_open;
    longint rx_start;
    longint rx_last;
    int rx_bar;
    bit rx_poisoned;
    int unsigned tx_words[$];
    bit tx_open;
    bit tx_offered;
    longint tx_start;
    bit tx_poisoned;
    bit have_cfg;
    bit [255:0] last_cfg;
    bit have_ext_tag;
    bit last_ext_tag;
    bit have_ready;
    bit last_ready;
    bit was_in_reset;

    longint rx_tlps;
    longint tx_tlps;
    longint tx_payload_bytes;
    longint err_reqs;
    longint err_types[32];
    longint first_tx_start;
    longint last_tx_end;
    longint last_rx_start;
    longint last_tx_start_cycle;
    int mismatches;

    // Cycles with posted credits released, and a log of TX TLPs and error requests while enabled
    longint release_cycles;
    bit log_tx;
    longint tx_log_start[$];
    bit [95:0] tx_log_header[$];
    longint err_log[$];

    // Read pieces the bridge issued, for the memory model behind the port
    bit [127:0] issued_reads[$];
    longint read_pieces;
    bit log_reads;
    bit [127:0] read_log[$];

    // RX TLPs with their start beat cycles and first four DWs, while enabled
    bit log_rx;
    longint rx_log_start[$];
    bit [127:0] rx_log_head[$];

    // TX TLPs with their first and last beat cycles and first four DWs, while enabled
    bit log_words;
    longint word_start[$];
    longint word_end[$];
    bit [127:0] word_head[$];

    // Headers of the completions and error requests the model took, while enabled
    bit log_cpls;
    bit [95:0] checked_cpls[$];
    bit log_errs;
    bit [100:0] checked_errs[$];

    // Completions returned to this port's reader, and the reads it has open by tag
    int reader_rid;
    int reader_open[int];
    longint reader_done;
    longint reader_failed;
    longint reader_payload_bytes;
    longint reader_first_cycle;
    longint reader_last_cycle;

    function new(virtual ipn_port_if vif, int port);
      this.vif = vif;
      this.port = port;
      first_tx_start = -1;
      reader_rid = -1;
      reader_first_cycle = -1;
    endfunction

    function automatic void note_tx(longint cycle, int count, ref int unsigned words[MAX_DW]);
      bit [31:0] dw0 = words[0];
      if (dw0[31:30] == 2'b00 && dw0[28:24] == 5'b00000) begin
        issued_reads.push_back({count > 3 ? words[3] : 32'h0, words[2], words[1], words[0]});
        if (log_reads) read_log.push_back({dw0[29] ? words[3] : 32'h0, words[2], words[1], words[0]});
        read_pieces++;
      end
      if (dw0[28:24] == 5'b01010 && reader_rid >= 0 && words[2][31:16] == 16'(reader_rid)) begin
        int length = dw0[30] ? (dw0[9:0] == 0 ? 1024 : int'(dw0[9:0])) : 0;
        int byte_count = words[1][11:0] == 0 ? 4096 : int'(words[1][11:0]);
        int tag = int'(header_tag(dw0, words[2]));
        bit last = words[1][15:13] != 0 || 4 * length - int'(words[2][1:0]) >= byte_count;
        if (reader_first_cycle < 0) reader_first_cycle = cycle;
        reader_last_cycle = cycle;
        reader_payload_bytes += 4 * length;
        if (words[1][15:13] != 0) reader_failed++;
        if (last) reader_done++;
        if (!reader_open.exists(tag)) begin
          tb_fail($sformatf("%s TX: completion for tag %h, which no open read of the reader holds",
                            port_name(port), 10'(tag)));
        end else if (last) begin
          reader_open[tag]--;
          if (reader_open[tag] == 0) reader_open.delete(tag);
        end
      end
    endfunction

    function automatic void send_rx(longint cycle);
      int unsigned words[MAX_DW];
      int count = rx_words.size() > MAX_DW ? MAX_DW : rx_words.size();
      for (int i = 0; i < count; i++) words[i] = rx_words[i];
      if (verbose)
        $display("%0d: %s RX %08h %08h %08h %08h poison %0d", cycle, port_name(port), words[0],
                 words[1], words[2], count > 3 ? words[3] : 0, rx_poisoned);
      ipn_model_rx_tlp(port, rx_start, cycle, words, count, rx_bar, rx_poisoned);
      if (log_rx) begin
        rx_log_start.push_back(rx_start);
        rx_log_head.push_back({words[3], words[2], words[1], words[0]});
      end
      if (words[0][31:30] == 2'b00 && words[0][28:24] == 5'b00000 && reader_rid >= 0 &&
          words[1][31:16] == 16'(reader_rid)) begin
        int tag = int'(header_tag(words[0], words[1]));
        reader_open[tag] = reader_open.exists(tag) ? reader_open[tag] + 1 : 1;
      end
      rx_tlps++;
      rx_open = 0;
      rx_words.delete();
    endfunction

    function automatic void sample_reset(longint cycle);
      bit in_reset = !vif.glob_rst_n || !vif.rst_n;
      if (!vif.rst_n && vif.glob_rst_n && rx_open)
        ipn_model_rx_cut(port, rx_start, cycle, rx_words.size() ? rx_words[0] : 0);
      if (!vif.rst_n) ipn_model_port_reset(port, cycle);
      if (in_reset) begin
        rx_open = 0;
        rx_words.delete();
        tx_open = 0;
        tx_offered = 0;
        tx_words.delete();
        reader_open.delete();
      end
      was_in_reset = in_reset;
    endfunction

    function automatic void sample_cfg(longint cycle);
      bit [255:0] now = {
        vif.cfg_bus,
        vif.cfg_device,
        vif.cfg_bar0_base,
        vif.cfg_bar2_base,
        vif.cfg_bar4_base,
        vif.cfg_mps,
        vif.cfg_mrrs,
        vif.cfg_bus_master_en,
        vif.cfg_msix_en,
        vif.cfg_msix_mask
      };
      if (have_cfg && now == last_cfg) return;
      have_cfg = 1;
      last_cfg = now;
      ipn_model_set_cfg(port, cycle, int'(vif.cfg_bus), int'(vif.cfg_device), vif.cfg_bar0_base,
                        vif.cfg_bar2_base, vif.cfg_bar4_base, int'(vif.cfg_mps),
                        int'(vif.cfg_mrrs), int'(vif.cfg_bus_master_en), int'(vif.cfg_msix_en),
                        int'(vif.cfg_msix_mask));
    endfunction

    // The enable and TX ready go to the model apart, so that the other fields are reported as
    // before. An enable that is not driven counts as set.
    function automatic void sample_ext_tag(longint cycle);
      bit enable = vif.cfg_ext_tag_en !== 1'b0;
      bit ready = vif.glob_rst_n && vif.rst_n && vif.tx_ready === 1'b1;
      if (!have_ext_tag || enable != last_ext_tag) ipn_model_set_ext_tag(port, cycle, int'(enable));
      have_ext_tag = 1;
      last_ext_tag = enable;
      if (!have_ready || ready != last_ready) ipn_model_tx_ready(port, cycle, int'(ready));
      have_ready = 1;
      last_ready = ready;
    endfunction

    function automatic void sample_release(longint cycle);
      if (!vif.glob_rst_n || !vif.rst_n) return;
      if (vif.release_ph != 0 || vif.release_pd != 0) release_cycles++;
      if (vif.release_ph != 0 || vif.release_pd != 0 || vif.release_nph != 0 ||
          vif.release_npd != 0)
        ipn_model_rx_release(port, cycle, int'(vif.release_ph), int'(vif.release_pd),
                             int'(vif.release_nph), int'(vif.release_npd));
    endfunction

    // Only whole DWs are passed on, so a byte_valid fault reaches the model as a short payload
    function automatic void sample_rx(longint cycle);
      if (!vif.glob_rst_n || !vif.rst_n || !vif.rx_valid || !vif.rx_ready) return;
      if (vif.rx_sop) begin
        if (rx_open) send_rx(rx_last);
        rx_open = 1;
        rx_start = cycle;
        rx_bar = int'(vif.rx_bar_hit);
        rx_poisoned = 0;
        last_rx_start = cycle;
      end
      if (!rx_open) return;
      for (int lane = 0; lane < 16; lane++)
        if (vif.rx_byte_valid[4*lane+:4] == 4'hF) rx_words.push_back(vif.rx_data[32*lane+:32]);
      rx_poisoned |= vif.rx_poison;
      rx_last = cycle;
      if (vif.rx_eop) send_rx(cycle);
    endfunction

    function automatic void sample_tx(longint cycle);
      int unsigned words[MAX_DW];
      int count;
      if (!vif.glob_rst_n || !vif.rst_n) return;
      if (!vif.tx_valid) begin
        tx_offered = 0;
        return;
      end

      // The model hears of a start beat in the first cycle it is on offer
      if (vif.tx_sop && !tx_offered) begin
        int unsigned header[4];
        for (int i = 0; i < 4; i++) header[i] = vif.tx_data[32*i+:32];
        ipn_model_tx_offer(port, cycle, header);
      end
      tx_offered = vif.tx_sop && !vif.tx_ready;
      if (!vif.tx_ready) return;
      if (vif.tx_sop) begin
        tx_open = 1;
        tx_start = cycle;
        tx_poisoned = 0;
        tx_words.delete();
        last_tx_start_cycle = cycle;
        if (first_tx_start < 0) first_tx_start = cycle;
      end
      if (!tx_open) return;
      for (int lane = 0; lane < 16; lane++)
        if (vif.tx_byte_valid[4*lane+:4] == 4'hF) tx_words.push_back(vif.tx_data[32*lane+:32]);
      tx_poisoned |= vif.tx_poison;
      if (!vif.tx_eop) return;
      count = tx_words.size() > MAX_DW ? MAX_DW : tx_words.size();
      for (int i = 0; i < count; i++) words[i] = tx_words[i];
      note_tx(cycle, count, words);
      if (log_words) begin
        word_start.push_back(tx_start);
        word_end.push_back(cycle);
        word_head.push_back({count > 3 ? words[3] : 32'h0, words[2], words[1], words[0]});
      end
      if (log_tx) begin
        tx_log_start.push_back(tx_start);
        tx_log_header.push_back({words[2], words[1], words[0]});
      end
      if (verbose)
        $display("%0d: %s TX %08h %08h %08h %08h poison %0d", cycle, port_name(port), words[0],
                 words[1], words[2], count > 3 ? words[3] : 0, tx_poisoned);
      if (ipn_model_tx_tlp(port, tx_start, cycle, words, count, tx_poisoned) != 0) begin
        mismatches++;
        tb_fail($sformatf("%s TX TLP %08h %08h from cycle %0d does not match the model",
                          port_name(port), words[0], words[1], tx_start));
      end else if (log_cpls && words[0][28:25] == 4'b0101) begin
        checked_cpls.push_back({words[2], words[1], words[0]});
      end
      tx_tlps++;
      if (tx_words[0][30]) tx_payload_bytes += 4 * (tx_words[0][9:0] == 0 ? 1024 : int'(tx_words[0][9:0]));
      last_tx_end = cycle;
      tx_open = 0;
      tx_words.delete();
    endfunction

    function automatic void sample_err(longint cycle);
      int unsigned header[4];
      if (!vif.glob_rst_n || !vif.rst_n || !vif.err_valid || !vif.err_ready) return;
      for (int i = 0; i < 4; i++) header[i] = vif.err_header[32*i+:32];
      err_reqs++;
      err_types[vif.err_type]++;
      if (log_tx) err_log.push_back(cycle);
      if (verbose)
        $display("%0d: %s error request type %0d header %08h %08h %08h %08h", cycle,
                 port_name(port), vif.err_type, header[0], header[1], header[2], header[3]);
      if (ipn_model_err_req(port, cycle, int'(vif.err_type), header) != 0) begin
        mismatches++;
        tb_fail($sformatf("%s error request type %0d, header %08h, not expected by the model",
                          port_name(port), vif.err_type, header[0]));
      end else if (log_errs) begin
        checked_errs.push_back({vif.err_type, header[2], header[1], header[0]});
      end
    endfunction

    function automatic bit tx_busy();
      return vif.tx_valid || vif.err_valid || tx_open;
    endfunction
  endclass

  // A scheduled completion of the memory model
  class ipn_mem_reply;
    longint due;
    int tag;
    ipn_tlp tlp;
  endclass

  // Memory behind a port: answers the read pieces the bridge issues there. The knobs make it
  // split, delay, interleave, poison, refuse or forget completions, or send ones the bridge must
  // take as unexpected. What the bridge must do with each is decided by the reference model.
  class ipn_memory;
    virtual ipn_port_if vif;
    int port;
    ipn_rx_driver rx;
    ipn_port_monitor monitor;

    int mps;
    int completer_id;
    int split_mode;
    int delay_min;
    int delay_max;
    int gap_max;
    int poison_percent;
    int ur_percent;
    int ca_percent;
    int silent_percent;
    int stale_percent;
    int stale_delay;
    int duplicate_percent;
    int foreign_percent;
    int alias_percent;
    int overrun_percent;
    int stale_every;
    int stale_phase;
    int ur_align;
    int ur_delay;
    bit hold;
    bit interleave;
    int fixed_delay;

    ipn_mem_reply replies[$];
    int outstanding[int];
    longint pieces;
    longint completions;
    longint injected;
    longint aliases[4];
    int waiting;
    int peak_waiting;

    function new(virtual ipn_port_if vif, int port, ipn_rx_driver rx, ipn_port_monitor monitor);
      this.vif = vif;
      this.port = port;
      this.rx = rx;
      this.monitor = monitor;
      mps = 256;
      completer_id = port == 0 ? 16'h0A10 : 16'h0B20;
      split_mode = 0;
      delay_min = 4;
      delay_max = 40;
      gap_max = 3;
      interleave = 1;
      fixed_delay = -1;
      ur_delay = -1;
      stale_delay = 4000;
    endfunction

    static function automatic bit [31:0] word_at(int port, bit [63:0] addr);
      bit [63:0] mix = (addr >> 2) * 64'h9E37_79B9_7F4A_7C15 + 64'(port + 1) * 64'hC2B2_AE3D_27D4_EB4F;
      return mix[63:32] ^ mix[31:0];
    endfunction

    function automatic int piece_bytes(int length, bit [3:0] first_be, bit [3:0] last_be,
                                       output int lead);
      int trail = 0;
      lead = 0;
      if (length == 1) begin
        int first = 0;
        int last = 3;
        if (first_be == 0) return 1;
        while (!first_be[first]) first++;
        while (!first_be[last]) last--;
        lead = first;
        return last - first + 1;
      end
      while (lead < 4 && !first_be[lead]) lead++;
      while (trail < 4 && !last_be[3-trail]) trail++;
      return 4 * length - lead - trail;
    endfunction

    function automatic ipn_tlp completion(bit [15:0] rid, bit [9:0] tag, int status,
                                          int byte_count, int lower, bit [63:0] first_addr,
                                          int dws, bit [2:0] tc, bit [2:0] attr);
      ipn_tlp tlp = new();
      tlp.fmt = dws > 0 ? 3'b010 : 3'b000;
      tlp.typ = 5'b01010;
      tlp.tc = tc;
      tlp.attr = attr;
      tlp.tag = tag;
      tlp.length = 10'(dws);
      tlp.use_dw1_override = 1;
      tlp.dw1_override = {16'(completer_id), 3'(status), 1'b0, 12'(byte_count)};
      tlp.use_dw2_override = 1;
      tlp.dw2_override = {rid, tag[7:0], 1'b0, 7'(lower)};
      for (int i = 0; i < dws; i++) tlp.payload.push_back(word_at(port, first_addr + 64'(4 * i)));
      tlp.bar_hit = 3'b000;
      return tlp;
    endfunction

    // Completions of one piece, cut at 64-byte boundaries and at most MPS long
    function automatic void answer(bit [127:0] header);
      bit [31:0] dw0 = header[31:0];
      bit [31:0] dw1 = header[63:32];
      bit four = dw0[29];
      bit [63:0] addr = four ? {header[95:64], header[127:98], 2'b00} : {32'h0, header[95:66], 2'b00};
      int length = dw0[9:0] == 0 ? 1024 : int'(dw0[9:0]);
      bit [15:0] rid = dw1[31:16];
      bit [9:0] tag = header_tag(dw0, dw1);
      bit [2:0] tc = dw0[22:20];
      bit [2:0] attr = {dw0[18], dw0[13:12]};
      int lead;
      int remaining = piece_bytes(length, dw1[3:0], dw1[7:4], lead);
      int done_dws = 0;
      longint due;
      int roll = $urandom_range(99);

      pieces++;
      due = fixed_delay >= 0 ? tb_cycle + fixed_delay : tb_cycle + $urandom_range(delay_max, delay_min);
      outstanding[int'(tag)] = 1;

      if (ur_align > 0 && addr % 64'(ur_align) == 0) begin
        if (ur_delay >= 0) due = tb_cycle + ur_delay;
        schedule(due, tag, completion(rid, tag, 1, remaining, int'(addr[6:0]) + lead, addr, 0, tc,
                                      attr));
        return;
      end
      if (stale_every > 0 && pieces % stale_every == stale_phase) due += stale_delay;
      if (roll < silent_percent) return;
      roll -= silent_percent;
      if (roll < ur_percent + ca_percent) begin
        int status = roll < ur_percent ? 1 : 4;
        schedule(due, tag, completion(rid, tag, status, remaining, int'(addr[6:0]) + lead, addr, 0,
                                      tc, attr));
        return;
      end
      roll -= ur_percent + ca_percent;
      if (roll < stale_percent) due += stale_delay;

      while (done_dws < length) begin
        bit [63:0] here = addr + 64'(4 * done_dws);
        int room = (mps - int'(here % 64'(mps))) / 4;
        int take = length - done_dws;
        int cut;
        ipn_tlp tlp;
        if (take > room) take = room;
        case (split_mode)
          0: cut = (64 - int'(here[5:0])) / 4;
          1: cut = (64 - int'(here[5:0])) / 4 + 16 * $urandom_range(3);
          2: cut = (128 - int'(here[6:0])) / 4;
          default: cut = take;
        endcase
        if (cut < take) take = cut;
        tlp = completion(rid, tag, 0, remaining, done_dws == 0 ? int'(here[6:0]) + lead : int'(here[6:0]),
                         here, take, tc, attr);

        // The first completion again, ahead of it, with T9 or T8 set and inverted data. It fits
        // the live piece in every field but the tag.
        if (alias_percent > 0 && done_dws == 0 && $urandom_range(99) < alias_percent) begin
          ipn_tlp copy = completion(rid, tag, 0, remaining, int'(tlp.dw2_override[6:0]), here, take,
                                    tc, attr);
          copy.tag[9:8] = 2'($urandom_range(3, 1));
          foreach (copy.payload[i]) copy.payload[i] = ~copy.payload[i];
          aliases[copy.tag[9:8]]++;
          injected++;
          schedule(due, tag, copy);
          due += 1;
        end
        if ($urandom_range(99) < poison_percent) begin
          if ($urandom_range(1)) tlp.ep = 1;
          else tlp.poison_sideband = 1;
        end
        // One DW too many, kept within MPS so that it is not malformed
        if (done_dws + take == length && 4 * (take + 1) <= mps &&
            $urandom_range(99) < overrun_percent) begin
          ipn_tlp over = completion(rid, tag, 0, remaining, int'(tlp.dw2_override[6:0]), here,
                                    take + 1, tc, attr);
          injected++;
          schedule(due, tag, over);
          due += 1;
        end
        schedule(due, tag, tlp);
        if ($urandom_range(99) < duplicate_percent) begin
          injected++;
          schedule(due + 1, tag, completion(rid, tag, 0, remaining, int'(tlp.dw2_override[6:0]),
                                            here, take, tc, attr));
        end
        remaining -= 4 * take - (done_dws == 0 ? lead : 0);
        done_dws += take;
        due += $urandom_range(gap_max);
      end
      if ($urandom_range(99) < foreign_percent) begin
        ipn_tlp foreign;
        bit [9:0] other_tag = tag;
        bit [15:0] other_rid = rid;
        if ($urandom_range(1)) other_rid = rid ^ 16'h0100;
        else while (outstanding.exists(int'(other_tag))) other_tag = 10'($urandom());
        foreign = completion(other_rid, other_tag, 0, 4 * length, int'(addr[6:0]), addr,
                             length < 8 ? length : 8, tc, attr);
        foreign.length = 10'(foreign.payload.size());
        injected++;
        schedule(due, -1, foreign);
      end
    endfunction

    function automatic void schedule(longint due, int tag, ipn_tlp tlp);
      ipn_mem_reply reply = new();
      reply.due = due;
      reply.tag = tag;
      reply.tlp = tlp;
      replies.push_back(reply);
    endfunction

    task automatic run();
      forever begin
        @(negedge vif.clk);
        step();
      end
    endtask

    function automatic void step();
      int ready[$];
      if (!vif.glob_rst_n || !vif.rst_n) begin
        replies.delete();
        outstanding.delete();
        monitor.issued_reads.delete();
        return;
      end
      while (monitor.issued_reads.size() != 0) answer(monitor.issued_reads.pop_front());
      waiting = outstanding.size();
      if (waiting > peak_waiting) peak_waiting = waiting;
      if (hold) return;

      // Due replies, the oldest of each tag first
      begin
        bit seen[int];
        foreach (replies[i]) begin
          int tag = replies[i].tag;
          bit first = tag < 0 || !seen.exists(tag);
          if (tag >= 0) seen[tag] = 1;
          if (first && replies[i].due <= tb_cycle) ready.push_back(i);
        end
      end
      if (ready.size() == 0) return;
      begin
        int pick = interleave ? ready[$urandom_range(ready.size() - 1)] : ready[0];
        ipn_mem_reply reply = replies[pick];
        replies.delete(pick);
        rx.push(reply.tlp);
        completions++;
        if (reply.tag >= 0) begin
          bit last = 1;
          foreach (replies[i]) if (replies[i].tag == reply.tag) last = 0;
          if (last) outstanding.delete(reply.tag);
        end
      end
    endfunction
  endclass

  // Calls the model for every event of a cycle, in one fixed order
  class ipn_monitor;
    virtual ipn_mgmt_if mgmt;
    ipn_port_monitor ports[2];
    ipn_axi_expect write_expect[$];
    ipn_axi_expect read_expect[$];
    mailbox #(int) write_responses;
    mailbox #(int) read_responses;
    longint axi_reads;
    longint axi_writes;
    longint quiet_cycles;
    bit irq_level;

    function new(virtual ipn_mgmt_if mgmt, virtual ipn_port_if host, virtual ipn_port_if secure);
      this.mgmt = mgmt;
      ports[0] = new(host, PORT_HOST);
      ports[1] = new(secure, PORT_SECURE);
      write_responses = new();
      read_responses = new();
    endfunction

    task automatic run();
      forever begin
        @(posedge mgmt.clk);
        sample(tb_cycle);
        tb_cycle++;
      end
    endtask

    function automatic void sample(longint cycle);
      bit busy;
      if (!mgmt.rst_n) begin
        ipn_model_global_reset(cycle);
        write_expect.delete();
        read_expect.delete();
      end
      for (int p = 0; p < 2; p++) ports[p].sample_reset(cycle);
      for (int p = 0; p < 2; p++) ports[p].sample_cfg(cycle);
      for (int p = 0; p < 2; p++) ports[p].sample_ext_tag(cycle);
      for (int p = 0; p < 2; p++) ports[p].sample_release(cycle);
      for (int p = 0; p < 2; p++) ports[p].sample_rx(cycle);
      for (int p = 0; p < 2; p++) ports[p].sample_tx(cycle);
      for (int p = 0; p < 2; p++) ports[p].sample_err(cycle);
      if (mgmt.rst_n && (mgmt.irq === 1'b1) != irq_level) begin
        irq_level = mgmt.irq === 1'b1;
        ipn_model_irq(cycle, int'(irq_level));
      end
      if (!mgmt.rst_n) irq_level = 0;
      if (mgmt.rst_n) sample_axi(cycle);
      busy = ports[0].tx_busy() || ports[1].tx_busy() || ports[0].rx_open || ports[1].rx_open;
      quiet_cycles = busy ? 0 : quiet_cycles + 1;
    endfunction

    function automatic void sample_axi(longint cycle);
      ipn_axi_expect expect_entry;

      // Responses first, they belong to earlier acceptances
      if (mgmt.bvalid && mgmt.bready) begin
        if (write_expect.size() == 0) begin
          tb_fail("AXI write response without an accepted write");
        end else begin
          expect_entry = write_expect.pop_front();
          if (int'(mgmt.bresp) != expect_entry.resp)
            tb_fail($sformatf("AXI write to %04h: bresp %0d, expected %0d", expect_entry.addr,
                              mgmt.bresp, expect_entry.resp));
          void'(write_responses.try_put(int'(mgmt.bresp)));
        end
      end
      if (mgmt.rvalid && mgmt.rready) begin
        if (read_expect.size() == 0) begin
          tb_fail("AXI read response without an accepted read");
        end else begin
          expect_entry = read_expect.pop_front();
          if (int'(mgmt.rresp) != expect_entry.resp)
            tb_fail($sformatf("AXI read of %04h: rresp %0d, expected %0d", expect_entry.addr,
                              mgmt.rresp, expect_entry.resp));
          if (((mgmt.rdata ^ expect_entry.data) & expect_entry.mask) != 0)
            tb_fail($sformatf("AXI read of %04h: %08h, expected %08h under mask %08h",
                              expect_entry.addr, mgmt.rdata, expect_entry.data,
                              expect_entry.mask));
          ipn_model_axi_read_result(cycle, expect_entry.addr, int'(mgmt.rdata));
          axi_reads++;
          void'(read_responses.try_put(int'(mgmt.rdata)));
        end
      end

      // Acceptances. A read taken in the same cycle as a write returns the old value, so the
      // model hears of the read first.
      if (mgmt.arvalid && mgmt.arready) begin
        int data;
        int mask;
        expect_entry = new();
        expect_entry.addr = int'(mgmt.araddr);
        expect_entry.resp = ipn_model_axi_read(cycle, int'(mgmt.araddr), data, mask);
        expect_entry.data = data;
        expect_entry.mask = mask;
        read_expect.push_back(expect_entry);
      end
      if (mgmt.awvalid && mgmt.awready && mgmt.wvalid && mgmt.wready) begin
        expect_entry = new();
        expect_entry.addr = int'(mgmt.awaddr);
        expect_entry.resp = ipn_model_axi_write(cycle, int'(mgmt.awaddr), int'(mgmt.wdata),
                                                int'(mgmt.wstrb));
        write_expect.push_back(expect_entry);
        axi_writes++;
      end
    endfunction

    function automatic int mismatches();
      return ports[0].mismatches + ports[1].mismatches;
    endfunction
  endclass

  // AXI4-Lite management sequencer
  class ipn_axil_sequencer;
    virtual ipn_mgmt_if vif;
    ipn_monitor monitor;
    int ready_percent;

    function new(virtual ipn_mgmt_if vif, ipn_monitor monitor);
      this.vif = vif;
      this.monitor = monitor;
      ready_percent = 100;
    endfunction

    function automatic void idle();
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.awprot <= 3'b000;
      vif.arprot <= 3'b000;
      vif.bready <= 1'b1;
      vif.rready <= 1'b1;
    endfunction

    task automatic drive_ready();
      forever begin
        @(negedge vif.clk);
        #1;
        vif.bready <= ready_percent >= 100 || $urandom_range(99) < ready_percent;
        vif.rready <= ready_percent >= 100 || $urandom_range(99) < ready_percent;
      end
    endtask

    // Offers in the current cycle when called right after a falling edge
    task automatic write(int addr, int data, output int resp, input bit [3:0] strb = 4'hF);
      vif.awaddr <= 16'(addr);
      vif.awprot <= 3'($urandom_range(7));
      vif.wdata <= data;
      vif.wstrb <= strb;
      vif.awvalid <= 1'b1;
      vif.wvalid <= 1'b1;
      do @(posedge vif.clk); while (!(vif.awready && vif.wready));
      @(negedge vif.clk);
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      monitor.write_responses.get(resp);
    endtask

    task automatic read(int addr, output int data);
      vif.araddr <= 16'(addr);
      vif.arprot <= 3'($urandom_range(7));
      vif.arvalid <= 1'b1;
      do @(posedge vif.clk); while (!vif.arready);
      @(negedge vif.clk);
      vif.arvalid <= 1'b0;
      monitor.read_responses.get(data);
    endtask

    task automatic write_reg(int addr, int data);
      int resp;
      write(addr, data, resp);
    endtask
  endclass

endpackage
