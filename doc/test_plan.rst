Test plan
=========

Every top-level test runs the same testbench (``dv/tb``) with a different ``+test=``
sequence. The testbench drives both ports as their controllers would, checks every TX
TLP, error request, credit release and register read against the C reference model
(``dv/model``), and fails on any mismatch, any port protocol assertion or its cycle
watchdog. The port monitor also reports a TLP that a port reset cuts off halfway, so the
model counts ``RX_TLP`` exactly across port resets. Tests start from a random two-state state, with the seeds of
``dv/tests/tests.list``. The unit testbenches cover the parser, the egress builder with
the posted queue, the translator with the local completer, and the control registers
with the error unit. The interface specification is the reference for every expected
value.

Testbench files
---------------

The top-level testbench keeps its environment apart from its tests. ``dv/tb/env`` holds the
components, bring-up, resets, watchdog and end-of-test checks (``ipn_env_base.sv``) and the
helpers that program commits, lookup-table windows, doorbells and MSI-X, the audit log and
one-way mode (``ipn_env.sv``). Each feature has a file in ``dv/tb/tests`` with one task
``test_<name>`` per test and the list of ``+test=`` names it owns. The testbench builds the
environment of the feature that owns the name it is given, and a name that no feature owns
fails the test. A new test therefore touches only its feature's file and
``dv/tests/tests.list``.

===========================  =======================================================================
File                         Tests (``+test=`` names)
===========================  =======================================================================
``ipn_tests_posted.sv``      ``posted_basic``, ``mps``, ``bus_master``, ``backpressure``,
                             ``credits``, ``dr7``, ``random``
``ipn_tests_malformed.sv``   ``malformed``, ``poisoned``, ``unsupported``, ``outside_window``,
                             ``policy``, ``secure_range``, ``local_cpl``
``ipn_tests_read.sv``        ``read_basic``, ``read_outstanding``, ``read_mps_shrink``,
                             ``read_bus_master``, ``read_containment``, ``dr9``, ``no_read``
``ipn_tests_completion.sv``  ``read_completer``, ``read_timeout_tie``, ``read_tag_reuse``, ``dr8``,
                             ``dr11``, ``dr12``, ``model_orphan_retire``, ``model_rcb_64``,
                             ``model_tag_reuse_no_quarantine``, ``timeout_tie_last_cpl``,
                             ``reuse_after_timeout``, ``rf19``, ``read_prefix_ur``,
                             ``read_prefix_poisoned``, ``read_prefix_ca``,
                             ``read_prefix_partial``, ``read_prefix_bus_master``,
                             ``read_prefix_timeout``, ``read_prefix_contain``,
                             ``read_prefix_reset``
``ipn_tests_commit.sv``      ``commit_remap``, ``commit_read_remap``, ``commit_mps``,
                             ``commit_dr1``, ``commit_lock``, ``commit_containment``,
                             ``commit_shadow_race``, ``commit_back_to_back``, ``commit_random``,
                             ``model_commit_posted_hold``, ``remap_half_completed``,
                             ``mps_shrink_commit_queued``
``ipn_tests_oneway.sv``      ``oneway_entry_orphan``, ``oneway_reads_outstanding``,
                             ``oneway_withheld``, ``oneway_exit``, ``oneway_dr3``, ``oneway_dr5``,
                             ``oneway_pacer``, ``oneway_overflow``, ``oneway_toggle``,
                             ``oneway_after_overflow``, ``oneway_overflow_drained``,
                             ``model_oneway_weak_drain``, ``oneway_entry_reads_open``,
                             ``scratch_oneway_entry_reset``, ``scratch_oneway_behind_data``,
                             ``scratch_oneway_behind_data_reset``, ``oneway_exit_scratch``,
                             ``oneway_entry_traffic``, ``oneway_entry_mask_stream``
``ipn_tests_lut.sv``         ``lut_segments``, ``lut_sizes``, ``lut_invalid``, ``lut_boundary``,
                             ``lut_remap``, ``lut_traffic``, ``lut_direct``, ``lut_lock``,
                             ``lut_regs``
``ipn_tests_doorbell.sv``    ``bar0``, ``bar0_stamp``, ``doorbell``, ``egress_all``, ``dr6``,
                             ``scratch_race``, ``msix_mask``, ``msix_table``, ``scratch_order``,
                             ``scratch_order_reset``, ``msix_entry_order``,
                             ``msix_entry_reset``, ``scratch_flag_poll``,
                             ``msix_unmask_order``, ``msix_entry_flushed``,
                             ``scratch_oneway_entry``
``ipn_tests_audit.sv``       ``overflow``, ``containment``, ``dr10``, ``audit_pop``,
                             ``audit_errors``, ``contain_causes``, ``audit_timeout_overflow``,
                             ``contain_more_causes``, ``np_overflow``
``ipn_tests_reset.sv``       ``reset_global``, ``reset_host``, ``reset_secure``, ``dr2``,
                             ``read_reset_host``, ``read_reset_secure``, ``commit_reset_port``,
                             ``commit_reset_global``, ``doorbell_reset_host``,
                             ``doorbell_reset_secure``, ``audit_reset_host``,
                             ``audit_reset_secure``, ``audit_reset_global``,
                             ``oneway_reset_global``, ``oneway_reset_host``, ``oneway_reset_secure``,
                             ``reset_discard_sweep``, ``reset_discard_pieces``,
                             ``axil_reset_ready``, ``reset_one_cycle_global``,
                             ``reset_one_cycle_host``, ``reset_one_cycle_secure``,
                             ``reset_one_cycle_commit``, ``reset_one_cycle_random``
``ipn_tests_registers.sv``   ``reg_reset_filed``, ``reg_reset_status_clear``, ``reg_reset_order``,
                             ``reg_reset_scratch``, ``reg_reset_bound``, ``reg_reset_own``,
                             ``reg_reset_scratch_kept``, ``reg_reset_scratch_edge``,
                             ``reg_reset_scratch_order``, ``reg_reset_scratch_random``,
                             ``reg_reset_first_write``, ``reg_reset_write_behind``
``ipn_tests_perf.sv``        ``perf_throughput``, ``perf_latency``, ``perf_throughput_lut``,
                             ``perf_read``
``ipn_tests_tags.sv``        ``tag_reads``, ``tag_local``, ``tag_read_status``, ``tag_alias``
``ipn_tests_ext_tag.sv``     ``ext_tag_toggle``, ``ext_tag_live16``, ``ext_tag_containment``,
                             ``ext_tag_reset_y``
``ipn_tests_stress.sv``      ``mode_reset_random``
===========================  =======================================================================

Top-level tests
---------------

============================  =================================================================
Test                          What it drives
============================  =================================================================
``posted_basic``              Posted writes both ways, every size from 1 DW to 256 bytes and
                              every byte-enable pattern, 3-DW and 4-DW headers on both sides,
                              window sizes 1 MB and 64 GB, window smaller than its BAR
``mps``                       Egress MPS 128 and 256, MPS changed under traffic and while
                              commits change window targets
``malformed``                 Every malformed case of the specification, each followed by legal
                              traffic
``poisoned``                  Poisoned writes by EP and by the sideband, poisoned non-posted
                              requests with data
``unsupported``               IO, configuration, MRdLk, AtomicOps, messages, Vendor Defined
                              Type 1, AT not zero
``outside_window``            Beyond the window inside BAR2, BAR4, no BAR hit, window disabled
``policy``                    Window policy refusing each class
``secure_range``              Secure ranges with and without the lock, commit refusals under the
                              lock
``bus_master``                Bus Master Enable cleared with writes queued toward the port, and
                              new writes while it is clear (R5)
``local_cpl``                 UR and CA completions, Byte Count and Lower Address for every
                              length and byte enable
``bar0``                      BAR0 reads and writes of every size, legal and not
``backpressure``              Random TX ready on both ports
``credits``                   Partner credits withheld and restored per class
``reset_global``              Global reset in mid-traffic, then an access in the first cycle
                              after it
``reset_host``,               One port reset in mid-traffic, then traffic through it in the first
``reset_secure``              cycle after it
``dr2``                       Port reset with full queues, then a full credit burst (DR2)
``reset_one_cycle_host``,     Six one-cycle resets of the port in mid-traffic, with writes and
``reset_one_cycle_secure``,   reads both ways and a commit running, some with posted credits
``reset_one_cycle_global``    withheld or TX ready at 30% (the global reset for ``_global``). A
                              BAR0 read and a window write on each port and an AXI read of
                              ``COMMIT_STATUS`` start in the first cycle after the reset. Every
                              assertion stays on, and the commit must finish, or after the
                              global reset ``COMMIT_STATUS`` must read 0
``reset_one_cycle_commit``    One commit (live epoch 1), no traffic, then a one-cycle global
                              reset. ``COMMIT_STATUS`` reads 0 in the first cycle after it and
                              20 cycles later. Once the windows are committed again it reads
                              0x00010004, and writes and reads pass
``reset_one_cycle_random``    ``host_rst_n``, ``secure_rst_n`` and ``rst_n`` each go low at
                              random times for one cycle (the first time and about half of the
                              rest) or for 2 to 4 cycles, so they also overlap, under window
                              writes and reads, BAR0 scratchpad, ``DB_MASK`` and MSI-X table
                              writes and scratchpad reads from both ports, partner credit stalls
                              and TX ready at 10 to 60%. The management port keeps reading
                              registers and clearing counters through the resets and commits the
                              windows again after each global reset. The model checks every
                              output. The test itself checks that every AXI access taken was
                              answered within 16 cycles unless a global reset came first, that
                              each input had a one-cycle reset, and that after the last reset a
                              scratchpad written by each port reads back from both and a window
                              write from each port leaves the other
``axil_reset_ready``          A write and a read of ``CPL_TIMEOUT`` offered in every cycle of
                              a global reset of 2 to 5 cycles. ``awready``, ``wready`` and
                              ``arready`` must be low in every reset cycle, and both transfers
                              are taken in the first cycle after it. The read returns the reset
                              value (10000), the write is answered OKAY, and a later read
                              returns the value written. In every test the management checker
                              asserts that no transfer is taken while ``rst_n`` is low, and the
                              monitor tells the model of a read before a write taken in the same
                              cycle, because the read returns the old value
``dr7``                       Worst-case mixes of 256-byte and one-DW writes at full credits
                              (DR7)
``overflow``                  A partner that overruns its posted credits, containment, then a
                              BAR0 read on the other port that must complete (R3). At the end
                              every credit of the overflow must have come back
``containment``               Containment entered by a malformed TLP, requests refused, then left
``commit_remap``              Window targets changed by commits under posted traffic
``random``                    Everything above at once
``perf_throughput``           256-byte writes both ways at link pace, 20,000 TLPs
``perf_throughput_lut``       ``perf_throughput`` through the lookup-table windows of both
                              ports, every segment valid with a target below 4 GB
