Test plan
=========

Every top-level test runs the same testbench (``dv/tb``) with a different ``+test=``
sequence. The testbench drives both ports as their controllers would, checks every TX
TLP, error request, credit release and register read against the C reference model
(``dv/model``), and fails on any mismatch, any port protocol assertion or its cycle
watchdog. Tests start from a random two-state state, with the seeds of
``dv/tests/tests.list``. The unit testbenches cover the parser, the egress builder with
the posted queue, the translator with the local completer, and the control registers
with the error unit. The interface specification is the reference for every expected
value.

Top-level tests
---------------

=======================  =================================================================
Test                     What it drives
=======================  =================================================================
``posted_basic``         Posted writes both ways, every size from 1 DW to 256 bytes and
                         every byte-enable pattern, 3-DW and 4-DW headers on both sides,
                         window sizes 1 MB and 64 GB, window smaller than its BAR
``mps``                  Egress MPS 128 and 256, MPS changed under traffic and while
                         commits change window targets
``malformed``            Every malformed case of the specification, each followed by legal
                         traffic
``poisoned``             Poisoned writes by EP and by the sideband, poisoned non-posted
                         requests with data
``unsupported``          IO, configuration, MRdLk, AtomicOps, messages, Vendor Defined
                         Type 1, AT not zero
``outside_window``       Beyond the window inside BAR2, BAR4, no BAR hit, window disabled
``policy``               Window policy refusing each class
``secure_range``         Secure ranges with and without the lock, commit refusals under the
                         lock
``bus_master``           Bus Master Enable cleared with writes queued toward the port, and
                         new writes while it is clear (R5)
``local_cpl``            UR and CA completions, Byte Count and Lower Address for every
                         length and byte enable
``bar0``                 BAR0 reads and writes of every size, legal and not
``backpressure``         Random TX ready on both ports
``credits``              Partner credits withheld and restored per class
``reset_global``         Global reset in mid-traffic, then an access in the first cycle
                         after it
``reset_host``,          One port reset in mid-traffic, then traffic through it in the first
``reset_secure``         cycle after it
``dr2``                  Port reset with full queues, then a full credit burst (DR2)
``dr7``                  Worst-case mixes of 256-byte and one-DW writes at full credits
                         (DR7)
``overflow``             A partner that overruns its posted credits, containment, then a
                         BAR0 read on the other port that must complete (R3)
``containment``          Containment entered by a malformed TLP, requests refused, then left
``commit_remap``         Window targets changed by commits under posted traffic
``random``               Everything above at once
``perf_throughput``      256-byte writes both ways at link pace, 20,000 TLPs
``perf_latency``         Single writes with the egress idle
=======================  =================================================================

Read path tests
---------------

Behind each port the testbench has a memory model that answers the MRd pieces the bridge
issues on that port, and a reader that sends MRds through the port's direct window. The
memory returns a fixed function of the address and port, so a wrong address shows up as
wrong data. It can split its completions at every 64-byte boundary, at random 64-byte
boundaries, at 128-byte boundaries or only at its own MPS, delay them, interleave the
completions of different tags, poison them, answer UR or CA, never answer, answer after the
timeout, answer twice, answer with an unknown tag or another requester ID, and send one DW
more than the piece asked for. The reference model decides what the bridge must do with
each completion and checks every piece, every returned completion, every error request and
every counter. A test fails when a read never gets its outcome.

The readers use their own requester IDs (0xA100 on port H and 0xB208 on port S) and keep at
most 256 reads open, so their tags are unique. ``+tx_ready=N`` makes both TX streams ready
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

The posted-only build cannot be selected per test by a plusarg, because ``READ_PATH_EN`` is a
parameter. Its tests use the file list ``dv/tb/tb_no_read.f``, which defines
``IPN_TB_READ_PATH_EN`` to 0 ahead of the usual list.

Planned tests
-------------

These wait for units that are not built yet. Each names the finding or model case it
covers.

=============================  ==================================================================
Test                           What it will drive
=============================  ==================================================================
``commit_drain``               A commit affecting all four windows with reads outstanding in
                               both directions and posted traffic from partners that keep their
                               own posted-before-completion order. No timeout, no CA, live within
                               2,000 cycles of the drain (DR1). The single-read case is
                               ``model_commit_posted_hold`` above
``commit_random``              500 random commits under full traffic, nothing lost, duplicated or
                               misrouted (reconfiguration target)
``oneway_receiver_bar0``       One-way mode with the receiver writing every scratchpad and ringing
                               every doorbell; the sender sees nothing (DR3)
``oneway_exit``                One-way exit with a slow receiver and a partner that spends all
                               held credits at once, and exit after a burst drained before the
                               pacer released anything; zero drops after the flip and all
                               credits back (DR4, R4)
``oneway_withheld``            One-way mode with the receiver's credits withheld: the sender's
                               BAR0 writes, reads and error reports are unchanged (DR5, R2)
``oneway_entry_orphan``        One-way entry with reads outstanding and an orphan at the ring
                               head; the flip waits for both trackers to empty (R1). The case
                               without an orphan is ``model_oneway_weak_drain`` above
``scratchpad_flag``            Producer and consumer through scratchpads and doorbells in both
                               directions with the destination's credits throttled (DR6)
``audit_burst``                Rejected one-beat reads from both ports back to back from reset;
                               the first 256 events are all in the log, in order per port (DR10)
``isolation``                  Formal: two copies sharing the sender's inputs, outputs of the
                               sending port equal (DR3, DR5, R2)
=============================  ==================================================================

Unit tests
----------

=======================  =================================================================
Test                     What it checks
=======================  =================================================================
``parser_random``        Every TLP kind and malformed case, back-to-back single-beat TLPs,
                         allocation refusals and resets in mid-TLP, against a C model
``builder_random``       Egress pieces, headers and payload beat by beat against a C model,
                         with credits, MPS changes, Bus Master Enable, flushes and egress
                         resets, driving the real posted queue
``unit_xlate``           The decision table and the local completer against a model, with
                         random configuration and epoch flips
``ctrl_unit_regs``,      Register map, commit and lock check, counters, error requests and
``ctrl_unit_errors``     containment against a model
=======================  =================================================================
