// Ten-bit tags of the completions the bridge sends, and completions with T9 or T8 it receives
class ipn_tests_tags extends ipn_env;

  static function bit owns(string name);
    return name inside {"tag_reads", "tag_local", "tag_read_status", "tag_alias"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "tag_reads": test_tag_reads();
      "tag_local": test_tag_local();
      "tag_read_status": test_tag_read_status();
      "tag_alias": test_tag_alias();
      default: super.run_test(name);
    endcase
  endtask

  // Tallies of the completions the model took

  function automatic void log_completions(bit on);
    for (int p = 0; p < 2; p++) begin
      monitor.ports[p].log_cpls = on;
      monitor.ports[p].checked_cpls.delete();
      monitor.ports[p].log_errs = on;
      monitor.ports[p].checked_errs.delete();
    end
  endfunction

  // Completions on port of one Tag[9:8] class, to the reader or to other requesters, with the
  // given status, with or without data, locked or not
  function automatic int count_cpls(int port, bit to_reader, int status, bit with_data,
                                    int tag_class, bit locked = 0);
    int count = 0;
    foreach (monitor.ports[port].checked_cpls[i]) begin
      bit [95:0] header = monitor.ports[port].checked_cpls[i];
      bit [9:0] tag = header_tag(header[31:0], header[95:64]);
      if ((header[95:80] == 16'(reader_rid(port))) != to_reader) continue;
      if (int'(header[47:45]) != status || header[30] != with_data || header[24] != locked)
        continue;
      if (int'(tag[9:8]) == tag_class) count++;
    end
    return count;
  endfunction

  // Reads of the reader on port in one class that took at least two completions
  function automatic int count_split_reads(int port, int tag_class);
    int per_tag[int];
    int count = 0;
    foreach (monitor.ports[port].checked_cpls[i]) begin
      bit [95:0] header = monitor.ports[port].checked_cpls[i];
      int tag = int'(header_tag(header[31:0], header[95:64]));
      if (header[95:80] != 16'(reader_rid(port)) || header[47:45] != 0) continue;
      per_tag[tag] = per_tag.exists(tag) ? per_tag[tag] + 1 : 1;
    end
    foreach (per_tag[tag]) if (tag >> 8 == tag_class && per_tag[tag] >= 2) count++;
    return count;
  endfunction

  // Error requests of one type on port whose header carries a tag of the class
  function automatic int count_errs(int port, int err_type, int tag_class);
    int count = 0;
    foreach (monitor.ports[port].checked_errs[i]) begin
      bit [100:0] entry = monitor.ports[port].checked_errs[i];
      bit [9:0] tag = header_tag(entry[31:0], entry[95:64]);
      if (int'(entry[100:96]) == err_type && int'(tag[9:8]) == tag_class) count++;
    end
    return count;
  endfunction

  // Fails unless count is at least one, naming what was missing
  function automatic void need(int count, string what, int port, int tag_class);
    if (count == 0)
      tb_fail($sformatf("%s: none on %s with Tag[9:8] %02b", what, port_name(port), 2'(tag_class)));
  endfunction

  function automatic ipn_tlp with_class(ipn_tlp tlp, int tag_class, int port);
    tlp.tag[9:8] = 2'(tag_class);
    if (tlp.rid == 16'(reader_rid(port))) tlp.rid ^= 16'h0001;
    return tlp;
  endfunction

  // Reads through the direct and the lookup-table windows from both sides, every reader tag
  // class in turn, cut at MRRS 128 into several pieces, each answered in 64-byte completions and
  // returned in completions of at most the requester's MPS
  task automatic test_tag_reads();
    longint pieces_before[2];
    longint reads_before[2];
    lut_bring_up(20, 20);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      set_mps(p, p);
      memory[p].split_mode = p;
      memory[p].delay_max = 80;
      sink[p].ready_percent = 70;
    end
    for (int window = 0; window < 2; window++) begin
      log_completions(1);
      for (int p = 0; p < 2; p++) begin
        pieces_before[p] = monitor.ports[1 - p].read_pieces;
        reads_before[p] = reads_sent[p];
      end
      fork
        for (int i = 0; i < 48; i++) tag_read(0, window, i);
        for (int i = 0; i < 48; i++) tag_read(1, window, i);
      join
      wait_all_idle();
      wait_reads(20000);
      for (int p = 0; p < 2; p++) begin
        string what = $sformatf("%s window", window ? "lookup-table" : "direct");
        longint pieces = monitor.ports[1 - p].read_pieces - pieces_before[p];
        longint reads = reads_sent[p] - reads_before[p];
        $display("TAGS %s reads from %s: %0d reads, %0d pieces, returned completions by class %0d %0d %0d %0d",
                 what, port_name(p), reads, pieces, count_cpls(p, 1, 0, 1, 0),
                 count_cpls(p, 1, 0, 1, 1), count_cpls(p, 1, 0, 1, 2), count_cpls(p, 1, 0, 1, 3));
        if (pieces < 2 * reads)
          tb_fail($sformatf("%s: %0d pieces for %0d reads from %s, expected several each", what,
                            pieces, reads, port_name(p)));
        for (int c = 0; c < 4; c++) begin
          need(count_cpls(p, 1, 0, 1, c), $sformatf("%s: returned data", what), p, c);
          need(count_split_reads(p, c), $sformatf("%s: reads returned in several completions", what), p, c);
        end
      end
    end
    log_completions(0);
    min_tx = 4 * 48 * 3;
  endtask

  // Read i of a phase: 1 to 160 DWs, and one in five a full page. Five against the four tag
  // classes gives the full pages every class.
  task automatic tag_read(int port, int window, int i);
    int length = i % 5 == 4 ? 1024 : 1 + $urandom_range(159);
    bit [3:0] first_be;
    bit [3:0] last_be;
    random_be(length, first_be, last_be);
    if (window == 0) begin
      bit [63:0] offset = length == 1024 ? 64'(4096 * (i + 4)) : window_offset(port);
      if (page_room(offset) < length) offset[11:0] = 12'h0;
      read(port, offset, length, first_be, last_be, 24);
    end else begin
      int index = random_valid_segment(port);
      bit [63:0] offset = length == 1024 ? 64'(4096 * (i % 2)) : segment_offset(port);
      lut_read(port, index, offset, length, 24, 1);
    end
  endtask

  // Completions that the local completer makes: UR outside the windows, for unsupported types
  // and toward a port without Bus Master Enable, CA of the window policy and of containment, and
  // BAR0 read data, from both sides with every tag class
  task automatic test_tag_local();
    ipn_tlp tlp;
    bring_up(layout);
    log_completions(1);
    for (int i = 0; i < 16; i++)
      for (int p = 0; p < 2; p++) begin
        int c = i % 4;
        bit [63:0] beyond = bar2_base[p] + (64'd1 << win_exp[p]) + (window_offset(p) & 64'hF_FFF0);
        bit [63:0] addr = bar2_base[p] + window_offset(p);
        addr[11:0] = 12'h100;
        send(p, with_class(mem_read(p, beyond, 1 + i % 3, 4'hF, i % 3 == 0 ? 4'h0 : 4'hF), c, p));
        send(p, with_class(mem_read(p, bar4_base[p] + 64'(16 * i), 1, 4'($urandom_range(15)), 4'h0),
                           c, p));
        send(p, with_class(request(p, FMT_3DW, TYPE_IO, 64'h1000 + 4 * i, 1, 4'hF, 4'h0), c, p));
        send(p, with_class(request(p, FMT_3DW_DATA, TYPE_CFG1, 64'h0201_0010, 1, 4'hC, 4'h0), c, p));
        send(p, with_class(request(p, mem_fmt(addr, 0), TYPE_MEM_LOCKED, addr, 2, 4'hF, 4'hF), c, p));
        send(p, with_class(request(p, mem_fmt(addr, 1), TYPE_CAS, addr, 2, 4'hF, 4'hF), c, p));
        tlp = window_read(p);
        tlp.at = 2'b01;
        send(p, with_class(tlp, c, p));
        send(p, with_class(bar0_read(p, 'hC, 1), c, p));
        send(p, with_class(bar0_read(p, quiet_bar0_offset(), 2), c, p));
      end
    wait_all_idle();

    // Policy refuses non-posted requests on both windows
    win_np = '{0, 0};
    commit_windows();
    for (int i = 0; i < 8; i++)
      for (int p = 0; p < 2; p++) send(p, with_class(window_read(p), i % 4, p));
    wait_all_idle();
    win_np = '{1, 1};
    commit_windows();

    // Destination without Bus Master Enable
    for (int p = 0; p < 2; p++) begin
      cfg_bme[1 - p] = 0;
      drive_cfg(1 - p);
      cycles(20);
      for (int i = 0; i < 8; i++) send(p, with_class(window_read(p), i % 4, p));
      wait_all_idle();
      cycles(100);
      cfg_bme[1 - p] = 1;
      drive_cfg(1 - p);
      cycles(20);
    end

    // Containment, entered by a malformed write
    for (int p = 0; p < 2; p++) begin
      tlp = window_write(p, 4, 1);
      tlp.extra_dws = 1;
      send(p, tlp);
      wait_all_idle();
      cycles(50);
      for (int i = 0; i < 8; i++) send(p, with_class(window_read(p), i % 4, p));
      wait_all_idle();
      cycles(200);
      leave_containment();
      cycles(20);
    end
    drain();

    for (int p = 0; p < 2; p++)
      for (int c = 0; c < 4; c++) begin
        $display("TAGS local completions on %s, Tag[9:8] %02b: UR %0d, CA %0d, CplLk UR %0d, BAR0 data %0d",
                 port_name(p), 2'(c), count_cpls(p, 0, 1, 0, c), count_cpls(p, 0, 4, 0, c),
                 count_cpls(p, 0, 1, 0, c, 1), count_cpls(p, 0, 0, 1, c));
        need(count_cpls(p, 0, 1, 0, c), "UR completions", p, c);
        need(count_cpls(p, 0, 4, 0, c), "CA completions", p, c);
        need(count_cpls(p, 0, 1, 0, c, 1), "CplLk UR completions", p, c);
        need(count_cpls(p, 0, 0, 1, c), "BAR0 read completions", p, c);
      end
    log_completions(0);
    min_tx = 2 * (16 * 9 + 8 * 3);
    min_err = 2 * (16 * 7 + 8 * 3);
  endtask

  // UR and CA of the completer passed on, and CA of the bridge after a completion timeout, for
  // reads of every tag class from both sides
  task automatic test_tag_read_status();
    bring_up(layout);
    set_timeout(50, 10);
    log_completions(1);
    for (int p = 0; p < 2; p++) begin
      set_mrrs(p, 0);
      memory[p].ur_percent = 15;
      memory[p].ca_percent = 15;
      memory[p].silent_percent = 12;
    end
    fork
      for (int i = 0; i < 160; i++) random_read(0, 64, 48);
      for (int i = 0; i < 160; i++) random_read(1, 64, 48);
    join
    wait_all_idle();
    wait_reads(20000);
    cycles(2000);
    for (int p = 0; p < 2; p++)
      for (int c = 0; c < 4; c++) begin
        int bridge_ca = count_errs(p, 15, c);
        $display("TAGS read outcomes on %s, Tag[9:8] %02b: UR %0d, CA %0d (of them %0d reported as the bridge's), data %0d",
                 port_name(p), 2'(c), count_cpls(p, 1, 1, 0, c), count_cpls(p, 1, 4, 0, c),
                 bridge_ca, count_cpls(p, 1, 0, 1, c));
        need(count_cpls(p, 1, 1, 0, c), "UR passed on", p, c);
        need(count_cpls(p, 1, 4, 0, c) - bridge_ca, "CA passed on", p, c);
        need(bridge_ca, "CA of the bridge", p, c);
      end
    log_completions(0);
    min_tx = 2 * 160;
    min_err = 20;
  endtask

  // Completions with T9 or T8 set whose low byte is the tag of a live piece. The test first
  // plays the completer: a copy of a piece's first or second completion, exact but for Tag[9:8]
  // and with inverted data, goes ahead of the real one. Then the memories add such copies to
  // random reads. Each copy must be unexpected, counted, logged with reason 13 and reported, and
  // every read must still end with its data.
  task automatic test_tag_alias();
    int sent[2] = '{0, 0};
    int sent_class[2][4];
    int reads_done = 0;
    bring_up(layout);
    audit_flush();
    for (int p = 0; p < 2; p++) set_mrrs(p, 0);
    answer_pieces_self(1);
    for (int round = 0; round < 12; round++) begin
      int p = round % 2;
      int y = 1 - p;
      int c = 1 + (round / 2) % 3;
      longint failed = monitor.ports[p].reader_failed;
      longint done = monitor.ports[p].reader_done;
      longint issued;
      bit [127:0] header;
      ipn_tlp copy;
      read(p, 64'h4000 + 64'h80 * round, 32, 4'hF, 4'hF);
      next_piece(y, header, issued);
      for (int half = 0; half < 2; half++) begin
        copy = piece_cpl(y, header, 16 * half, 16);
        copy.tag[9:8] = 2'(half ? 4 - c : c);
        foreach (copy.payload[i]) copy.payload[i] = ~copy.payload[i];
        send(y, copy);
        sent[y]++;
        sent_class[y][copy.tag[9:8]]++;
        cycles(20);
        send(y, piece_cpl(y, header, 16 * half, 16));
        cycles(20);
      end
      wait_read_done(p);
      if (monitor.ports[p].reader_failed != failed || monitor.ports[p].reader_done != done + 1)
        tb_fail($sformatf("round %0d: the read of %s did not end with its data", round,
                          port_name(p)));
      else reads_done++;
    end
    answer_pieces_self(0);
    wait_all_idle();
    cycles(100);
    check_aliases("completer played by the test", sent, sent_class);
    if (reads_done != 12) tb_fail($sformatf("%0d of 12 reads ended with their data", reads_done));

    // The memories copy the first completion of half the pieces
    for (int p = 0; p < 2; p++) begin
      memory[p].alias_percent = 50;
      memory[p].split_mode = 1;
      memory[p].aliases = '{0, 0, 0, 0};
    end
    reads_both(60, 96, 32);
    wait_all_idle();
    wait_reads(20000);
    cycles(200);
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < 4; c++) sent_class[p][c] = int'(memory[p].aliases[c]);
      sent[p] = sent_class[p][1] + sent_class[p][2] + sent_class[p][3];
    end
    check_aliases("copies made by the memories", sent, sent_class);
    expect_no_failed_reads("tag_alias");
    min_tx = 12 + 2 * 60;
    min_err = 24;
  endtask

  // Every copy sent since the last check is counted in UNEXPECTED_CPL and logged with reason
  // 13, with T9 or T8 in the logged header. The counters are cleared for the next check.
  task automatic check_aliases(string what, int sent[2], int sent_class[2][4]);
    audit_record_t records[$];
    int logged[2][4];
    int unexpected;
    audit_collect(records, what);
    foreach (records[i]) begin
      bit [9:0] tag = header_tag(records[i].word[0], records[i].word[2]);
      if (records[i].word[4][3:0] == 13) logged[records[i].word[4][9]][tag[9:8]]++;
    end
    for (int p = 0; p < 2; p++) begin
      read_counter(p, CNT_UNEXPECTED_CPL, unexpected);
      $display("TAGS %s, %s: %0d copies sent (Tag[9:8] 01b %0d, 10b %0d, 11b %0d), UNEXPECTED_CPL %0d, records %0d %0d %0d",
               what, port_name(p), sent[p], sent_class[p][1], sent_class[p][2], sent_class[p][3],
               unexpected, logged[p][1], logged[p][2], logged[p][3]);
      if (unexpected != sent[p])
        tb_fail($sformatf("%s: UNEXPECTED_CPL of %s reads %0d, %0d copies were sent", what,
                          port_name(p), unexpected, sent[p]));
      if (logged[p][0] != 0)
        tb_fail($sformatf("%s: %0d unexpected-completion records of %s without T9 or T8", what,
                          logged[p][0], port_name(p)));
      for (int c = 1; c < 4; c++) begin
        need(sent_class[p][c], $sformatf("%s: copies sent", what), p, c);
        if (logged[p][c] != sent_class[p][c])
          tb_fail($sformatf("%s: %0d records of %s with Tag[9:8] %02b, %0d copies were sent", what,
                            logged[p][c], port_name(p), 2'(c), sent_class[p][c]));
      end
      axil.write_reg(REG_COUNTERS + 'h80 * p + 4 * CNT_UNEXPECTED_CPL, 0);
    end
  endtask
endclass