``perf_latency``              Single writes with the egress idle
============================  =================================================================

Reset discards
~~~~~~~~~~~~~~

A reset of port Y discards every posted TLP through Y whose start beat has been received and
whose first beat has not left the egress port, and Y's ``RESET_DISCARD`` counts the forwarded
writes and rings among them. The model checks that counter only as a range near reset edges,
so the ``reset_discard`` tests count the writes at S's TX themselves and check the exact
figure. A write has started when its start beat was taken before the reset, or when it was on
offer in the last cycle before the reset or in the reset's first cycle, where the port checker
still allows valid. A
write that rule 6 drops because S was already in reset when it was decided counts in H's
``DROP_POSTED`` instead.

After each reset, S's ``RESET_DISCARD`` must have risen by the writes less those started and
those dropped, H's ``FWD_POSTED`` and ``DROP_POSTED`` must add up to the writes, no write may
start on S after the reset, and DW0 bits 7:0 of the discard records of port S (reason 15,
posted) must add up to the rise. Each reset prints a ``DISCARD`` line with these figures.

========================  ================================================================
Test                      What it drives
========================  ================================================================
``reset_discard_sweep``   S reads 12 times 256 bytes from H, whose partner answers each
                          piece in one completion 20 cycles after it, so S's TX carries
                          completions back to back. When the first of them starts, H sends
                          six 64-byte writes toward S, and S is reset for 2 cycles k cycles
                          after the last write's end beat on H, for k from 0 to 23
                          (``+k=N`` runs one value). S's MPS is 256 and its TX ready stays
                          high
``reset_discard_pieces``  Four 256-byte writes from H leave S in two pieces each (MPS 128).
                          S's TX ready is held low until all four are decided and is then
                          high in 40% of the cycles. S is reset in the cycle after the first
                          piece of write j has left, for j from 0 to 3, so write j must not
                          count and every write after it must
========================  ================================================================

Read path tests
---------------

Behind each port the testbench has a memory model that answers the MRd pieces the bridge
issues on that port, and a reader that sends MRds through the port's direct window. The
memory returns a fixed function of the address and port, so a wrong address shows up as
wrong data. It can split its completions at every 64-byte boundary, at random 64-byte
boundaries, at 128-byte boundaries or only at its own MPS, delay them, interleave the
completions of different tags, poison them, answer UR or CA, never answer, answer after the
timeout, answer twice, answer with an unknown tag or another requester ID, send one DW
more than the piece asked for, and send a copy of a piece's first completion with T9 or T8
set ahead of it. The reference model decides what the bridge must do with
each completion and checks every piece, every returned completion, every error request and
every counter. A test fails when a read never gets its outcome.

The readers use their own requester IDs (0xA100 on port H and 0xB208 on port S). Read n of
a reader has the ten-bit tag ``{n[1:0], n[9:2]}``, so every Tag[9:8] class comes in turn and
four reads in a row share their low byte. The readers keep at most 256 reads open, so their
tags are unique, and the port monitor fails any completion to a reader whose ten bits are
not the tag of one of its open reads. Every other request draws a random ten-bit tag.
``+tx_ready=N`` makes both TX streams ready
in N percent of the cycles. ``+read_unit=0`` tells the model that the design has no read
unit although ``READ_PATH_EN`` is 1, which is only useful to run the tests against a design
from before the read path was built.

=================================  =========================================================
Test                               What it drives
=================================  =========================================================
``read_basic``                     Reads both ways at once, 1 DW to 4 KB with every
                                   byte-enable pattern, MRRS 128 to 4096 on the egress side,
                                   MPS 128 and 256 on the requester side, every split mode,
                                   posted writes in between, TX backpressure
``read_outstanding``               Memories that hold every answer until 160 reads per
                                   direction are queued. Fails unless the bridge holds
                                   exactly 128 pieces live on each port
``read_completer``                 One misbehaviour per phase (poison, UR and CA, no answer,
                                   late answer, duplicate, unknown tag or requester ID, one
                                   DW too many), then all at once. Timeout 50 us at 10
                                   cycles per microsecond
``read_timeout_tie``               Single-completion pieces answered 30 to 70 cycles after
                                   issue with a 50-cycle timeout, so some completions fall in
                                   the cycle the timeout fires. For a completion inside the
                                   timeout window the model accepts either outcome, but
                                   exactly one, with the reports, counters and returned data
                                   that belong to it
``read_tag_reuse``                 Every fourth piece answered after its timeout while new
                                   reads are issued through the quarantine period
``read_mps_shrink``                The requester's MPS falls from 256 to 128 and back while
                                   4 KB reads are returned on a slow TX stream
``read_reset_host``,               Port reset with reads outstanding both ways in
``read_reset_secure``              mid-traffic, then a read and a BAR0 read in the first
                                   cycle after it
``read_containment``               Containment entered with reads live and completions still
                                   to come, then left, then reads again
``read_bus_master``                Reads waiting for the partner's non-posted credits when
                                   the egress port's Bus Master Enable is cleared: issued
                                   pieces complete, the rest of each read ends with CA, and
                                   reads work again once the enable is set
``dr8``                            Back-to-back one-beat completions at unaligned addresses
                                   at full rate, both ways (DR8)
``dr9``                            One-DW reads answered at once at full rate, one completion
                                   in and one out per cycle in both trackers (DR9)
``dr11``                           Memories that split at 64 bytes with gaps, every returned
                                   completion ends at 128 bytes or the end (DR11)
``dr12``                           16-piece reads answered UR on their first piece: exactly
                                   one UR each, no unexpected completion, no stall (DR12)
``timeout_tie_last_cpl``           The test plays the completer. Pieces of 128 bytes
                                   answered in two completions, the second swept in single
                                   cycles from 80 to 124 cycles after issue with a timeout
                                   of 98 to 100 cycles (50 us at 2 cycles per microsecond).
                                   Each read's outcome must be one the model allows, a read
                                   whose last completion met the expiry in its cycle must
                                   end with its data, and the test fails unless
                                   ``timeout_tie_last_cpl`` counted one
``reuse_after_timeout``            A piece of 8 bytes at offset 8 times out. One-DW reads
                                   follow until a piece takes its tag again, with Extended
                                   Tag Field Enable clear so that only 32 tags are in
                                   turn (which free tag a piece takes is not specified),
                                   then a stale
                                   completion of the old piece arrives ahead of the new
                                   piece's own. The stale one must be unexpected and the new
                                   one taken, and the test fails unless
                                   ``reuse_after_timeout_stale_cpl`` and
                                   ``reuse_after_timeout_first_cpl`` both counted
``rf19``                           Containment with a read open and its piece near its
                                   50-cycle timeout: a read outside the window enters
                                   containment (mask bit 20), a completion one DW longer
                                   than its Length fails its commit, and the exit is
                                   written, swept in single cycles against each other and
                                   against the timeout (125 trials). Each read must get one
                                   completion. The model allows a timeout that may have come
                                   before containment landed, so in a trial that
                                   ``deferred_flush_expiry`` counted the test itself
                                   requires that ``CPL_TIMEOUT`` of the completer port did
                                   not grow. The test fails unless the point counted once
                                   (RF19)
``model_orphan_retire``            The case of that name: write then two-piece read, a commit,
                                   UR on the first piece and data on the second
``model_rcb_64``                   The case of that name: 128 bytes answered as two 64-byte
                                   completions, the second late
``model_tag_reuse_no_quarantine``  The case of that name: 192 bytes at offset 64, the first
                                   piece answered after its timeout, then a new read at the
                                   same offset that must get its own data
``model_commit_posted_hold``       The case of that name: a commit whose drain waits for a
                                   read whose completions sit behind the completer's own
                                   posted write. No timeout and no CA may happen (DR1)
``model_oneway_weak_drain``        The case of that name: entry into one-way mode (host
                                   sending) while a host read's data has arrived but host TX
                                   is not ready. The commit must finish only after the data
                                   has left, and the read must end with its data
``perf_read``                      512-byte reads both ways with 128 open per direction,
                                   memories answering after 40 cycles. Reports the returned
                                   payload rate per direction
``no_read``                        Posted-only build (``READ_PATH_EN`` 0): forwarded reads
                                   get UR, unsolicited completions are unexpected. Runs with
                                   ``dv/tb/tb_no_read.f``, as does ``top_no_read_random_1``
=================================  =========================================================

The builds without an optional unit cannot be selected per test by a plusarg, because the
options are parameters. Their tests use the file lists ``dv/tb/tb_no_read.f``,
``dv/tb/tb_no_lut.f`` and ``dv/tb/tb_no_doorbell.f``, which define ``IPN_TB_READ_PATH_EN``,
``IPN_TB_LUT_WINDOW_EN`` or ``IPN_TB_DOORBELL_EN`` to 0 ahead of the usual list, and tell
the model with ``+lut=0`` or ``+doorbell=0``. ``top_no_lut_*`` and ``top_no_doorbell_*``
run the random mix and the BAR0 test on those builds.

Ended reads
~~~~~~~~~~~

When a read ends early, the requester gets the data that had arrived in order when it ended,
then one completion without data for the rest. Data that comes in after the end for a piece
of the read belongs to an orphan and is dropped without a count, record or error request. The
reference model refuses such data in every test (see Reads that end early in Reference model
and scoreboard), except after a fall of Bus Master Enable, which the specification does not
bound. The ``read_prefix`` tests also check the completions on port H themselves, and the
model's self-test (``dv/model/test_model_read.c``) plants late data, a late status and a late
timeout of an orphan.

Each test plays S's completer. H reads one DW (A, tag 00Bh) and, in the next cycle, B (tag
00Fh), which S's MRRS of 128 bytes cuts into 128-byte pieces. H's MPS is 256. B then ends
while a piece ahead of the end still waits for its data. That data comes 100 cycles later and
A's 100 cycles after that, so B's outcome is held behind A until the late data is in. The
test fails unless A's outcome comes first, B's data adds up to the bytes that had arrived in
order at the end, and B gets exactly one completion without data, last, with the status of
the end, the byte count still to come and the lower address of the first byte not returned.
In the first five tests below the late data is an orphan's, so S must also show no
unexpected completion, no error request and no audit record.

==========================  =================================================  =================
Test                        How B ends                                         B's outcome
==========================  =================================================  =================
``read_prefix_ur``          UR for the second piece at once, the first         UR, byte count
                            piece's data 100 cycles later                      256
``read_prefix_poisoned``    As ``read_prefix_ur`` with the late data           UR, byte count
                            poisoned. S's ``POISONED`` must not change         256
``read_prefix_ca``          As ``read_prefix_ur`` with CA                      CA, byte count
                                                                               256
``read_prefix_partial``     B of 384 bytes. The first piece is answered, the   128 bytes, then
                            third gets UR, the second comes 100 cycles later   UR, byte count
                                                                               256
