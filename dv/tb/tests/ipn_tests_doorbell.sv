// Doorbells, scratchpads, MSI-X and BAR0
class ipn_tests_doorbell extends ipn_env;

  static function bit owns(string name);
    return name inside {"bar0", "bar0_stamp", "doorbell", "egress_all", "dr6", "scratch_race",
                        "msix_mask", "msix_table"};
  endfunction

  virtual task automatic run_test(string name);
    case (name)
      "bar0": test_bar0();
      "bar0_stamp": test_bar0_stamp();
      "doorbell": test_doorbell();
      "egress_all": test_egress_all();
      "dr6": test_dr6();
      "scratch_race": test_scratch_race();
      "msix_mask": test_msix_mask();
      "msix_table": test_msix_table();
      default: super.run_test(name);
    endcase
  endtask

  // BAR0 reads and writes of every size
  task automatic test_bar0();
    bring_up(layout);
    for (int i = 0; i < 100; i++)
      for (int p = 0; p < 2; p++) begin
        int offset = quiet_bar0_offset();
        send(p, bar0_read(p, 'hC, 1));
        send(p, bar0_read(p, offset, 1));
        send(p, bar0_read(p, offset + 4, 1));
        send(p, bar0_read(p, offset, 2));
        send(p, bar0_read(p, offset + 4, 2));
        send(p, bar0_read(p, offset, 3 + i % 4));
        send(p, mem_read(p, bar0_base[p] + 64'(offset), 1, 4'h0, 4'h0));
        send(p, mem_read(p, bar0_base[p] + 64'(offset), 2, 4'h1, 4'h8));
        send(p, mem_write(p, bar0_base[p] + 64'(offset), 1, 4'hF, 4'h0));
        send(p, mem_write(p, bar0_base[p] + 64'(offset + 4), 2, 4'hF, 4'hF));
        send(p, mem_write(p, bar0_base[p] + 64'(offset), 4, 4'hF, 4'hF));
        if (i % 10 == 0) send(p, window_write(p));
      end
    min_tx = 2 * 100 * 8;
    min_err = 2 * 100 * 3;
  endtask

  // BAR0 read completions held behind posted writes toward their port (DR6)
  task automatic test_bar0_stamp();
    bring_up(layout);
    for (int round = 0; round < 6; round++) begin
      int port = round % 2;
      int other = 1 - port;
      sink[port].withhold[CLASS_P] = 1;
      posted_stream(other, 8 + 4 * round, 256);
      wait_rx_idle(other);
      cycles(20);
      send(port, bar0_read(port, 'hC, 1));
      send(port, bar0_read(port, 'h8, 2));
      cycles(300);
      sink[port].withhold[CLASS_P] = 0;
      wait_all_idle();
    end
    min_tx = 6 * 8 + 12;
  endtask

  // Every doorbell bit rung from each side, masked and unmasked, with data in between
  task automatic test_doorbell();
    doorbell_bring_up();
    for (int round = 0; round < 3; round++)
      for (int ringer = 0; ringer < 2; ringer++) begin
        int target = 1 - ringer;
        bit [31:0] mask = round == 0 ? 32'h0 : (round == 1 ? 32'hAAAA_AAAA : 32'h0F0F_0F0F);
        send(target, bar0_write(target, BAR0_DB_MASK, mask));
        wait_all_idle();
        cycles(60);
        for (int n = 0; n < 32; n++) begin
          if (n % 4 == 0) send(ringer, window_write(ringer));
          send(ringer, bar0_write(ringer, BAR0_DB_RING, 32'h1 << n));
        end
        send(ringer, bar0_write2(ringer, BAR0_DB_RING, 32'hFFFF_FFFF, 32'h0));
        wait_all_idle();
        cycles(300);
        doorbell_reads(target);
        cycles(100);
        send(target, bar0_write(target, BAR0_DB_MASK, 32'h0));
        cycles(300);
        send(target, bar0_write(target, BAR0_DB_STATUS, 32'h5555_5555));
        cycles(100);
        doorbell_reads(target);
        send(target, bar0_write2(target, BAR0_DB_STATUS, 32'hFFFF_FFFF, 32'h0));
        cycles(100);
        doorbell_reads(target);
        cycles(100);
      end

    // Ring against a status clear or an unmask of the same bit, swept over the meeting cycle
    for (int delay = 0; delay < 48; delay++) begin
      int ringer = delay % 2;
      int target = 1 - ringer;
      int n = delay % 32;
      send(target, bar0_write(target, BAR0_DB_MASK, delay % 4 < 2 ? 32'h0 : 32'h1 << n));
      wait_all_idle();
      cycles(100);
      fork
        send(ringer, bar0_write(ringer, BAR0_DB_RING, 32'h1 << n));
        begin
          cycles(delay % 24);
          if (delay % 4 < 2) send(target, bar0_write(target, BAR0_DB_STATUS, 32'h1 << n));
          else send(target, bar0_write(target, BAR0_DB_MASK, 32'h0));
        end
      join
      wait_all_idle();
      cycles(200);
      doorbell_reads(target);
      send(target, bar0_write(target, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      cycles(100);
    end
    min_tx = 2 * 3 * 33;
  endtask

  // Every source of one port's egress waiting at once behind a stalled TX stream: writes
  // and reads from the other port, BAR0 reads and reads of the port itself, and rings
  // that owe it MSI-X writes
  task automatic test_egress_all();
    doorbell_bring_up();
    for (int round = 0; round < 4; round++) begin
      int egress = round % 2;
      int other = 1 - egress;
      sink[egress].ready_percent = 0;
      // A ring's MSI-X write is made when the ring leaves the posted queue, so the first
      // ring goes ahead of the writes that are to wait behind it
      send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << (8 * round + 7)));
      cycles(100);
      for (int i = 0; i < 8; i++) begin
        send(other, window_write(other));
        send(other, window_read(other));
        send(egress, window_read(egress));
        send(egress, bar0_read(egress, BAR0_DB_STATUS, 1));
        send(other, bar0_write(other, BAR0_DB_RING, 32'h1 << (8 * round + i)));
      end
      cycles(500);
      sink[egress].ready_percent = 100;
      wait_all_idle();
      wait_reads(20000);
      cycles(200);
    end
    min_tx = 4 * 8 * 4;
  endtask

  // Producer and consumer through a scratchpad flag and a doorbell (DR6)
  task automatic test_dr6();
    doorbell_bring_up();
    for (int round = 0; round < 8; round++) begin
      int producer = round % 2;
      int consumer = 1 - producer;
      int flag = BAR0_SCRATCH + 4 * (round % 16);
      sink[consumer].withhold[CLASS_P] = 1;
      posted_stream(producer, 40 + 3 * round, 256);
      send(producer, bar0_write(producer, flag, 32'hF1A6_0000 + 32'(round)));
      send(producer, bar0_write(producer, BAR0_DB_RING, 32'h1 << (round % 32)));
      wait_rx_idle(producer);

      // The consumer polls the flag while the data is still held
      for (int poll = 0; poll < 6; poll++) begin
        send(consumer, bar0_read(consumer, flag, 1));
        cycles(30);
      end
      send(consumer, bar0_read(consumer, flag & ~7, 2));
      cycles(200);
      sink[consumer].withhold[CLASS_P] = 0;
      wait_all_idle();
      cycles(300);
      send(consumer, bar0_read(consumer, flag, 1));
      doorbell_reads(consumer);
      send(consumer, bar0_write(consumer, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      wait_all_idle();
      cycles(100);
    end
    min_tx = 8 * 40 + 8 * 8;
  endtask

  // Both sides writing one scratchpad in one cycle, all byte-enable mixes
  task automatic test_scratch_race();
    doorbell_bring_up();
    for (int round = 0; round < 64; round++) begin
      int pad = BAR0_SCRATCH + 4 * (round % 16);
      bit [3:0] host_be = 4'(round % 16);
      bit [3:0] secure_be = 4'(15 - round % 16) | 4'(round / 16);
      wait_all_idle();
      cycles(50);
      send(0, bar0_write(0, pad, $urandom(), host_be));
      send(1, bar0_write(1, pad, $urandom(), secure_be));
      wait_all_idle();
      cycles(60);
      send(0, bar0_read(0, pad, 1));
      send(1, bar0_read(1, pad, 1));
      if (round % 8 == 0) begin
        send(0, bar0_read(0, pad & ~7, 2));
        send(1, bar0_write2(1, pad & ~7, $urandom(), $urandom(), 4'h3, 4'hC));
        send(0, bar0_write2(0, pad & ~7, $urandom(), $urandom(), 4'hF, 4'hF));
        cycles(80);
        send(1, bar0_read(1, pad & ~7, 2));
      end
    end
    min_tx = 2 * 64;
  endtask

  // Vectors masked then unmasked, and Function Mask, MSI-X Enable and Bus Master Enable cleared
  // with vectors owed
  task automatic test_msix_mask();
    doorbell_bring_up();
    for (int round = 0; round < 8; round++) begin
      int ringer = round % 2;
      int target = 1 - ringer;
      int cause = round / 2;
      if (cause == 0)
        for (int n = 0; n < 32; n += 3)
          send(target, bar0_write(target, BAR0_MSIX_TABLE + 16 * n + 12, 1));
      else msix_config(target, cause != 2, cause == 1, cause != 3);
      wait_all_idle();
      cycles(60);
      for (int repeat_ring = 0; repeat_ring < 3; repeat_ring++) begin
        for (int n = 0; n < 32; n++) send(ringer, bar0_write(ringer, BAR0_DB_RING, 32'h1 << n));
        wait_rx_idle(ringer);
        cycles(100);
      end
      cycles(200);
      doorbell_reads(target);
      cycles(200);
      if (cause == 0)
        for (int n = 0; n < 32; n += 3)
          send(target, bar0_write(target, BAR0_MSIX_TABLE + 16 * n + 12, 0));
      else msix_config(target, 1, 0, 1);
      cycles(400);
      doorbell_reads(target);
      send(target, bar0_write(target, BAR0_DB_STATUS, 32'hFFFF_FFFF));
      wait_all_idle();
      cycles(100);
    end
    min_tx = 8 * 32;
  endtask

  // MSI-X table and PBA reads and writes of every allowed size and byte-enable pattern
  task automatic test_msix_table();
    doorbell_bring_up();
    for (int i = 0; i < 400; i++) begin
      int p = i % 2;
      int n = $urandom_range(31);
      int word = $urandom_range(3);
      int entry = BAR0_MSIX_TABLE + 16 * n;
      case ($urandom_range(3))
        0: send(p, bar0_write(p, entry + 4 * word, $urandom(), 4'($urandom_range(15))));
        1: send(p, bar0_write2(p, entry + 8 * (word % 2), $urandom(), $urandom(),
                               4'($urandom_range(15, 1)), 4'($urandom_range(15, 1))));
        2: send(p, bar0_read(p, entry + 4 * word, 1));
        default: send(p, bar0_read(p, entry + 8 * (word % 2), 2));
      endcase
      if (i % 16 == 0) send(p, bar0_read(p, BAR0_MSIX_PBA + 4 * (i / 16 % 2), 1));
      if (i % 50 == 0) begin
        wait_all_idle();
        cycles(60);
      end
    end
    wait_all_idle();
    cycles(100);

    // Restore the table, then ring every vector once to see the entries in use
    for (int p = 0; p < 2; p++) msix_program(p);
    wait_all_idle();
    cycles(100);
    for (int p = 0; p < 2; p++)
      for (int n = 0; n < 32; n++) send(p, bar0_write(p, BAR0_DB_RING, 32'h1 << n));
    min_tx = 250;
  endtask
endclass