``read_prefix_bus_master``  S's partner gives two non-posted credits, so B's   CA, byte count
                            second piece waits on offer when S's Bus Master    256
                            Enable is cleared
``read_prefix_timeout``     A and B's first piece are answered at once, the    128 bytes, then
                            second piece times out (50 us at 2 cycles per      CA, byte count
                            microsecond) and its completion comes 100 cycles   128
                            later. H's TX is held not ready until then
``read_prefix_contain``     Containment by a malformed write from H. A ends    CA, byte count
                            with CA as well, and the late completions are      256
                            unexpected
``read_prefix_reset``       S is reset for 2 cycles, otherwise as              CA, byte count
                            ``read_prefix_contain``                            256
==========================  =================================================  =================

A timeout is checked on the oldest piece that still waits for data, so a later piece cannot
time out while an earlier one waits. ``read_prefix_timeout`` therefore sends its late data
for the piece that timed out, and that completion is unexpected.

Proxy tags
~~~~~~~~~~

The port monitor reports each port's Extended Tag Field Enable and TX ready to the reference
model, which checks the tag class and the live-piece cap of every read piece that leaves
(see Live pieces and tag classes in Reference model and scoreboard). The model knows when
containment, a reset or a timeout may have retired a piece, so its count is exact around
containment as well. It prints an ``IPN_MODEL: tags`` line per port at the end of each test,
with the pieces it checked, those sure to be in the class of 0 to 31, those whose window held
both classes, the peak count of pieces known to be live, and the pieces that left with exactly
15 or 127 known live. The model's self-test (``dv/model/test_model_tags.c``) drives the same
count directly: the class window after the enable falls with TX ready high and low, a
completion whose start beat came before a piece but was reported after it, the cap of each
class, and the cap reached exactly after containment and after a reset of Y with the enable
clear and set.

The protocol checker of each port allows ``s_*_rx_ready`` low outside reset only while a
commit that makes that port the one-way sender is pending. A watcher on the management port
(``dv/tb/ipn_tb_entry_watch.sv``) follows the shadow and live ``MODE`` through the AXI writes and
marks the port a taken ``COMMIT`` write makes the sender. The mark ends in the first cycle with
``irq`` high when ``IRQ_ENABLE`` was exactly 1 and ``irq`` low at the ``COMMIT`` write, so ready
must be high again in the flip cycle. Otherwise it ends at the ``COMMIT_STATUS`` read that shows
the commit done, or at the next ``COMMIT`` write that is taken.

Each port of the testbench also has a tag checker (``dv/tb/ipn_tb_tag_checker.sv``), which
runs in every top-level test as a second check that needs nothing but the ports. It checks
every read piece the bridge sends on its port. T9 and T8 must be zero, and once the port's
enable has been clear for 32 cycles with TX ready high, the tag must be 31 or less. The
checker also counts the pieces that are surely still live and fails a piece that leaves while
that count is already at the cap, which is 16 after such a settle and 128 otherwise.

A piece is counted from its start beat on TX until we see something that may have ended it:

* the start beat of a completion on the port with the piece's tag that has a status other
  than SC, or whose data reaches the byte count it carries;
* the earliest cycle its timeout can fire. The timer may have started up to 64 cycles before
  the oldest of the last 32 ready cycles before the start beat, and the period is
  (``CPL_TIMEOUT`` - 1) times ``TICK_DIV`` cycles, taking the smallest values written since
  the global reset;
* a reset of the port or a global reset;
* an error request offered on either port whose type may enter containment, that is
  Receiver Overflow or a type whose bit ``CONTAIN_MASK`` has held since the global reset
  (the reset value included). The count is then emptied in every cycle from the request until
  64 cycles and 32 ready cycles have passed, and a violation seen in the 64 cycles before the
  request is dropped. Other error requests leave the count alone.

Taking a piece as ended too early only makes the check weaker, so the count never exceeds
the pieces the tracker holds live. This rests on two bounds that we read from the
specification: a piece that the egress has taken leaves within 32 ready cycles, and
containment lands within 64 cycles of one of its error requests being offered. A containing
error whose request is never offered (a full error queue, or one discarded by a reset of its
port) is not seen by the checker, and there only the model's count holds.

At the end of each test the checker prints a ``TAGS`` line per port with the pieces it
checked, those checked with the enable settled clear, the tags above 31, the pieces that left
with exactly 15 or 127 counted live, and the peak count. These are kept in ``ipn_tb_tag_pkg``,
and a test that relies on one of them fails when it is zero.

=========================  ================================================================
Test                       What it drives
=========================  ================================================================
``ext_tag_toggle``         Six rounds, Y alternating between the ports. Y's memory holds 48
                           one-piece reads with the enable set, so at least 16 live pieces
                           carry tags above 31, which the test requires. Y's partner then
                           withholds its non-posted credits, 24 more reads queue so that a
                           piece waits on offer, and the enable falls. The memory answers,
                           the credits come back, and three more rises and falls follow under
                           random reads from both ports, with the credits withheld around
                           each fall. The test fails unless pieces left Y with the enable
                           settled clear, and no read may fail
``ext_tag_live16``         The test plays the completer. With the enable clear, 24 one-piece
                           reads: exactly 16 pieces must leave, with distinct tags of 0 to 31,
                           and nothing more for 600 cycles. One answer must let exactly one
                           more piece out, and the rest are then answered one at a time. Next,
                           40 pieces go live with the enable set, the enable falls and 10
                           more reads wait. The pieces are answered one by one, 150 cycles
                           apart, and after answer k there must be k - 24 new pieces from the
                           25th answer on and none before. The oldest piece is the one
                           answered each time, because a piece whose data waits behind older
                           reads to return to X may stay live. Every read must end with its
                           data, and the test fails unless the checker saw a piece leave at
                           15 live
``ext_tag_containment``,   The test plays the completer, with a timeout of 100 us at 100
``ext_tag_reset_y``        cycles per microsecond. For each port and class, every piece the
                           class allows goes live (16 with the enable clear, 128 with it set)
                           with 8 or 4 reads queued behind them. Then containment by a
                           malformed write from Y, left as soon as ``CONTAIN_STATUS`` shows
                           it, or a reset of Y for 20 cycles. New reads are sent at once (16,
                           or 124 so that the reader keeps at most 256 open) and must all
                           issue while none is answered. New piece k must leave within
                           400 + 8k cycles of the flush (1,392 for the last of 124), on no tag
                           of a flushed piece and, with the enable clear, on a tag below 32.
                           A bridge short of free tags would wait for the quarantine instead,
                           which is 9,900 cycles. Every old read must end with CA and every
                           new one with its data, and each round waits one timeout period
                           before the next. With the enable clear the new pieces fill the
                           class again, so the model checks the 16-piece cap both before
                           and right after the flush. With it set, 128 are live when the
                           flush comes and 124 after it
=========================  ================================================================

Read path unit tests
~~~~~~~~~~~~~~~~~~~~

The unit testbench of ``dv/unit/read_path`` drives one direction of the read path
(``ipn_read_path``) with a C stimulus that plays the requester on X and the completer on
Y, and checks every output cycle by cycle against its own C model. Each ``read_path_*``
test picks a traffic profile with ``+test=``. Only the profiles below are described here so
far. The first aims at a single cycle of the completion intake.

=====================  ==============================================================
Test                   What it drives
=====================  ==============================================================
``read_path_stale``    Half of the pieces that come back as two or more completions
                       are led by a malformed copy of their first completion, started
                       on an idle link with no record pending. The second completion
                       follows right behind it, and the lead's record comes two cycles
                       after its end beat. The second completion then reaches stage 2
                       in the cycle its lead fails, and is inserted at the head of the
                       context list although it counted on the lead's bytes. The model
                       drops the lead with its record, so it expects the second
                       completion to fail on its byte count and be reported as
                       unexpected, and the good completions that follow to complete
                       the piece. The testbench counts these insertions through the
                       tracker checker, and the test fails if there were none
``read_path_ext_tag``  Y's Extended Tag Field Enable drops 40 times, for 1 to 8 cycles
                       or for 50 to 1500, over traffic with completions up to 300
                       cycles late, timeouts, containment, both port resets and Bus
                       Master Enable drops. The model checks that every piece offered
                       or issued a cycle after the enable was clear has a tag below 32,
                       that no piece is issued with 16 pieces live then (128 with the
                       enable set), that a piece held at an enable drop may be
                       withdrawn, and that a short tag follows an issue under the
                       enable only when no long tag was certainly free at it. It fails
                       unless short and long tags were issued, both came back from
                       quarantine, an offer was withdrawn and reads waited for the
                       short cap
=====================  ==============================================================

The splitter unit tests ``unit_splitter_ext_tag_*`` drop the enable in short and long
windows, and also while a piece with a long tag waits at the arbiter. Their tracker
stand-in keeps one tag FIFO per class and shows a long tag only under the registered
enable. The test checks in every cycle that a held piece is withdrawn exactly when the
enable is clear and its tag is long or 16 pieces are live, and that the read is offered
again at the same position with a short tag.

Ten-bit tag tests
-----------------

The bridge is a 10-bit tag completer on each port, so every completion it sends carries T9
(DW0 bit 23), T8 (DW0 bit 19) and Tag[7:0] of its request. The model builds each expected
completion with all ten bits and compares whole headers, so a completion with tag 0A5h where
2A5h is due fails. The bridge's own requests have T9 and T8 clear, and it issues 8-bit tags,
so a completion it receives with T9 or T8 set is unexpected whatever its low byte. The
monitor keeps the headers of the completions and error requests that the model took, and
each test fails when a count it needs below is zero for either port or any class.

=====================  ==================================================================
Test                   What it drives
=====================  ==================================================================
``tag_reads``          Reads of 1 to 160 DWs and of 4 KB from both sides, first through
                       the direct windows and then through the lookup-table windows, with
                       reader tags of every class. MRRS is 128 bytes, so reads go out in
                       several pieces, the memories answer in 64-byte completions, and the
                       requester's MPS is 128 bytes on H and 256 on S. For each window and
                       port every class needs returned data and a read that came back in
                       two or more completions, and the pieces must be at least twice the
                       reads
``tag_local``          Requests of every class from both sides that the local completer
                       answers: UR beyond the window, on BAR4 without a lookup-table
                       window, for IO, configuration, MRdLk (CplLk), CAS and AT set, CA of
                       a window policy without non-posted traffic and of containment, UR
                       toward a port without Bus Master Enable, and BAR0 reads of one and
                       two DWs. Each class needs UR, CA, CplLk and BAR0 data on both ports
``tag_read_status``    Reads of every class both ways toward memories that answer UR (15
                       percent), CA (15 percent) or never (12 percent) with a 50 us timeout.
                       Each class needs the completer's UR and CA passed on and the
                       bridge's CA after a timeout, told apart by the Completer Abort
                       error request that carries the CA's header
``tag_alias``          The test plays the completer for 12 reads of 128 bytes. Ahead of
                       each of the piece's two completions it sends a copy with Tag[9:8]
                       01b, 10b or 11b and inverted data that fits the piece in every other
                       field. Then the memories copy the first completion of half the
                       pieces of 120 random reads. Each copy must be reported as Unexpected
                       Completion, ``UNEXPECTED_CPL`` of each port must equal the copies it
                       received, the log must hold one record with reason 13 and T9 or T8
                       set per copy in each class, and every read must end with its own data
=====================  ==================================================================

Tag bits at each completion header
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every completion header comes from one function, ``ipn_cpl_header``, called in three
places. To show that the tests see T9 and T8 at each call, we planted one fault at a time
in the tag passed at that call and ran the tests that should catch it. This was run once
by hand, each fault on its own copy of ``rtl/`` under ``build/plant/``, never in ``rtl/``
itself. The copy holds ``rtl/`` and links to the rest of the repository, one line of the
copy is changed, and the tests run in the copy with, for example::

    make -C build/plant/return test JOBS=1 TEST_ARGS="--only top_tag_reads_1 builder_random_1"

Every test named below failed on its own check of the header, and passed on ``rtl/``.

======================  =============================================  ===================================
Call site               Planted fault                                  Tests that fail
======================  =============================================  ===================================
Returned completion     T9 forced to 0 (``{1'b0, return_tag[8:0]}``)   ``top_tag_reads_1``,
(``ipn_tx_header``)                                                    ``builder_random_1``
Returned completion     T8 forced to 0                                 ``top_tag_reads_1``,
                                                                       ``builder_random_1``
Local completion        T8 forced to 0 (``cpl_tag``)                   ``top_tag_local_1``,
(``ipn_tx_arbiter``)                                                   ``builder_random_1``
Local completion        T9 forced to 0                                 ``top_tag_local_1``,
                                                                       ``builder_random_1``
CA of the bridge        T9 forced to 0 (``offer_tag_reg``)             ``top_tag_read_status_1``,
(``ipn_cpl_return``)                                                   ``read_path_timeout_1``
CA of the bridge        T8 forced to 0                                 ``top_tag_read_status_1``,
                                                                       ``read_path_timeout_1``
======================  =============================================  ===================================

The builder bench matches a local completion against the local model first, so a local
completion with a wrong tag bit is reported as a returned completion that differs from the
model. ``read_path_status_1`` passed with the CA fault in place, because its memories
answer with the completer's status and the bridge sends no CA of its own there.

Lookup-table window tests
-------------------------

These tests open the lookup-table window on BAR4 of both ports and program the segment
tables over AXI. BAR4 is placed at twice the window size, so the upper half of the BAR is
beyond the window. Segment targets are random 32-bit and 64-bit addresses with junk in
the bits below the segment size and in bits 12:1 of the low word, which the bridge must
ignore. The model translates every BAR4 request through the live segment table of the
epoch it was decided under, so a wrong index, target or epoch shows up as a wrong TX
address or as wrong read data from the memory model.

No TLP can cross a segment. Segments are at least 8 KB and aligned to their size, and a
TLP that crosses a 4 KB boundary is malformed, so the tests place requests at the last
bytes of one segment and the first bytes of the next instead of across them.

=====================  ==================================================================
Test                   What it drives
=====================  ==================================================================
``lut_segments``       Every segment of both 1 MB windows written and read through, in
                       index order, then with new targets in random order
``lut_sizes``          Window sizes 20 and 36 on each side: the first and last DW of the
                       window, 256-byte writes and a 4 KB read at both ends, requests
                       beyond the window inside BAR4, random segments
``lut_invalid``        Half the segments invalid, then every valid bit flipped in the
                       shadow (traffic keeps the live table until the commit), then the
                       window disabled and sizes 19 and 37
``lut_boundary``       The last DW of each segment and the first DW of the next, 256-byte
                       writes and 4 KB reads ending or starting at a segment boundary,
                       and a valid segment followed by an invalid one
``lut_remap``          Segments retargeted and their valid bits flipped by commits under
                       posted writes and reads from both ports, with direct window writes
                       in between
``lut_traffic``        Posted writes and reads of 1 DW to 4 KB through valid segments
                       both ways, MRRS 128 to 4096, MPS 128 and 256, every completion
                       split mode and TX backpressure. No read may fail
``lut_direct``         Direct and lookup-table windows used at once from both ports, and
                       commits that move both windows of a side, with segments pointing
                       into the direct window's target range
``lut_lock``           A live segment on a secure range (writes forwarded, reads CA, then
                       writes dropped once the lock is set). Under the lock, commits refused
                       by exactly one segment meeting the range by one page at either end
                       and by a 512 MB segment around the range, and accepted when that
                       segment is invalid or on port S, or its window is disabled, has size
                       37 or allows neither class
``lut_regs``           Segment words read zero from reset and after a global reset, and a
                       window opened over them refuses every request, although the tables
                       held valid segments before the reset. Words written on their own
                       keep the other word, ignored bits read zero, live ``LWIN_CTRL``, and
                       SLVERR for segment and ``LWIN_CTRL`` writes while a commit waits for
                       a read through the window
=====================  ==================================================================

Commit tests
------------

A commit holds the non-posted requests that hit an affected window's BAR, waits for the reads
through those windows to drain, and flips. The testbench enables only the commit-done
interrupt and clears it before each commit, so the model sees the flip on ``irq`` in the
cycle after it happens. The model then checks that no read decided before the commit
through an affected window still waits for data, that the flip comes within 2,000 cycles
of the last such read draining, that a request received after the hold has taken effect
is decided under the new set, and that a shadow or ``COMMIT`` write is refused exactly
while the commit runs. Held requests may be decided after later TLPs of their port, so
their error requests and completions may follow those of later TLPs. Everything else is
checked as strictly as outside a commit.

The model takes the hold to be in force 160 cycles after the ``COMMIT`` write and every
held request to be decided within 400 cycles of the flip. The specification gives no
number for either.

============================  ==============================================================
Test                          What it drives
============================  ==============================================================
``commit_read_remap``         A window remapped while 2 KB reads through it are half
                              complete. The remaining pieces and completions follow the old
                              translation back to the original requester, and reads sent
                              during the commit wait and go to the new target
``commit_mps``                Egress MPS falls from 256 to 128 bytes and rises again during
                              commits, with 256-byte writes queued behind a TX stream ready
                              35 percent of the time, so writes are split on both sides of
                              the change
``commit_dr1``                A commit touching both direct windows with reads outstanding
                              both ways while one partner withholds posted credits, so the
                              other partner's completions wait behind its own posted writes.
                              No read may fail (DR1)
``commit_lock``               Commits refused by the lock (host window onto a secure range,
                              secure range changed) under reads and writes, each followed by
                              an accepted commit
``commit_containment``        A commit while contained, and containment entered while a
                              commit waits for reads, which then end with CA
``commit_reset_port``         Reset of the completer's port and of the requester's port
                              while a commit waits for reads, then traffic in the first
                              cycle after the reset
``commit_reset_global``       Global reset while a commit waits for reads, then register and
                              TLP accesses in the first cycle after it
``commit_shadow_race``        Shadow and ``COMMIT`` writes back to back across the flip.
                              Each must be refused while the commit runs and taken from the
                              first cycle after it
``commit_back_to_back``       A second commit written in the first cycle the first one
                              allows, with reads and writes through the window both change
``commit_random``             Random commits under reads and writes both ways: moves,
                              resizes, policy changes, enables and disables, 40 per run.
                              With ``+oneway=1`` (``top_commit_random_oneway_1``, 60 commits)
                              a quarter of the commits also enter, leave or turn one-way
                              mode, and each port sends a BAR0 register write every 20 to 50
                              TLPs, half of them read back. Each commit must go live within
                              2,000 cycles of its last affected read draining
``remap_half_completed``      The test plays the completer. A 2 KB read in one piece has 128
                              bytes back when its window is remapped. The flip must wait for
                              the rest, which follows the old translation, a read after the
                              flip goes to the new target, and each round fails unless
                              ``remap_half_completed`` counted
``mps_shrink_commit_queued``  A commit waits for a held read through the window it changes
                              while twelve 256-byte writes wait toward the egress port
                              behind a TX stream that is not ready. The egress MPS falls to
                              128 bytes, then the stream and the read are let go. The model
                              checks each piece against the MPS it started under, and each
                              round fails unless ``mps_shrink_commit_queued`` counted
``perf_reconfig``             ``commit_random`` with 500 commits (reconfiguration target).
                              Prints the worst number of cycles from the last affected read
                              draining to the flip, and fails when a commit is later than
                              2,000 cycles or a TLP is lost, duplicated or misrouted
``perf_reconfig_oneway``      The same with ``+oneway=1``: 500 commits, about a quarter of
                              them one-way entries, exits or turns, with register writes in
                              the traffic (``make perf-reconfig-oneway``)
============================  ==============================================================

Doorbell, MSI-X and audit log tests
-----------------------------------

These tests run with ``+doorbell_model=1``, which tells the model that the doorbell,
scratchpad and MSI-X unit is built. Each port's MSI-X table is programmed with its own
addresses (32-bit for even vectors, above 64 GB for odd ones), so an MSI-X write cannot be
taken for forwarded data. The model checks every doorbell, scratchpad, table and PBA value a
BAR0 read returns, every MSI-X write (entry, conditions, and that it leaves after the data
its ring followed) and that no owed vector is left unsent. The audit tests pop every record
they read and hand it to the model, which predicts the records (see the model's README). A
record must be the next one the model expects of its source, every field compared, and once
the tests read ``LOG_STATUS`` as empty every record surely written must have been popped or
counted as dropped. The stamp of each record must lie between ``TIME_US`` as read before the
log was last found empty and ``TIME_US`` as read after the record.

=============================  ==================================================================
Test                           What it drives
=============================  ==================================================================
``doorbell``                   Every doorbell bit rung from each side with no, odd and nibble
                               masks, data writes between the rings, unmasks with status set,
                               partial and full status clears. Then a ring against a status
                               clear or an unmask of its bit, swept over 24 cycles of skew
``dr6``                        One side writes data toward a partner that withholds its posted
                               credits, then a scratchpad flag and a ring. The other side polls
                               the flag while the data is held and after the MSI-X. A read that
                               returns the flag must leave after the data (DR6)
``scratch_race``               Both sides write one scratchpad in the same cycle with every
                               byte-enable mix, one-DW and two-DW, then both read it
``msix_mask``                  Vectors masked, Function Mask set, MSI-X Enable cleared or Bus
                               Master Enable cleared while every vector is rung three times. The
                               PBA shows them owed, and each is sent once when enabled again
``msix_table``                 Random table reads and writes of one and two DWs with every
                               byte-enable pattern, PBA reads of both DWs, then every vector rung
``doorbell_reset_host``,       Port reset in mid-traffic with rings queued, status set and
``doorbell_reset_secure``      vectors owed under Function Mask, a BAR0 read and a ring in the
                               first cycle after it, then the table programmed and rung again
``dr10``                       Both ports send malformed one-DW writes every cycle, 600 in all.
                               The log keeps the first 256 in order per port, each as the model
                               has it, drops exactly 344 and the bridge carries traffic
                               afterwards (DR10)
``audit_pop``                  Pops of an empty log, one record after them, then the log read and
                               popped while both ports fill it. Every record is read once, in
                               order per port, and popped plus dropped equals the records sent
``audit_errors``               One TLP of each rejected kind from each port into an empty log:
                               malformed, poisoned (EP, sideband, AtomicOp), IO, configuration,
                               message, Vendor Defined Type 1 (no record), AT set, BAR0 size,
                               beyond the window, unexpected completion, destination without
                               Bus Master Enable. Then containment entered by a malformed TLP
                               (its record and the entry record) and a read, a write and a BAR0
                               read refused or answered in it
``contain_causes``             Containment entered by Malformed, Unsupported Request, Poisoned
                               and Unexpected Completion from each port with posted writes held
                               and reads live both ways, requests refused in it, one entry
                               record, and left under traffic
``audit_timeout_overflow``     Reads toward a memory that never answers, 4 and then 8 per port
                               with writes between them. Each issued piece writes one timeout
                               record (reason 15, type 14, the piece's port and epoch, its MRd
                               header) in issue order. Then each port overruns its credits while
                               the other withholds its own: one overflow record (reason 12, type
                               17, posted) per overflow in arrival order, as many as ``OVERFLOW``
                               counts, and one containment entry. The port is reset afterwards
                               to restart its credits
``contain_more_causes``        Containment entered by Completion Timeout, Completer Abort (a
                               read through a lookup-table window that refuses non-posted
                               traffic) and Receiver Overflow from each port, after writes and
                               reads both ways. ``CONTAIN_STATUS`` shows the type, new reads get
                               CA, writes are dropped, BAR0 reads are answered, queued writes
                               drain, the model's records are written, and after the exit the type
                               stays while traffic passes again. After an overflow the port is
                               reset to restart its credits
``np_overflow``                A partner that overruns its non-posted credits. First in two-way
                               mode, with both TX streams stalled so that X's reads and BAR0
                               reads keep their credits. Then while a commit enters one-way
                               mode and holds both sides' requests to the windows, held open by
                               reads of Y that X's completer keeps, with both partners sending
                               40 reads. Each request beyond the credits has one overflow record
                               (reason 12, type 17, not posted), as many as ``OVERFLOW`` counts,
                               and no completion, containment is entered, and the model checks
                               which requests overflow, the held requests' decisions under the
                               new set and every release
``audit_reset_host``,          One reset while both ports fill the log and writes are held toward
``audit_reset_secure``,        the port. The other port's records all stay, the reset port's
``audit_reset_global``         lose only those the model allows, the discard records add up to
                               the discards the model counts, and a global reset leaves the log
                               empty
``scratch_order``              The destination's partner keeps its posted credits, and one-DW
                               writes take the last of them. The writer then sends a 64-byte write
                               through its direct window, a write of ``SCRATCH7`` and a read of
                               it. No completion may come while the 64-byte write waits, and
                               once credits return the read must return the new value and leave
                               after the 64-byte write left the destination. Both directions
``scratch_order_reset``        As ``scratch_order`` without the read, then a 4-cycle reset of
                               the writer's port (rounds 1 and 2) or of the destination (rounds
                               3 and 4) 50 cycles after the scratchpad write. The 64-byte write
                               must never leave, and both ports read the old value
``msix_entry_order``           As ``scratch_order`` with the message address and data of one
                               MSI-X table entry, read back with a two-DW and a one-DW read
``msix_entry_reset``           The writer's new entry waits behind the 64-byte write and the
                               other port resets for 4 cycles. The entry takes effect all the
                               same, so it reads back new, and a ring from the other port must
                               then send the MSI-X write with the new entry, never the old one
                               or a mix. The 64-byte write never leaves
``scratch_flag_poll``          48 writes of up to 256 bytes toward a consumer whose partner
                               returns credits at a sixth of the link rate with TX ready at 60%,
                               then a scratchpad flag. The consumer polls the flag every 24
                               cycles through its own BAR0. The first completion that carries the
                               flag must leave after the last data DW left the consumer
``msix_unmask_order``          The writer masks doorbell bit n, the other port rings it, and the
                               writer then masks vector n in its MSI-X table and writes
                               ``DB_MASK`` 0, both behind a 64-byte write that waits for the
                               destination's credits. No MSI-X write may leave while they wait.
                               Once credits return the PBA reads bit n (the read leaving after
                               the 64-byte write), and the vector's unmask sends exactly one
                               MSI-X write, after the unmask. Both directions
``msix_entry_flushed``         The writer programs the address and data of an MSI-X entry 60
                               cycles into a 300-cycle reset of the other port. The writes take
                               effect, so the entry reads back new and a ring from the other port
                               after the reset sends one MSI-X write to the new entry and none
                               to the old one. Both directions
``scratch_oneway_entry``       The sender writes ``SCRATCH0`` = 1 behind a 64-byte write that
                               waits for the receiver's credits, then a commit enters one-way
                               mode. Once a write of the receiver shows up in its
                               ``DROP_POSTED``, the sender writes ``SCRATCH0`` = 2, and 300
                               cycles later the commit must still be busy and the sender's RX
                               ready low, so the second write waits at its controller. Credits
                               then return, and after the flip the sender reads 2, with the
                               completion leaving after the 64-byte write. The second run has
                               S as sender
``egress_all``                 One port's TX stream stalled for 600 cycles while the other port
                               sends writes and reads toward it and rings its doorbells, and the
                               port itself sends BAR0 reads and reads, so that its posted queue,
                               local completer, read pieces, returned completions and MSI-X
                               writes all wait at once. Four rounds, alternating the ports
=============================  ==================================================================

Register writes at a reset
--------------------------

These tests (``ipn_tests_registers.sv``) hold a writer's data behind a 64-byte write that
waits for the other port's posted credits, queue BAR0 register writes of the writer behind
it, and reset a port. The ``_1`` runs have H as the writer and the ``_2`` runs S. The
expected values follow from the BAR0 map's rules for register writes at a reset. Writes that
must come in a given cycle of a reset are sent with their start beat in that cycle, and a
test fails when one comes in another.

=============================  ==================================================================
Test                           What it drives
=============================  ==================================================================
``reg_reset_filed``            MSI-X entry 5's data and ``DB_MASK`` written behind the data, then
                               a 4-cycle reset of the other port. Both read back new, and the
                               64-byte write never leaves (DR27)
``reg_reset_status_clear``     The other port rings bits 0x0FF0 while the writer's mask is all
                               ones, and the writer clears 0x00F0 and then unmasks everything
                               behind the data before the other port resets. ``DB_STATUS`` reads
                               0x0F00 and exactly one MSI-X write goes to each of vectors 8 to 11
                               and none to vectors 4 to 7
``reg_reset_order``            Four writes each to one entry's data word and to ``DB_MASK``
                               behind the data. BAR0 reads sent before the reset and, in a second
                               round, during a 30-cycle reset return the last values
``reg_reset_scratch``          A scratchpad write behind the data is discarded by the other
                               port's reset. Another whose start beat arrives 60 cycles into a
                               300-cycle reset of the other port takes effect, and so does an
                               MSI-X entry write behind it
``reg_reset_bound``            60 register writes behind the data (entry data words twice over
                               and ``DB_MASK``), then the reset. A ring whose start beat comes 73
                               cycles after the reset's first cycle must carry entry 0's last
                               value, and every word reads its last value
``reg_reset_own``              As ``reg_reset_filed`` with the writer's own reset: the entry and
                               mask read their reset values, also 400 cycles later
``reg_reset_scratch_kept``     The writer sets ``SCRATCH6`` and the other port resets for 120
                               cycles. A new value whose start beat comes 10 (then 60) cycles
                               into the reset reads back from the writer and then the other port
``reg_reset_scratch_edge``     A scratchpad write whose start beat comes one cycle before an
                               8-cycle reset or in its first cycle reads back old, one in its
                               second or third cycle new. Then one queued behind the data is
                               discarded and one in the second cycle of the reset is kept
``reg_reset_scratch_order``    ``DB_MASK`` and MSI-X table writes behind the data (an unmask of a
                               rung bit and 40 table writes), then ``SCRATCH6`` twice, a table
                               write and an unmask in and after a 4-cycle reset. The two MSI-X
                               writes carry the new entries and leave in order, every register
                               reads its last value, and the other port's reads of ``SCRATCH6``,
                               every 3 cycles, only move forward and return the last value once
                               the second MSI-X write has started
``reg_reset_scratch_random``   24 rounds of traffic both ways (window writes and reads, BAR0
                               register writes and reads), each with one port reset for 1 to 120
                               cycles, sometimes with data held toward it, while the other port
                               writes ``SCRATCH12`` to ``SCRATCH15`` 1 to 22 cycles into the
                               reset, later, or in its first cycle. After each round both ports
                               read the four pads, which hold the last write that started after
                               the reset's first cycle unless a further reset came. Also run on
                               the posted-only build
``reg_reset_first_write``      The other port's partner keeps its credits while the writer queues
                               64 entries (63 64-byte writes and a ``DB_MASK`` write, or one
                               64-byte write and 63 register writes), then a reset of 1, 4 or
                               120 cycles. A 64-byte write sent 0 to 80 cycles after the reset
                               must leave within 32 cycles of its start beat
``reg_reset_write_behind``     The writer queues one 64-byte write and 61 register writes, then
                               writes ``SCRATCH6`` in (first round) or after (second round) a
                               4-cycle reset of the other port, and a 64-byte write after it.
                               The other port's reads of ``SCRATCH6`` that start more than
                               N + 8 cycles after the reset's first cycle (N = 62), or after the
                               64-byte write has started on its TX, must return the new value
=============================  ==================================================================

One-way mode tests
------------------

These tests run on both seeds in both directions (the seed picks the sender). The model
judges the sender's posted releases cycle by cycle against the pacer, the exit release
against the owed and queued credits, and the entry against the read paths and the queue
toward the sender. Writes of the sender may be forwarded or dropped in order, and the
drops must add up to the receiver's ``OVERFLOW_DROP`` and ``DROP_COUNT``.

=============================  ==================================================================
Test                           What it drives
=============================  ==================================================================
``oneway_entry_orphan``        Entry while multi-piece reads whose first piece gets UR are in
                               flight; the flip waits until every orphan retired (R1)
``oneway_reads_outstanding``   Entry with reads outstanding from both sides, the newly blocked
                               side included; each ends with one outcome before the flip
``oneway_entry_reads_open``    Reads of the side that becomes the receiver held by the sender's
                               completer when the mode is switched on, in both directions. The
                               flip must come after they are answered, every read must end with
                               its data, and each round fails unless ``oneway_entry_reads_open``
                               counted
``scratch_oneway_entry_reset`` The sender's 64-byte write waits for the receiver's credits, and a
                               receiver write waiting toward the sender holds the flip. During
                               the entry the sender writes a scratchpad, then its port is reset
                               for 4 cycles. Both ports read the old value, because the reset
                               discards the write with the data ahead of it, neither 64-byte
                               write leaves, and the sender's ``RESET_DISCARD`` counts both and
                               the receiver's writes forwarded before the filter. The same
                               sequence without a commit gives the old value too (DR26)
``scratch_oneway_behind_data`` As the case of DR26: both partners hold their posted credits, a
                               commit enters the mode, and in its first phase the new sender
                               writes ``SCRATCH10`` behind its waiting 64-byte write. The commit
                               must stay busy after the sender's partner returns credits, since
                               the queued register write holds the flip, and a read of the
                               sender queued behind the write must be answered only after the
                               64-byte write started on the receiver's TX, with the new value
``scratch_oneway_behind_data_reset``
                               The same with the sender's port reset for 4 cycles 60 cycles
                               after the scratchpad write: both ports read the old value, and
                               ``RESET_DISCARD`` counts both 64-byte writes
``oneway_exit_scratch``        The sender's queue is full and held by the receiver's partner, so
                               its writes find no room, while it writes ``SCRATCH5`` 48 times
                               with rising values between writes of up to 256 bytes and a
                               commit leaves the mode. The seed moves the ``COMMIT`` write and
                               the return of credits. The sender's reads never go back, and
                               both ports read the last value at the end (DR28). Whether a write
                               of these runs was decided after the flip cannot be seen at the
                               ports
``oneway_entry_traffic``       The sender-to-be sends 256-byte writes through its direct window as
                               fast as its credits allow, so its queue fills, and writes its own
                               ``DB_MASK`` every 200 cycles. Both TX streams are ready in 9 of 10
                               cycles and no read is open. After 1,500 cycles a commit enters the
                               mode, and the sender goes on for 4,500 cycles after the ``COMMIT``
                               write. The flip (``irq``) must come within 2,000 cycles of that
                               write, the sender's RX stream must have been held, every write it
                               sent before the flip must leave the receiver in order, a ``DB_MASK``
                               read right behind a mask write must return the new value only after
                               the write ahead of it started on the receiver, and ``DB_MASK`` must
                               read back after the flip
``oneway_entry_mask_stream``   From the ``COMMIT`` write of an entry on, the sender-to-be writes
                               its ``DB_MASK`` in every cycle, third, fourth, fifth or sixth cycle
                               (``+mask_every=``) for 3,500 cycles, with no other traffic. The flip
                               must come within 2,000 cycles and the value must read back
``mode_reset_random``          60,000 cycles (``+cycles=``) of commits every 300 to 2,500 cycles
                               that enter, leave and turn one-way mode or move a window, under
                               window writes and reads, rings, writes of scratchpads, ``DB_MASK``,
                               ``DB_STATUS`` and two MSI-X data words, and BAR0 reads from both
                               ports. Each partner withholds posted or non-posted credits or takes
                               TX beats at 10 to 60% now and then, for at most 400 cycles of a
                               pending entry. Each port resets at random, and more resets come in
                               the new sender's RX hold, in the cycle after ``irq`` shows a flip,
                               at the flip time of the last commit of the same kind, and 1 to 72
                               cycles after another reset. RX ready out of reset may only rise in a
                               flip cycle. At the end the run needs an entry, an exit and a reset
                               within 72 cycles of another, credits come home in two-way mode, and
                               a scratchpad written by each port reads back from both. Also run
                               on the posted-only build. Six of its ten seeds in the test list
                               fail, for the model faults and open cases that the README's
                               known issues and ``dv/tests/known_failures.list`` give
``oneway_withheld``            The receiver's credits withheld; the sender's writes beyond the
                               room are dropped, its BAR0 writes take effect and its errors are
                               reported (R2)
``oneway_exit``                A slow receiver, then a mode-off commit while the sender has spent
                               none, some or all of its credits, and every held credit spent at
                               once after the flip; no drop and no overflow (DR4, R4)
``oneway_dr3``                 The receiver writes every scratchpad and rings every doorbell bit;
                               the sender sees nothing of it (DR3)
``oneway_dr5``                 The receiver's credits withheld; the sender's reads answered CA at
                               once (DR5)
``oneway_pacer``               Pacer rates against ``PACER_CREDITS`` and ``PACER_INTERVAL``,
                               intervals 0 and 1 included
``oneway_overflow``            Overflow drops counted on the receiver only, with ``IRQ_STATUS``
                               bit 5, and nothing on the sender's counters or error requests
``oneway_reset_global``,       Each reset alone while the mode is live, in mid-traffic, and an
``oneway_reset_host``,         access in the first cycle after it ends
``oneway_reset_secure``
``oneway_after_overflow``      The sender-to-be overruns its credits in two-way mode while the
                               receiver withholds its own, containment is left, and the mode is
                               entered with the writes still queued. The overflow's credits are
                               then owed, and the model judges the pacer's releases of them and
                               of the queued writes cycle by cycle
``oneway_overflow_drained``    As ``oneway_after_overflow``, but the queue drains in two-way mode
                               first. Every credit, the overflow's included, must be back before
                               the flip, and the pacer then owes nothing of it
``oneway_toggle``              The mode switched on and off and its direction changed under full
                               traffic with the scoreboard running
=============================  ==================================================================

Isolation runs
--------------

``make isolation`` runs the one-way testbench of ``dv/iso`` 32 times, 16 variants for each
sender. Within a bench every run gives the sender X the same stimulus and the management
port the same sequence, and only the receiver Y behaves differently from the divergence
cycle on. ``dv/iso/compare.py`` compares every output of X's port in each cycle from the
divergence to the end of the run against the bench's reference run. Any difference fails,
and so does a difference before the divergence, because the runs would then not share their
start. ``make isolation-seeds`` (outside CI) repeats the runs for the seeds of
``ISO_SEEDS``.

In the base bench (variants 0 to 7) the mode goes live before cycle 5000 with no reads in
flight. The runs diverge at cycle 5000 and are compared up to cycle 27000, and a remap
commit that stays in the mode runs in the middle.

=======  =========================================================================
Variant  Receiver from cycle 5000
=======  =========================================================================
0        Idle, with credits returned at once (the reference)
1        TX ready low and every partner credit withheld
2        Six port resets of 1 to 200 cycles, one across the remap commit
3        Malformed, poisoned, unsupported and out-of-window requests, messages, and
         stale and foreign completions
4        BAR0 writes to every scratchpad and doorbell, and BAR0 reads
5        As 3, with error ready low and a config shadow change every 20 to 250
         cycles
6        A random mix of the above, drawn again every 300 cycles
7        A slow receiver: TX ready 30% of cycles and credits every 64 cycles
=======  =========================================================================

The read bench (variants 8 to 15) attacks the paths that the formal argument leaves open:
X's egress, the read path of Y's reads that X completes, and the read path of X's reads.
Both controllers answer the read pieces the bridge issues on them, and both ports read
their windows until the flip. Until the one-way commit is written 80% of the pieces are
answered, 30% of those 200 to 700 cycles late, and after it only 25% are, so the entry
waits for late completions and for timeouts. The timeout is 50 us at 40 cycles per microsecond
(2000 cycles), so the tags of pieces that time out during the entry are still in quarantine
when the mode goes live. Only the commit-done interrupt is enabled, and the testbench takes
the flip from ``irq``. The runs diverge in that cycle and are compared for the 8000 cycles
after it.

From the flip on X keeps sending posted writes, doorbell rings, BAR0 reads and window
reads, and adds completions: the first completion of a piece that timed out (tags still in
quarantine first), completions of up to 40 DWs with a tag the bridge never used on X, and
malformed and poisoned ones. We count a tag as still in quarantine when its piece was never
answered, no later piece took the tag, and fewer than 3820 cycles (2 x 49 x 40 - 100) have
passed since the piece left the bridge. A piece cannot time out before 49 us, its tag then
waits one more period, and the 100 cycles cover a piece that waited for TX ready.

Y acts at 24 points after the flip, from 0, 1, 2 and 3 cycles up to 5000. The even-numbered
actions come at their cycle, and the odd-numbered ones wait up to 64 cycles for an edge at
which X presents a beat of a completion, so that both reach the bridge together. X's inputs
are the same in every run, so every variant acts at the same cycles. Only Poisoned TLP
enters containment, and in this bench only Y raises it. A commit that stays in the mode
starts 4100 cycles after the flip. It writes ``MODE`` again and remaps X's windows, so X's
window reads wait for it. X sends mostly window reads for 100 cycles from its write, and two
of Y's actions fall while it runs.

=======  =========================================================================
Variant  Receiver from the flip
=======  =========================================================================
8        Idle, answering nothing, with credits returned at once (the reference)
9        A port reset of 1 to 300 cycles at each action that finds the port out of
         reset, one held across the flip of the commit that stays in the mode
10       Poisoned writes (by EP and by the sideband), malformed TLPs, and bursts of
         80 one-DW writes past its credits
11       Unexpected completions at the actions (tags in quarantine, tags never
         used, malformed, poisoned, stale and foreign) over a light stream of them
12       Bus Master Enable, MPS, MRRS, bus number, MSI-X Enable and Extended Tag
         Field Enable changes
13       The actions of 9 to 12, or TX ready, error ready and credits held for 50 to
         250 cycles, in a new order for every five actions, over random traffic
14       Random traffic with no gap between TLPs
15       Completions of every kind above, and poisoned and malformed requests, with
         no gap
=======  =========================================================================

Each read-bench run counts the cases it must reach, prints them as ``reach:`` lines and
fails when one is zero. These are the counts of ``make isolation`` (seed 1) with port H as
the sender:

=======================================================================  ========  =========
Case                                                                     Variants  Count
=======================================================================  ========  =========
Pieces of X's reads answered by Y between the commit write and the flip  8 to 15   15
Pieces of Y's reads answered by X between the commit write and the flip  8 to 15   17
Completions of more than 2 DWs returned to X in the same interval        8 to 15   48
Completions of more than 2 DWs returned to Y in the same interval        8 to 15   32
Timeouts of Y's reads reported on X before the flip                      8 to 15   21
Timeouts of X's reads reported on Y before the flip                      8 to 15   29
Completer Aborts returned to X before the flip                           8 to 15   27
Tags of X in quarantine at the flip                                      8 to 15   19
Tags of Y in quarantine at the flip                                      8 to 15   24
Tags of X never used at the flip                                         8 to 15   190
X's completions with a tag in quarantine after the flip                  8 to 15   17
X's completions of timed-out pieces after the flip                       8 to 15   21
X's completions with a tag never used after the flip                     8 to 15   477
X's malformed completions after the flip                                 8 to 15   10
X's poisoned completions after the flip                                  8 to 15   11
Unexpected Completion requests taken from X after the flip               8 to 15   509
X's posted writes after the flip                                         8 to 15   832
X's doorbell rings after the flip                                        8 to 15   97
X's BAR0 reads after the flip                                            8 to 15   281
X's window reads after the flip                                          8 to 15   250
X's window reads while the commit that stays in the mode ran             8 to 15   34
Y's actions at an edge that takes a beat of a completion from X          9 to 13   16 each
Y's actions while the commit that stays in the mode ran                  9 to 13   2 each
Y's port resets after the flip                                           9, 13     14, 5
Y in reset when the commit that stays in the mode went live              9         1
Y's poisoned and malformed requests and overruns after the flip          10, 13    24, 5
Containments by Y's Poisoned TLP seen in the counter reads               10, 15    4, 8
Y's completions at the actions                                           11, 13    24, 4
Y's completions with a tag in quarantine                                 11        23
Y's completions with a tag never used                                    11        612
Y's malformed and poisoned completions                                   11        17, 18
Unexpected Completion requests taken from Y after the flip               11, 15    756, 3201
Y's Bus Master Enable, MPS and other config changes                      12        4, 4, 12
Y's Extended Tag Field Enable changes                                    12        4
Y's Bus Master Enable and MPS changes                                    13        2
Y's holds of TX ready, error ready and credits                           13        5
Y's start beats while the commit that stays in the mode ran              14        104
Y's completions after the flip                                           15        3241
=======================================================================  ========  =========

The commit that stays in the mode went live 154 cycles after its ``COMMIT`` write in each
of these runs. Y's bursts past its credits raised no Receiver Overflow in any run we made,
probably because the receiver's writes are dropped as soon as they are decided and its
queue never fills. The run prints that count as a ``count:`` line and does not require it,
so the bursts show only that Y running past its credits changes nothing at X.

``make isolation-seeds`` with ``ISO_SEEDS`` 2 to 21 ran all 32 runs on each seed (640 runs,
8,400,560 cycles compared) and found no difference, and no reach count was zero. The
smallest were 13 tags of X and 18 of Y in quarantine at the flip, and 12 completions from X
with a tag in quarantine.

``make formal-iso`` proves the same property on two copies of the design, bounded (see the
README for its sizes and depth). ``make formal``, which CI runs, proves the unit
properties of ``dv/formal/README.rst`` and the sender's receive credits on two copies.

Planned tests
-------------

=============================  ==================================================================
Test                           What it will drive
=============================  ==================================================================
``commit_drain``               ``commit_dr1`` extended to the lookup-table windows, which the
                               top-level commit tests do not open yet
=============================  ==================================================================

Unit tests
----------

=======================  =================================================================
Test                     What it checks
=======================  =================================================================
``parser_random``        Every TLP kind and malformed case, back-to-back single-beat TLPs,
                         allocation refusals and resets in mid-TLP, against a C model. Half
                         of the random blocks and the reset phase raise the RX hold of a
                         one-way entry, inside TLPs and between them, where a start beat or
                         noise stays on offer for a few cycles. Ready must be low exactly
                         while the hold is up and no TLP is open, so a started TLP finishes,
                         and no beat offered then may be taken
``builder_random``       Egress pieces, headers and payload beat by beat against a C model,
                         with credits, MPS changes, Bus Master Enable, flushes and egress
                         resets, driving the real posted queue. Before each burst phase the
                         bench waits for the queue to drain, and it drops its record, row
                         and allocation strobes first and waits until the discard report of
                         a late record has been checked. Without that, the last record of a
                         flushed entry was written for eight cycles, which the posted
                         queue's checker (``a_record_placed``) caught in
                         ``builder_random_4`` under Verilator once the queue took
                         retirements into its counts a cycle late. A reset's discard
                         count leaves out the head write once a start beat of it was on offer
                         (from its first piece for an egress reset, its last for a flush).
                         Register records come back as register writes in order with their
                         fields and never count as discards. A register write leaves one
                         cycle before the retire count takes its record. At an egress reset
                         every queued register write comes back in arrival order, within 72
                         cycles of the reset's first cycle, and the scratchpad writes among
                         them never do. One whose entry the reset flushed comes back in the
                         cycle after it is written when no walk runs, and joins the walk
                         otherwise. A flushed scratchpad write whose entry was allocated
                         after the cycle after the reset's first cycle comes back as well,
                         unless a further reset starts first. A forwarded write whose record
                         comes with every earlier entry retired is at the head within three
                         cycles, also while the walk runs, unless a register write of such a
                         fresh entry has joined the walk, which keeps forwarded writes off the
                         head until it has left. No ring leaves while walked writes are owed.
                         Walks alternate between ones that see only forwarded writes come in,
                         with the TX stream ready, and ones whose flushed entries are all
                         register writes. Writes go on, up to twice the usual count, until the
                         bypass, fresh scratchpad writes kept through a walk and alone, fresh
                         joins holding forwarded writes, and register writes or rings held at
                         the head have each been met twice
``builder_discard``      Returned completions fill the TX stream while writes queue behind
                         them, and an egress reset, a flush or a Bus Master Enable drop comes
                         at every offset in turn. The discards reported must equal the writes
                         whose start beat was not yet on offer (the last piece's for a
                         flush), and under Bus Master Enable every write is sent whole or
                         discarded once. ``_1`` and ``_3`` send 64-byte writes at MPS 256 with
                         TX ready always high and at 40%, ``_2`` sends 256-byte writes cut in
                         two at MPS 128, and the ``ingress`` and ``bme`` runs repeat them for
                         a flush and a Bus Master Enable drop. ``builder_discard_egress_2``
                         failed on the RTL before the start mark, which counted a write whose
                         first piece had gone
``unit_topcheck_wrap``   The top checker alone: 700 rounds in which a BAR0 read takes its
                         stamp, often just below a wrap of the 8-bit arrival count, one to
                         three entries are allocated before its record comes, and a later
                         register write is queued when it executes. The read and the write
                         must get the numbers of their arrivals, and ``a_read_after_registers``
                         must hold. With the checker's earlier numbering a read stamped 255
                         took number 511, and the test fails
``unit_xlate``           The decision table and the local completer against a model, with
                         random configuration and epoch flips. A model of the segment tables
                         of both epochs answers the translator's lookups one cycle later, as
                         the registered RAM does, with random valid bits and targets, some of
                         them on secure-range pages, and window sizes from 19 to 37. Each
                         forwarded read must name its window and epoch for the commit drain.
                         A third instance runs a build without the lookup-table window. Two
                         closing phases send writes of a sender without queue room that are
                         forwarded, register writes, rings, malformed and reported window
                         misses, so every seed sees each of these outcomes. A BAR0 register
                         write with an entry must leave as a register record unless, in its
                         decision cycle, the live set has one-way mode on or an entry filter
                         is up with the pending flag clear, and every BAR0 read must
                         wait until the port's queue, modelled by its counts and pending
                         flag, has none pending or has retired the read's stamp
``ctrl_unit_regs``,      Register map, segment tables, commit and lock check, counters,
``ctrl_unit_errors``     error requests and containment against a model. The commit's hold
                         and drain are seen at the ports: each window is held exactly when
                         its own shadow registers or segments, ``MODE`` or a secure range
                         were written since the last live commit, busy reads of affected
                         windows keep the commit from going live, and busy reads of other
                         windows do not. ``TIME_US`` is read on both sides of a wrap of its
                         lower 16 bits. A write and a read offered through a reset of one and
                         of three cycles are not taken while ``rst_n`` is low, are taken in
                         the first cycle after it and are answered. The others-quiet flags are
                         driven apart from the send-empty flags, and the RX hold of the new
                         sender must rise in its copy step in the cycle after the read paths
                         are empty, the others quiet and its queue not empty, and only then,
                         stay up until the flip step and be down in the cycle that shows the
                         flip. The random one-way rounds must raise it five times
``unit_cbuf``            Random row writes to both banks of the completion buffer and
                         random reads, against an array of rows. The read data must show the
                         row of the last read in every cycle until the next read, also while
                         the row input points at the other bank
``unit_audit_fill_odd``  The audit log is filled from one port to one slot short, and then
                         both ports offer a record in the same cycle, so exactly one is
                         stored and one is counted as dropped
=======================  =================================================================

Coverage
--------

The simulator counts no line or branch coverage, so every testbench also runs under Verilator
with the same tests, seeds and pass criteria: a ``TEST PASSED`` line, no ``TEST FAILED``
line and exit status 0, with the cycle watchdog and the per-test timeout of
``dv/tests/tests.list``. ``make test-verilator`` runs them, and ``make coverage`` runs them
with line, branch and user coverage and merges the counts of every test over the four
builds of the top-level testbench and the unit testbenches.

Verilator builds each testbench (file list, top and C sources) once, with ``--assert``,
``--x-initial unique`` and ``--x-assign unique``, and starts each test with
``+verilator+seed+SEED`` and ``+verilator+rand+reset+2``. The random start therefore
covers the whole model, testbench included, where the simulator randomizes only the module that
``+dut=`` names. The testbenches call no ``randomize()``, and no property uses the
sequence operators ``or``, ``within`` or ``[->N]``, which Verilator accepts but does not
check. A property that needs one of them must be guarded for the simulator alone and listed here.

The figures count the files of ``rtl/ipn.f`` and nothing under ``dv/``. A line is a source
line of one of Verilator's block or branch-arm points, and it is hit when any point over it
ran, in any instance, build or test. A branch is an if, else, case-item or ternary arm
point of Verilator. Continuous assignments carry no points, so ``ipn_dir`` and ``ipn_top``
show none. ``make coverage`` fails when a test fails, when either total is under 90 percent,
when a passing test leaves no coverage file or a file cannot be read, when a cover point
below is missing from the coverage database or was not hit, and when an exclusion matches
no source line. A failing test stops before it writes its coverage file, so its counts are
not in the figures. The exclusions stand in ``dv/coverage/exclusions.txt``, each with its
reason. The report is ``build/coverage/summary.rpt``, and ``build/coverage/uncovered.txt``
lists every line and branch left.

The two simulators draw different numbers from the same seed, so a random test takes
another path under each. Where a run fails under one simulator only, the failure is
explained in ``dv/tests/known_failures.list``, on a row that names the simulator it holds
for. Three such differences were testbench faults and are mended: a task's variable shared
with processes forked in a loop (Verilator gives each process its own copy), a time counter
two bits too narrow in the read path smoke test, and a read path model check that did not
allow the withdrawal of an offered piece when Bus Master Enable clears. Two more were
stimulus that reached a case its own check requires on some seeds only, and now forces it.
The splitter test forces one completer reset when its draws give none, and one
containment at three quarters of its reads when none has yet made a dead entry (seed 1 of
``unit_splitter_dead`` under Verilator met none after the tag work changed its draws).
From halfway, in
a run with no Bus Master Enable drop on a single-DW rest yet, it lowers an MRRS of 4 KB,
shapes each new read to end one DW past an MRRS boundary and drops Bus Master Enable as
soon as such a rest is next. The translator test ends with two phases, one with the
sender's mode live and one without, that each send a write without queue room for every
outcome the harness counts. No run remains listed.

The commit state that the reset cover points cross with comes from the cover module bound
into ``ipn_commit_seq``, through ``ipn_cov_pkg``. The ``commit_reset_port``,
``commit_reset_global`` and ``oneway_reset_*`` tests read the same state when they run with
``+reset_state=N`` (1 check, 2 hold, 3 drain, 4 copy, 5 flip, 6 filter): they then wait for
that state and start the reset in the cycle it holds, instead of after a random delay. A
state only counts once a commit has started after reset, because the random start puts the
sequencer in any state during the first reset.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in ``dv/coverage``, bound by module
name into the units that hold them, so they follow the units wherever the top level places
them. ``make coverage`` reads their counts from Verilator's coverage database and fails
when any of them was not hit. The egress, control, splitter and read path unit testbenches
compile the cover modules of the units they hold, so their tests count too. The test named
is one that hits the point.

===================================  ===========================================================  ==================================
Cover point                          Meaning                                                      Hit by
===================================  ===========================================================  ==================================
``cpl_in_timeout_cycle``             The piece at the timeout walker has expired while a          ``top_read_timeout_tie_1``
                                     completion for it is in intake, and the completion wins
``timeout_tie_last_cpl``             A completion reaches the intake's check in a cycle in which  ``top_read_timeout_tie_1``
                                     the walker holds its piece expired, and the check passes it
                                     as the piece's last: it has data and brings the received
                                     bytes to the piece's byte count
``deferred_flush_expiry``            The piece at the walker has expired and no completion of it  ``top_rf19_1``
                                     is in intake, while its flush, deferred behind a completion
                                     that did not end the piece, lands after the containment or
                                     reset of Y has ended
``cpl_on_tag_back_from_quarantine``  A completion ends a piece whose tag had gone to quarantine   ``top_read_completer_1``
                                     (timeout or flush) and was handed out again
``reuse_after_timeout_stale_cpl``    A tag that a timeout sent to quarantine leaves it and is     ``top_reuse_after_timeout_1``
                                     issued to a new piece, and while that piece holds it, a
                                     completion with the tag reaches the check whose byte count
                                     and lower address fit the timed-out request and are not
                                     what the new piece expects next
``reuse_after_timeout_first_cpl``    On such a tag, the first completion that the check passes    ``top_read_tag_reuse_1``
                                     for the new piece
``commit_drain_waits_on_read``       A commit drains while a read through a window it changes is  ``top_commit_read_remap_1``
                                     still open
``oneway_entry_blocked_side_reads``  A commit entering one-way mode drains while reads of the     ``top_oneway_reads_outstanding_1``
                                     side that is about to lose its requests are outstanding
``egress_mps_shrinks_in_commit``     A port's egress MPS falls while a commit runs                ``top_commit_mps_1``
``remap_half_completed``             A ``COMMIT`` write starts a commit while a read piece        ``top_commit_read_remap_1``
                                     issued through a window that the commit changes has part of
                                     its data. The piece still counts for the drain (waiting,
                                     not ended, not orphaned), and the completions taken in so
                                     far hold more than zero and fewer than all of its bytes
``oneway_entry_reads_open``          A ``COMMIT`` write starts a commit that enters one-way mode  ``top_oneway_reads_outstanding_1``
                                     (or changes its sender) while the tracker of the new
                                     receiver's reads holds a piece that still waits for
                                     completions
``mps_shrink_commit_queued``         A port's MPS in the config shadow is lower than in the       ``top_commit_mps_1``
                                     cycle before, while a commit runs (from the cycle after its
                                     ``COMMIT`` write to its flip), and the posted queue toward
                                     that port holds the written record of a forwarded write,
                                     with no port reset emptying it
``egress_five_sources_wait``         The posted queue, local completer, read pieces, returned     none
                                     completions and MSI-X writes all wait at one arbiter
``posted_queue_entries_full``        Every entry of a posted queue is in use                      ``top_backpressure_1``
``posted_queue_refuses``             A posted queue refuses an allocation for want of entries or  ``top_oneway_overflow_1``
                                     rows
``register_walk_reads``              After a reset of its egress port, a posted queue's walk      ``top_reg_reset_filed_1``
                                     reads a register record of a flushed entry
``register_walk_join``               A register record of a flushed entry arrives while the walk  ``builder_random_1``
                                     runs and joins it
``register_flushed_scratch``         A scratchpad write whose entry a reset flushed is dropped,   ``top_reg_reset_scratch_1``
                                     by the walk or as it arrives
``register_walk_scratch_kept``       The walk applies a scratchpad write whose entry was          ``builder_random_1``
                                     allocated after the cycle after the reset's first cycle
``register_late_scratch_kept``       Such a scratchpad write is applied as its record arrives,    ``builder_random_1``
                                     with no walk running
``posted_queue_fetch_bypass``        While the walk holds the header RAM, the prefetch takes a    ``builder_random_1``
                                     record from the record write port
``register_head_walk_held``          A register write waits at the head while the walk runs       ``builder_random_1``
``forward_head_walk_held``           A forwarded write waits at the head while the walk holds a   ``builder_random_1``
                                     register write of a fresh entry
``oneway_entry_rx_hold``             The RX stream of the new sender is held in the last step of  ``ctrl_unit_commit``
                                     an entry into one-way mode
``np_queue_full``                    A non-posted queue holds every read its header credits       ``top_dr11_1``
                                     allow besides the one being split
``tracker_full``                     A tracker has no free piece entry                            ``top_dr9_1``
``cbuf_full``                        A piece waits because the completion buffer lacks the        ``top_dr11_1``
                                     granules it needs
``offer_withdrawn_ext_tag``          A piece held at the arbiter is withdrawn because Extended    ``unit_splitter_ext_tag_1``
                                     Tag Field Enable cleared under its long tag or with 16
                                     pieces live
``issue_refused_short_cap``          A piece that has its stamp, a short tag, a ring slot and     ``unit_splitter_ext_tag_1``
                                     its granules waits because 16 pieces are live while the
                                     enable is clear
``issue_short_tag``,                 A piece is issued with a tag of the short class (0 to 31),   ``read_path_ext_tag_1``
``issue_long_tag``                   and one with a tag of the long class (32 to 255)
``release_short_tag``,               A tag leaves the quarantine into the free FIFO of the short  ``read_path_ext_tag_1``
``release_long_tag``                 class, and one into that of the long class
``audit_log_full``                   The audit log holds 256 records                              ``top_dr10_1``
``hold_fifo_full``                   A port's hold FIFO of non-posted requests is full            ``top_random_1``
``audit_reason_N_*``                 A record of audit reason N offered to the log, N from 0      ``top_audit_errors_1`` and
                                     (commit) to 15 (discarded), each a point of its own          others, below
``audit_err_*``                      A record of each error type the record table names: none,    ``top_audit_errors_1`` and
                                     Poisoned, Completion Timeout, Completer Abort, Unexpected    others, below
                                     Completion, Receiver Overflow, Malformed and Unsupported
                                     Request
``reset_global_in_S``                Global reset while the commit sequencer is in state S, for   ``top_commit_reset_global_S_1``,
                                     S of check, hold, drain, filter, copy and flip               ``top_oneway_reset_global_filter_1``
``reset_host_in_S``,                 The same for the reset of port H and of port S, outside a    ``top_commit_reset_port_S_1``,
``reset_secure_in_S``                global reset                                                 ``top_oneway_reset_*_filter_*``
===================================  ===========================================================  ==================================

``top_audit_errors_1`` offers records of most audit reasons and error types. The others
come from ``top_oneway_dr3_1`` (reason 4), ``top_oneway_dr5_1`` (7), ``top_commit_remap_1``
(10), ``top_secure_range_1`` (11), ``top_oneway_overflow_1`` (12), ``top_no_read_1`` (14),
``top_bus_master_1`` (15), ``top_read_completer_1`` (Completion Timeout) and
``top_overflow_1`` (Receiver Overflow). ``make coverage`` lists up to three tests for every
point.

The windows a commit changes are the ones it affects, as the interface specification defines
them under "Control plane and commit", taken when ``COMMIT`` is written. The three exact
points above also count their hits (once per ``COMMIT`` write, or once per fall of the MPS)
in the counters of the same names in ``ipn_cov_pkg``, which directed tests read back. They
need state from two units, so the modules bound into ``ipn_read_path`` and ``ipn_dir``
publish the tracker's pieces and the posted queue's records through ``ipn_cov_pkg``, as the
commit state is published. The no-read build has no read path, so its flags keep their
initial zero there. The two commit points count at the ``COMMIT`` write, so a commit that the
lock check refuses afterwards counts as well.

``commit_drain_waits_on_read`` is kept beside ``remap_half_completed``, because it sees
something else: a drain that actually waits on a read through a changed window. A piece
that is half completed at the ``COMMIT`` write can finish during the hold, before the drain
starts.

``cpl_in_timeout_cycle`` and ``cpl_on_tag_back_from_quarantine`` stay as the wider cases
around exact points: any completion, last or not, that holds off an expired piece, and a
completion on a tag back from quarantine, whichever release sent it there. The exact cases
are ``timeout_tie_last_cpl`` and the two ``reuse_after_timeout_*`` points, which the
cover module bound into ``ipn_tracker`` also counts in ``ipn_cov_pkg`` for the directed
tests, as it does ``deferred_flush_expiry``. It follows each tag from the timeout that
released it, through the quarantine, to the next piece issued with it, so a tag that went
to quarantine from a flush, or was freed by a normal end on the way, does not count. A
stale completion fits the timed-out request when its byte count is what was left of that
request from some offset and its lower address is the request's start plus that offset.
One that is also what the new piece expects next cannot be told from the new piece's own,
and counts as the new piece's first completion. ``deferred_flush_expiry`` is the case of
RF19 in the design review. The walker holds off such a piece, so the flush is its only
outcome.
