Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and
the plan. Each finding below was shown with a concrete failing case, and the plan was
fixed before the RTL was written. A second reading of the plan added the findings R1 to
R5, and a reading of the first RTL added RF1 to RF4. The one-way engine's design and its
isolation runs added RF5 to RF8, and the sign-off work (structure, timing, proofs,
coverage, mutants, tests and layout) added RF9 to RF19, and its closing work added RF20 to
RF23. The proof of the entry into one-way mode added RF24, and the isolation runs' reach added
RF25. A review of the tag rules and of the 512-piece tracker added DR13 to DR17, and a review
of the order of BAR0 register writes, which now travel in the writer's posted queue, added
DR18 to DR26, the repair of their order at one-way entries, exits and resets added DR27
to DR29, and a verification of that repair added DR30 to DR32. The parts
that concern the bridge as a completer and the Extended Tag Field Enable are built, and
DR13 and DR14, which concern the 512-piece tracker, are covered so far by its protocol
model alone. The last column names the test or run that covers each finding, and every one named
exists.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A commit that touched windows on both sides held posted writes during the drain.
       The held writes stopped the partner's posted credits, the partner may not send
       completions past its own stalled writes, so the drained reads ended only by
       timeout.
     - high
     - Only non-posted requests are held during the drain. Posted writes use the old set
       until the flip, which is atomic per TLP.
     - Message model (``make model``, hold-posted variant shows the deadlock). Top-level
       ``top_model_commit_posted_hold_1`` (the model's counterexample replayed: reads
       outstanding while posted credits are withheld) and ``top_commit_dr1_*`` (a commit
       touching windows on both sides with reads outstanding in both directions and
       posted credits withheld on one side, no read ends by timeout).
   * - DR2
     - A host port reset with a full H-to-S posted queue. The controller restarts its
       credits while the buffer is still full, so the first write after the reset is a
       receiver overflow and the bridge enters containment.
     - high
     - A port reset discards at once the port's own unsent records and the traffic
       queued toward it, and releases the credits of records that came from the other
       port.
     - Top-level ``top_dr2_1`` (a port reset with full queues, then a full credit burst
       in the first cycles after the reset), ``top_reset_host_*`` and
       ``top_reset_secure_*``. Builder unit test with egress resets.
   * - DR3
     - One-way H to S. The secure side writes a scratchpad or rings a host doorbell
       through BAR0, and the BAR0 rule came before the receiver filter, so the host sees
       the value or gets an MSI-X.
     - high
     - Rule 2 drops the receiver's BAR0 writes that reach the sender, before BAR0 decode.
     - Top-level ``top_oneway_dr3_*`` (the receiver writes every scratchpad and rings
       every doorbell bit; the sender's scratchpads, ``DB_STATUS`` and MSI-X show
       nothing). ``make isolation`` (receiver BAR0 variant) and ``make formal-iso``.
   * - DR4
     - Leaving one-way mode while the pacer has granted credits that the queue cannot
       hold. The partner spends them after the flip and writes are dropped in two-way
       mode.
     - medium
     - The pacer stops when the mode-off commit is requested, and the flip waits until
       free space covers the granted but unused credits.
     - Top-level ``top_oneway_exit_*`` (a slow receiver, a mode-off commit while the
       partner has spent none, some and all of its credits, then every held credit spent
       at once, with no drop after the flip). Credit unit test ``unit_credit_*`` and the
       sequencer's ``ctrl_unit_commit`` (the flip waits for ``exit_ready``).
   * - DR5
     - One-way H to S. A host read answered CA locally carried the host's posted stamp,
       so its completion waited for a host write to leave port S, whose credits belong
       to the receiver.
     - medium
     - UR and CA completions carry no stamp. BAR0 read completions are stamped against
       the posted queue toward their own port, and none on the sender's port in one-way
       mode.
     - ``top_local_cpl_*`` (UR and CA completions leave without waiting for posted
       writes), ``top_oneway_dr5_*`` (the receiver's credits withheld, the sender's reads
       answered CA at once). ``make isolation`` (credits withheld variant) and
       ``make formal-iso``.
   * - DR6
     - The host writes data that is queued for lack of S credits, then a scratchpad
       flag. The secure side reads the flag at once and then reads stale data.
     - high
     - A BAR0 read completion waits for the posted data already accepted toward its
       port.
     - Top-level ``top_bar0_stamp_1`` (BAR0 read completions held behind posted writes
       whose credits are withheld) and ``top_dr6_1``, ``top_dr6_2`` (producer and
       consumer through a scratchpad flag and a doorbell with the consumer's posted
       credits withheld, both directions; the flag read and the MSI-X write leave after
       the data).
   * - DR7
     - With MPS 512, 60 writes of 260 bytes fit 64 PH and 1024 PD but need 300 rows of
       64 bytes against 256, so legal traffic overflows.
     - high
     - The supported MPS is 256 bytes, so a TLP takes at most 4 rows and 64 headers
       always fit.
     - Top-level ``top_dr7_1`` and ``top_dr7_2`` (worst-case mixes at full credits).
       Parser unit test of the reservation (``parser_random_*``).
   * - DR8
     - A one-beat completion whose data straddles two rows needs two row writes in one
       cycle, and a one-read one-write buffer falls behind while RX cannot stall.
     - high
     - The completion buffer has even and odd row banks, and intake assembles whole
       rows.
     - Top-level ``top_dr8_1`` (back-to-back one-beat completions at unaligned addresses
       at full rate). Read path unit tests ``read_path_split_*`` and
       ``read_path_buffer_*``.
   * - DR9
     - Intake, return engine and timeout all read the tracker's static RAM each cycle.
     - medium
     - Intake and timeout fields are in flops, and the RAM serves the return engine only.
     - Top-level ``top_dr9_1`` (one completion and one retirement per cycle). Read path
       unit tests ``read_path_soak_*``.
   * - DR10
     - Arrival events of two ports plus timeouts reach two to four per cycle, and a log
       that writes one record per cycle loses events while it still has room.
     - medium
     - Each port's arrival events form one stream of at most one per cycle, the log
       writes two per cycle, and timeout and commit events wait for a slot.
     - Top-level ``top_dr10_1`` (malformed one-DW writes from both ports every cycle, 600
       in all: the first 256 records in order per port with exact fields, exactly 344
       drops, traffic afterwards) and ``top_audit_pop_1`` (the log read and popped while
       both ports fill it). The one-event-per-TLP stream is checked by the translator's
       bound checker.
   * - DR11
     - The return engine split completions at 64-byte boundaries, but an endpoint's read
       completion boundary is 128 bytes.
     - medium
     - Partial completions end only at 128-byte boundaries or the end of the request.
     - Top-level ``top_dr11_1`` and ``top_model_rcb_64_1`` (the scoreboard checks the
       128-byte boundary on every returned completion, the memory model splits at 64
       bytes). Tracker pipeline model (``make model``).
   * - DR12
     - A 16-piece read whose first piece returns UR. The other pieces retired before
       their own URs arrived, which were then unexpected and their tags quarantined,
       draining the tag pool.
     - medium
     - Pieces of an ended request become orphans that keep tag and granules until their
       own completion or timeout, with data discarded and nothing logged.
     - Message and tracker pipeline models (``make model``). Top-level ``top_dr12_1`` and
       ``top_model_orphan_retire_1`` (multi-piece reads answered UR or CA on the first
       piece, no unexpected completion and no stall).
   * - R1
     - One-way entry counted a read as drained once its data had arrived. A completion
       for the future sender could still sit behind an orphan at the ring head, so the
       receiver decided when the sender got it after the flip.
     - high
     - One-way entry waits until both trackers are empty (every completion sent, every
       orphan retired), then holds the blocked side's posted writes and drains the
       queue toward the sender.
     - Message model (``make model``, weak-drain variant gives the counterexample).
       Top-level ``top_oneway_entry_orphan_*``, ``top_oneway_reads_outstanding_*`` and
       ``top_model_oneway_weak_drain_1``. Sequencer unit test ``ctrl_unit_commit``.
   * - R2
     - In one-way mode every posted TLP of the sender needed room in the forwarding
       queue, so the receiver could stall its credits and make the sender's own
       scratchpad write or error report disappear.
     - high
     - The sender's BAR0 register writes and error reports are processed without queue
       room. Only forwarded writes and doorbell rings can be overflow drops.
     - Top-level ``top_oneway_withheld_*`` (the receiver's credits withheld, the sender's
       BAR0 writes take effect and its errors are reported). Translator unit test
       (sender overflow cases). ``make isolation`` and ``make formal-iso``.
   * - R3
     - An overflow-dropped write got an arrival number but no record, so it never
       retired, and a later stamped completion waited for ever.
     - high
     - Only a TLP that obtained a queue entry gets an arrival number.
     - Top-level ``top_overflow_1`` (overflow by a partner that exceeds its credits,
       then a BAR0 read on the other port that must complete). Message model,
       weak-overflow variant.
   * - R4
     - Leaving one-way mode lost the credits of writes that had already left but whose
       credits the pacer had not released, so the sender ran with fewer credits or none.
     - medium
     - At the flip out of one-way mode every received and unreleased credit is released,
       except those of records still queued, which are released as they leave.
     - Top-level ``top_oneway_exit_*``. Credit unit test ``unit_credit_*`` (exit release
       equal to owed less queued, checked every cycle).
   * - R5
     - Writes queued toward a port were sent after that port's Bus Master Enable was
       cleared, because only stamps and credits were checked at egress.
     - high
     - The builder reads Bus Master Enable again before each piece and discards the rest
       of the write when it is clear, counting it in ``BME_DISCARD``.
     - Top-level ``top_bus_master_1`` (writes queued with credits withheld, enable
       cleared, credits restored). Builder unit test (enable cleared between pieces).
   * - RF1
     - The top level was 1,366 flat lines with each port's instances mirrored, so every
       new unit had to be wired twice by hand and a slip on one side was easy to miss.
     - low
     - Each port's units sit in ``ipn_port`` and each direction's queues and read path in
       ``ipn_dir``; the top holds two of each and the shared units.
     - ``make lint`` and ``make elab`` on the four builds, and every top-level test.
   * - RF2
     - The commit sequencer lived inside the register decode, which made the hold and
       drain hard to add and to check on their own.
     - low
     - The sequencer is ``ipn_commit_seq``, with its own bound checker.
     - ``ctrl_unit_regs`` (hold and drain at the ports), the ``top_commit_*`` tests and
       ``top_perf_reconfig``.
   * - RF3
     - Many widths were written as literals tied to the defines' current values, so a
       changed define would silently truncate or misalign a field.
     - medium
     - Widths are written from the named widths of ``rtl/ipn_defs.vh``.
     - ``make lint`` (Verilator width warnings). Three lines whose text is quoted by mutant
       rows keep their literals, see the known issues.
   * - RF4
     - The first synthesis met the clock with only +35 ps, and layout adds wire delay.
     - medium
     - Paths with less than about 10% of the period left are pipelined in the RTL.
     - ``make synth``; the figures and the remaining misses are in the README.
   * - RF5
     - The plan held the receiver-to-be's posted writes during a one-way entry. Every
       held write is dropped by rule 7 after the flip, and the hold needed a FIFO of up to
       96 full requests per port beside the non-posted hold.
     - low
     - From the second phase of the entry the receiver's posted requests are decided by
       the receiver's rules (``posted_filter``), and the flip waits for the queue toward
       the sender to hold no write and no doorbell marker.
     - ``ctrl_unit_commit``, the translator unit test (filter cases), the one-way entry
       tests and ``make isolation``.
   * - RF6
     - A one-way sender's posted TLP without queue room took no row write slots, so its
       record reached the translator a cycle earlier than with room. The sender's error
       requests and register writes moved with the receiver's credits.
     - high
     - A posted TLP without an entry keeps its row write slots with the writes
       suppressed.
     - ``make isolation`` (found there: the credits-withheld and slow receiver variants
       differed in the sender's error requests), parser unit tests.
   * - RF7
     - A BAR0 read of the sender stamped before the flip into one-way mode still waited
       after it, on the retirement of the receiver's refused writes or its reset.
     - medium
     - The sender's egress ignores local completion stamps while the mode is live.
     - Arbiter bound checker, ``make isolation``.
   * - RF8
     - A reset of the receiver after the flip poisoned beats of a receiver's write still
       waiting on the sender's TX stream, and a stale flag raised the poison bit on an
       idle stream.
     - medium
     - The entry also waits until the sender's egress holds no posted beat
       (``posted_idle``), and a flush only marks a valid beat.
     - Builder bound checker (``a_tx_idle_steady``), ``make isolation`` (reset variant).
   * - RF9
     - Eight modules had grown past the 600-line guide (completion intake 898 lines, egress
       arbiter 891, control registers 819, tracker 802, translator 779, parser 677, error
       unit 661), and the top listed every per-port and per-direction wire twice.
     - low
     - Each was split along a boundary of its logic: intake checks, record list and buffer
       writer; piece table, ring space and end marks of the tracker; error requests per port;
       posted cut and completion credits of the arbiter; the shared count of the receive
       credits; shadow set and read channel of the control registers; lookup-table stage,
       secure ranges and decision of the translator; record FIFOs of the parser; overflow
       groups of the posted queue. The top builds both ports and directions in one generate
       loop over arrays indexed by port.
     - ``make lint``, ``make elab`` on the four builds, the whole of ``make test``,
       ``make isolation`` and every mutant row of the moved lines re-run. The intake
       (714 lines, 102 of them ports) and the arbiter (692) stay a little past the guide.
   * - RF10
     - Paths kept less than 10% of the period (235 ps) at the slow corner: AXI read address
       into the register read (+107 ps), the pacer's counts from the live epoch (+71 to
       +150 ps), completion intake into the tracker (+185 ps), audit log from the AXI write
       valid (+191 ps), MSI-X message registers (+112 to +122 ps), and in the posted-only
       build TX ready into the posted queue (+128 ps) and the parser into the translator
       (+213 ps).
     - medium
     - The AXI read selects the live word a cycle after acceptance, the exit count of the
       pacer is held in a register, the intake commits from registered copies of the head's
       flags, the audit log keeps both possible heads, MSI-X messages are picked from
       registered owed bits one cycle after their event (the specification moved with it),
       the sendable count takes a retirement a cycle late, and the translator decides ring
       and scratchpad hits from low address bits alone.
     - ``make synth`` of both builds; the remaining paths under 235 ps are listed in the
       README with their best figures, and ``make pnr`` times the routed layout.
   * - RF11
     - The only proof was a bounded two-copy isolation check of ten cycles after the flip,
       with no traffic before it, and it ran outside CI. Ordering, tag ownership and
       progress were checked in simulation only.
     - medium
     - ``make formal`` runs unit proofs by induction in CI, each with planted faults that it
       must catch. The sender's translator, receive credits, egress builder and completion
       buffer and the receiver's read path are proved isolated on two copies without a
       bound. The translator's roles, the quiet queue toward the sender, the arbiter's
       posted candidate (a value that the structural check substitutes), the builder's
       buffer reads and the sender's read path are proved on one copy. The entry is proved
       on the commit sequencer and the commit hold: a flip into the mode follows empty read
       paths and an empty queue toward the sender, inside a hold of every window and the
       receiver's filter. A structural check on the flattened bridge shows that every path
       from the receiver's inputs to the sender's port crosses a proved cut, with none left
       open. Some premises at the flip are read from the RTL, and the bridge-level proof
       stays bounded (``make formal-iso``, no traffic before the flip).
     - ``make formal`` (``xlate_host``, ``xlate_secure``, ``roles_host``, ``roles_secure``,
       ``credit_iso``, ``pq_skip``, ``reads_quiet``, ``reads_iso``, ``egress_quiet``,
       ``egress_iso``, ``egress_buffer``, ``cbuf_hold``, ``commit_entry``, ``np_hold`` and
       ``formal-cone``; ``dv/formal/README.rst``) and ``make formal-iso``. What the argument
       still reads from the RTL is in ``dv/formal/README.rst`` and the README's known
       issues.
   * - RF12
     - The simulator counts no line or branch coverage, so the coverage target of the
       requirements could not be measured.
     - medium
     - The testbenches also run under Verilator, with the same tests and seeds, and
       ``make coverage`` merges line, branch and cover point counts over the four builds.
     - ``make coverage`` in CI.
   * - RF13
     - Mutant rows had been drawn on 13 units only, so 16 units had no row.
     - low
     - Two more draws gave each of the 16 units at least one row, 24 in all, with a new test
       for each survivor that was not proved equivalent.
     - ``make mutants-ci`` in CI and ``make mutants-eqy``.
   * - RF14
     - The audit records of completion timeouts and receiver overflows, containment by
       error types 14, 15 and 17, a two-way overflow followed by one-way entry, TLPs cut
       off by a reset and the lookup-table window's throughput were not tested, and the
       protocol models had not been run against the built pipeline.
     - medium
     - Tests and model checks for each, and the models brought up to the built read path
       and commit sequencer.
     - ``top_audit_timeout_overflow_*``, ``top_contain_more_causes_*``,
       ``top_oneway_after_overflow_*``, the exact ``RX_TLP`` check of every reset test,
       ``make perf-throughput-lut`` and ``make model``.
   * - RF15
     - ``.gitignore`` named the simulator's scratch folder, so a tool name stood outside
       ``tools/``.
     - low
     - None possible. The simulator makes the folder in the working directory for tests
       with C sources and removes it on exit, and neither its cache option nor ``TMPDIR``
       moves it, so the pattern stays for runs that are cut off.
     - Checked by hand with the simulator's options, see ``tools/README.rst``.
   * - RF16
     - A receiver overflow in two-way mode never released its credits, so a partner that
       overran once stayed short of credits until a port reset or one-way entry.
     - medium
     - Overflow groups in the posted queue hold the credits until every earlier record has
       left and release them through the queue's release register. The one-way sender's
       TLPs stay out of them.
     - ``top_overflow_1``, ``top_oneway_overflow_drained_*`` and the posted queue checker's
       ``a_overflow_*`` assertions.
   * - RF17
     - The first layout missed hold on about 96,000 endpoints: hold carried the 50 ps setup
       uncertainty, and the ports were timed against the ideal clock while the tree put
       500 ps of insertion delay on every register.
     - high
     - Hold uncertainty is 10 ps, and the ports are timed against a copy of the clock that
       arrives at the tree's expected insertion delay.
     - ``make pnr`` (clock tree report and hold slack at both corners).
   * - RF18
     - The second and third layouts left 12,741 and 8,550 router DRC violations. Nearly all
       were Fixed Spacing on M4 at the pins of ``fakeregfile_128x64``, whose own M4 supply
       rails start 0.024 um past its M4 pins while its M4 obstruction starts only at 0.1 um.
       The router dropped M4 to M5 vias on and beside the pins, and their pads came within
       the rails' spacing. Extraction refused the shorts, so the layout was timed with the
       global route's estimate.
     - high
     - Before detailed routing, V4 is blocked over the strip between the pins and the
       obstruction of each 128 by 64 register file (``pnr/macro_pin_access.tcl``), so every
       pin is reached by an M4 wire from outside. The sign-off times with extracted
       parasitics only and checks the final layout's rules with the keep-outs taken out.
       Hold at BC still misses by 13.3 ps on output ports after two attempts, which is
       listed in the README's known issues.
     - ``make pnr`` (0 router violations, 0 in the final rule check, extracted timing at
       both corners) and the reduced-size build described in ``tools/README.rst``.
   * - RF19
     - A piece issued during containment whose completion fails its commit, with the flush
       ending while the piece table still holds it back, could be flushed and timed out in
       the same cycle. It got a second abort and a spurious Completion Timeout report. The
       timeout walker's hold covered a failing commit and a flush, not the deferred flush.
     - low
     - The walker's hold also takes the piece table's flush of the piece at the walker, a
       deferred one included, read at the walker's pointer like its waiting flag. A piece
       whose flush is deferred is never timed out. The flush is its only outcome, and the
       walker then sends its tag to quarantine.
     - ``make formal`` (``tracker_outcome``, unbounded by k-induction with no assumption on
       flushes, and its planted fault F27, the old hold), the tracker checker's
       ``a_one_outcome``, ``top_rf19_1`` and ``top_rf19_2``, which reach the case from the
       ports (cover point ``deferred_flush_expiry``), and mutant M095.
   * - RF20
     - Two paths kept less than 10% of the period in the default build: the 32-bit
       microsecond increment (+182 ps) and TX ready into the posted queue's release
       registers (+202 ps), which synthesis folded into the overflow share's adder. With
       both fixed, unchanged logic of the error requests came out at +65 ps in the next
       run, and the release select, now after the registers, left the path into the receive
       credits' adders at +171 ps.
     - medium
     - The time counts in two 16-bit halves, with the upper half's successor kept in a
       register. The posted queue registers both release outcomes, and the receive credits
       form their sums for each and pick with the registered retirement flag before their
       own registers. The segment lookup's valid bit loads in every cycle, which takes the
       parser's late pop off its select. Synthesis builds under 235 ps of extra setup
       uncertainty and reports against the SDC as written.
     - ``make synth`` of both builds, ``ctrl_unit_regs`` across a ``TIME_US`` wrap with the
       checker's ``a_time_step`` and ``a_time_high_next``, ``unit_credit_*`` with random
       retirement flags, ``make formal`` (``credit_iso``, ``pq_order``, ``pq_progress``) and
       the mutant rows of the three files.
   * - RF21
     - The specification's corner cases had no exact cover point. The remap point saw a read
       open during the drain rather than one half completed at the request, the tag reuse
       point could not tell a tag freed by a timeout from one freed by a flush, the timeout
       point could not tell whether the completion was the piece's last, and the one-way
       entry and MPS cases had no point of their own. A test could pass without reaching its
       case.
     - medium
     - Exact points ``timeout_tie_last_cpl``, ``remap_half_completed``,
       ``reuse_after_timeout_stale_cpl``, ``reuse_after_timeout_first_cpl``,
       ``oneway_entry_reads_open``, ``mps_shrink_commit_queued`` and
       ``deferred_flush_expiry``, each also counted for a directed test that fails when its
       count stays zero and checks the outcome against the model.
     - ``top_timeout_tie_last_cpl_*``, ``top_remap_half_completed_*``,
       ``top_reuse_after_timeout_*``, ``top_oneway_entry_reads_open_*``,
       ``top_mps_shrink_commit_queued_*``, ``top_rf19_*`` and ``make coverage``.
   * - RF22
     - ``unit_xlate_1`` and ``unit_splitter_dead_2`` failed under Verilator only, because
       their random stimulus missed a case that their own checks require (a write of a
       sender without queue room, and a Bus Master Enable drop on a single-DW rest). The
       splitter test also failed in the simulator on seeds 3, 20 and 34 of 1 to 40.
     - low
     - The translator test ends with two phases that send every outcome of such a write.
       The splitter test, from halfway, lowers a 4 KB MRRS, shapes reads and forces the drop
       when its draws gave none.
     - Both tests under both simulators, and seed sweeps (splitter 1 to 40, translator 1 to
       30) under each.
   * - RF23
     - The reference model predicted no audit records, so each audit test worked out its
       expected records from the TLPs it sent and, for a completion timeout, from the read
       pieces it saw on TX.
       The model also refused a legitimate timeout of a piece whose timeout window had opened
       before containment landed.
     - medium
     - The model predicts every record, with its fields and its order within each source,
       and the audit tests check what they pop against it. A timeout racing containment is
       accepted, with its count, report and record optional.
     - ``top_dr10_1``, ``top_audit_*``, ``top_contain_causes_*``,
       ``top_contain_more_causes_*`` and the model's self-test with planted audit faults.
   * - RF24
     - A link partner that sent more non-posted requests than its credits allowed was not
       caught. During a commit, a request that found the commit hold's FIFO full was decided
       at once under the old set. While a commit entered one-way mode, such a read could
       reach a read path after the flip had read it empty, so the flip went ahead with a read
       in flight, and what came back for it after the flip depended on the receiver. In
       two-way mode the read path's non-posted queue could be overrun.
     - high
     - The receive credits count the non-posted credits the port holds and answer the parser
       at the start beat from registered flags. A request beyond the advertised credits is a
       Receiver Overflow on every port and in every mode. It carries a record bit of its own,
       passes the hold at once, gets no completion, is reported, counted and logged, enters
       containment, and its credits are released three cycles after its start beat. The
       hold's checker asserts that no request to hold finds its FIFO full.
     - ``top_np_overflow_1`` and ``top_np_overflow_2`` (two-way mode and a commit entering
       one-way mode), the credit and parser unit tests, the credit checker's ``a_np_room``
       and ``a_np_follows``, the hold checker's ``a_room_to_hold``, the proofs
       ``credit_iso``, ``xlate_host``, ``xlate_secure``, ``roles_host``, ``roles_secure`` and
       ``commit_entry``, and ``make formal-cone``.
   * - RF25
     - The isolation runs reached none of the places where the formal argument had open cuts.
       Every run entered the mode with both read paths idle, no tag in quarantine and no
       completion from the sender afterwards, and the receivers diverged 3000 cycles after
       the flip. A dependence of the sender's outputs on the receiver's reset, containment,
       completions or configuration in the read paths or in the sender's egress around the
       flip could not show.
     - medium
     - A read bench (isolation variants 8 to 15) with reads in flight both ways at the entry,
       timeouts just before the flip that leave tags in quarantine, receivers that diverge at
       the flip itself, and the sender's stale, unused-tag, malformed and poisoned
       completions after it. The receivers reset, contain, complete unexpectedly, change
       their configuration, flood or hold at the same 24 cycles, half of them on a beat of
       the sender's completion, and around a commit that stays in the mode. Every case is
       counted, and a zero count fails the run.
     - ``make isolation`` (32 runs) and ``make isolation-seeds`` (seeds 2 to 21, 640 runs),
       no difference.
   * - DR15
     - A secure-side requester with 10-Bit Tag Requester Enable reads through a window with
       tag 2A5h. The bridge carried eight bits of the tag and returned its completion with
       tag 0A5h, which the requester drops, so the read times out there. Functions of
       16 GT/s links must be 10-bit tag completers.
     - high
     - All ten bits of the requester's tag are carried through the parser, the translator,
       the commit hold, the non-posted queue, the tracker's return fields, the local
       completer and BAR0 reads, and the builder puts T9 and T8 back into DW0 of every
       completion. A completion received with T9 or T8 set belongs to no piece, because the
       bridge issues 8-bit tags, and is unexpected.
     - ``top_tag_reads_*`` (reads through both windows with tags of every Tag[9:8] class),
       ``top_tag_local_*`` (UR, CA, CplLk and BAR0 answers), ``top_tag_read_status_*``
       (UR and CA passed on and the bridge's CA after a timeout), ``top_tag_alias_*``
       (copies of a piece's completions with T9 or T8 set), the unit benches of the
       parser, translator, builder, splitter and read path with tags of every class, and the
       model's self-test.
   * - DR16
     - Extended Tag Field Enable clear at port Y. The pool handed out tags up to 255, where
       only 0 to 31 are allowed. When the enable cleared while a piece with tag 40h waited at
       the arbiter for non-posted credits, the offer left with that tag once credits came.
     - medium
     - The enable is a config shadow input per port. The pool keeps a free list for 0 to 31
       and one for 32 to 255, and its quarantine returns each tag to its own list. The enable
       is sampled per piece, and an offer whose tag it no longer allows is withdrawn as for
       Bus Master Enable and offered again with an allowed tag. Tags already issued stay
       valid. The part of this finding about 8-bit and 10-bit tags live together belongs to
       the 10-bit requester and is not built.
     - ``top_ext_tag_toggle_*`` (the enable dropped under read traffic on each port with
       pieces waiting for credits), ``top_ext_tag_live16_*``, the tag checker on each port
       of the top-level testbench, ``read_path_ext_tag_*``, ``unit_splitter_ext_tag_*``, the
       proof ``tag_pool`` with both classes, the proof ``splitter_tag_class`` of the
       withdrawal, and the cover point ``offer_withdrawn_ext_tag``.
   * - DR17
     - With as many live pieces as tags (256 on 256, or 32 on 32 with the enable clear), a
       containment or a reset of Y quarantined every tag, and every window's reads waited a
       whole timeout period (up to 50 ms) for a tag.
     - medium
     - Live pieces are capped at half the tags of the class in use, 16 with the enable clear
       and 128 with it set, so a flush of every live piece leaves half the tags free. The
       cap of 512 on the 768 ten-bit tags comes with the 512-piece tracker, not built yet.
     - ``top_ext_tag_containment_*`` and ``top_ext_tag_reset_y_*`` (a flush with 16 pieces
       live and the enable clear, and with 128 and the enable set, then new reads that must
       issue on free tags within a bound far inside the quarantine), ``top_ext_tag_live16_*``
       and the proofs ``ring_space`` and ``splitter_tag_class``.
   * - DR13
     - Ring entry 5 of a 512-piece tracker held a 64-byte read that received its data. 512
       pieces later a 128-byte read reuses entry 5, and intake reads 64 bytes received from
       the word its last commit wrote, takes the 128-byte completion for an overrun, drops
       it and later times the read out. One RAM copy of the commit fields also cannot serve
       intake and the return head in one cycle.
     - high
     - The fields that intake's commit writes sit in RAMs written only by the commit, one
       copy per reader. A flag per entry in flops, set at issue and cleared by the entry's
       first commit, makes every reader use the initial values while it is set.
     - ``make model``: the cycle model of the planned 512-piece pipeline
       (``ipn_tracker512.m``) passes, and with the fresh flag ignored it fails on the
       reuse case (``dv/tests/cases/model_reuse_fresh.txt``). The 512-piece tracker is not
       built yet, so its unit and top-level tests (Protocol models, the tests for the
       512-piece tracker) do not exist yet.
   * - DR14
     - After an idle gap longer than the timeout, the timeout walker of a 512-piece tracker
       reads entry w from its RAM in the cycle the issue writes it, sees the new waiting flag
       with the old occupant's issue time, and times the new read out one cycle after issue.
     - high
     - A reader takes a RAM word only once the write that made it is older than the read,
       and otherwise a forward of the written word (an issue's time is the current time),
       for the issue and the commit copies alike.
     - ``make model``: with the issue forward removed the cycle model fails on the walker
       case (``model_walker_issue_cycle.txt``), and with the commit forward removed on the
       return head case (``model_head_commit_cycle.txt``). The top-level test of single reads
       spaced wider than the timeout comes with the 512-piece tracker, which is not built
       yet.
   * - DR18
     - A port wrote an MSI-X vector's mask bit while its data toward the other port waited
       for credits, so the table write queued behind the data, and then unmasked the
       vector's doorbell in ``DB_MASK`` with its ``DB_STATUS`` bit set. The unmask took
       effect when decided, ahead of the mask write, and an MSI-X write left that should
       have set the PBA bit.
     - high
     - Every register write of a port (``DB_STATUS``, ``DB_MASK``, scratchpads and MSI-X
       table) travels as a record in the port's own posted queue and takes effect at the
       head, so a port's register writes keep their arrival order.
     - ``top_msix_unmask_order_1`` (both directions: the unmask leaves the event in the PBA,
       and one MSI-X write follows the vector's unmask).
   * - DR19
     - The secure side programmed its own MSI-X table while the host port was held in reset.
       The queue toward the host is flushed in every cycle of that reset, so every table
       write was lost and counted nowhere.
     - high
     - A register write decided while its queue is flushed by the other port's reset has
       nothing ahead of it and takes effect when decided. DR27 extends this to the writes
       already queued when that reset starts.
     - ``top_msix_entry_flushed_1`` (both directions: table writes during the other port's
       reset take effect, and the MSI-X write after it uses the new entry).
   * - DR20
     - While a commit entered one-way mode, the new sender wrote ``SCRATCH0`` = 1, queued
       behind its data, and then ``SCRATCH0`` = 2, which took effect at once because the
       filter was up. The queued write then reached the head and left 1 in the scratchpad.
     - high
     - Before the flip, a port's register write takes effect when decided only when nothing
       of its port is ahead in its queue, so the first write waits behind the data and the
       second behind the first (DR26 replaced the earlier fix, which applied the second
       write once no register write of the port was queued).
     - ``top_scratch_oneway_entry_1`` and ``_2`` (each port as the new sender: after the
       flip it reads 2).
   * - DR21
     - A scratchpad write of the sender entered translation two cycles before the flip into
       one-way mode and was decided after it under the old set. It became a record behind
       the sender's data, so the sender's next BAR0 read waited for the receiver's credits
       and the isolation property failed.
     - high
     - A register write takes effect when decided if the live set, not the copy the TLP
       sampled, has one-way mode on. No register record is written into a posted queue or
       retires from one while one-way mode is live.
     - The bound checker of the top level (no register record while one-way mode is live),
       the proofs ``pq_registers`` and ``roles_*`` with their planted faults, the
       structural check of ``make formal``, and ``make isolation``.
   * - DR22
     - The secure side wrote data toward the host and then a scratchpad, and the host's
       partner withheld its posted credits. Every later BAR0 read of the secure side waited
       for that data to leave the host port, and the secure side's later local completions
       waited behind the read. A read also waits for the data ahead of it when the port's
       only queued register write came after it, because the local completer looks at the
       queue's pending flag and not at the writes before the read's stamp.
     - medium
     - None. A read does not pass its own port's posted writes (PCI Express Base
       Specification, section 2.4.1), so a register value must not be returned before the
       egress has started the last piece of every write ahead of it. The wait ends then or
       when they are discarded, and a longer wait never returns an older value.
     - ``top_scratch_order_*`` (the read completes only after the data left), the proof
       ``bar0_read_wait``, and a known issue of the README.
   * - DR23
     - A producer's data write was dropped by rule 6 or discarded at egress (the other
       port's Bus Master Enable clear), and its scratchpad flag then took effect. The
       ordering rule for BAR0 read completions, read literally, waited for a write that
       never leaves.
     - medium
     - The ordering rule counts only the writes ahead of the flag that were neither dropped
       nor discarded. In one-way mode the sender's writes take effect when decided, so a
       flag may stand without its data there, as the specification says.
     - The reference model's check of every BAR0 read and its completion order, in
       ``top_scratch_order_reset_1`` and the doorbell and one-way tests.
   * - DR24
     - "Executes only once every write of X that arrived before it has taken effect" never
       holds for a write that was dropped or discarded, so a literal reading hangs the read.
     - low
     - The read executes once every earlier register write of its port has taken effect or
       been discarded.
     - ``top_scratch_order_reset_1`` (reads after a reset discarded the queued write).
   * - DR25
     - A register record reached the head of its queue in the first cycle of a reset of
       either port, and the specification did not say whether it takes effect.
     - low
     - It does not take effect at the head, as a ring does not: a record takes effect there
       only if it reached the head before the first cycle of the reset. At a reset of the
       other port the walk of DR27 then applies it, unless it is a scratchpad write.
     - The proof ``pq_order`` (``a_drop_no_retire``, ``a_drop_no_head_register`` and
       ``a_drop_no_ring``: nothing retires, no register write leaves the head and no ring
       sets bits while the queue drops) and the same assertions in the posted queue's
       checker, which ``top_doorbell_reset_host_1`` and ``top_doorbell_reset_secure_1``
       trip when a retirement during the drop is planted.
   * - DR26
     - During the first phase of a commit entering one-way mode, the host wrote 64 bytes
       toward the secure side, which waited for credits, and then ``SCRATCH10``. The write
       took effect when decided, because no register write of the host was queued, the host
       port was reset, and the data was discarded while the scratchpad kept the new value.
     - high
     - A register write in that phase takes effect when decided only if nothing of its port
       (no write, ring or register write) is queued or on its way, and otherwise waits in
       the queue, so a reset of the port discards it with the data. The flip waits for the
       new sender's register writes, and the receiver's cannot hold it, because its writes
       toward the sender are dropped, so its queue stays clear once it is.
     - ``top_scratch_oneway_entry_reset_1`` and ``_2``, ``top_scratch_oneway_behind_data_*``
       and ``top_scratch_oneway_behind_data_reset_*`` (both ports as the sender), the
       translator's checker (``a_registers_now_rule``) and unit bench.
   * - DR27
     - The host wrote an MSI-X entry and ``DB_MASK`` behind data that waited for the secure
       side's credits, and the secure port was reset. The flush dropped the register records
       with the data, so the host's own vector kept its old message data and mask with no
       count, record or error. A ``DB_STATUS`` clear was lost the same way.
     - high
     - After a reset of the egress port alone, the queue walks the flushed records at one
       per cycle and applies the writer's writes to its own ``DB_STATUS``, ``DB_MASK`` and
       MSI-X table in arrival order. A scratchpad write that waited when a reset of either
       port started is discarded, because the data ahead of it went toward the reset port
       (DR30 keeps those that start later). A BAR0 read does not settle on its stamp while
       the walk runs.
     - ``top_reg_reset_filed_*``, ``_status_clear_*``, ``_order_*``, ``_scratch_*``,
       ``_bound_*`` and ``_own_*`` (both ports as the writer), ``top_msix_entry_reset_1``,
       ``builder_random_*``, the bounded proof ``pq_walk`` and the posted queue checker's
       ``a_register_in_order``, ``a_register_none_lost`` and ``a_walk_*``, and
       ``a_read_after_register`` in ``bar0_read_wait``.
   * - DR28
     - A sender's register write that found no room in its queue in one-way mode had no
       record and took effect when decided. Decided just after the flip of a commit leaving
       the mode, it passed an earlier write of the same port that had room and had become a
       record under the new live set.
     - medium
     - The parser keeps the port's role at the start beat in the record, and a write whose
       start beat arrived while its port was the live sender takes effect when decided,
       with or without room. Start beats and decisions come in arrival order, so the first
       write that waits in the queue again comes after every write applied at once.
     - The translator's checker (``a_registers_now_rule``) and unit bench (a write with the
       sender bit takes effect now), the parser's bench (the bit is the role at the start
       beat), and ``top_oneway_exit_scratch_1`` to ``_6``, whose final values are right but
       which cannot show that a write was decided after the flip.
   * - DR29
     - With writes of the new sender kept in order, a BAR0 write of the sender decided in
       the two cycles between the flip condition and the flip became a register record
       behind its data under the old live set, and stayed queued while the mode was live.
     - high
     - The flip condition also waits until no posted BAR0 write of the new sender is in the
       translator's last three stages. A sender that kept register writes queued behind
       held data, or sent BAR0 writes often enough, could then delay its own entry, which
       DR32 repairs.
     - The top-level checker (``a_sender_clear_at_flip`` and no register record pending
       while the mode is live), the translator's unit bench (``bar0_write_pending`` over
       exactly three stages), ``top_scratch_oneway_behind_data_1`` and ``_2`` (the commit
       stays busy while the write waits), and ``top_commit_random_oneway_1`` and
       ``top_perf_reconfig_oneway`` (entries and exits under traffic with register writes,
       ``make perf-reconfig-oneway``).
   * - DR30
     - The host wrote ``SCRATCH6`` ten cycles into a 120-cycle reset of the secure port,
       with nothing of its own queued toward the secure side. The queue drops for the whole
       reset, so the write's entry was flushed and the walk, or the late record, discarded
       it as a flushed scratchpad write. Both ports then read the old value, although a
       posted write to a function's own registers has no way to be dropped without an
       error.
     - high
     - Only a scratchpad write that waited when a reset started is discarded: its start
       beat came in the reset's first cycle or before and it had not taken effect. Each
       entry carries a flag, cleared at the first cycle of a reset of the egress port and
       set by a later allocation, and the walk and the late record keep a scratchpad write
       whose flag is set, in order with the port's other register writes.
     - ``top_reg_reset_scratch_kept_*`` (10 and 60 cycles into the reset),
       ``_scratch_edge_*`` (start beats around the first cycle), ``_scratch_order_*`` and
       ``_scratch_random_*`` with ``top_no_read_reg_reset_scratch_random_1``, both ports as
       the writer, the posted queue checker (``a_fresh_flags``,
       ``a_scratchpad_kept_fresh``) and the egress bench (``builder_random_*``), the top
       checker's register-order model, the proof ``pq_walk`` and the cover points
       ``register_walk_scratch_kept`` and ``register_late_scratch_kept``.
   * - DR31
     - The secure partner withheld its posted credits while the host filled the queue with
       64-byte writes and a ``DB_MASK`` write, and the secure port was reset for four
       cycles. A 64-byte write sent ten cycles after the reset left 58 cycles after its start
       beat, because the prefetch waited for the whole walk of the 64 flushed entries.
     - medium
     - While the walk reads the header RAM, the prefetch takes the record written for its
       next entry from the write port. A register write or ring at the head waits for the
       walk, and a forwarded write waits only while the walk holds a register write that
       started after the reset's first cycle, so no write passes an earlier register write of
       its port. A forwarded write queued behind a register write that waits for the walk
       still waits with it, which the specification states and the README lists.
     - ``top_reg_reset_first_write_*`` (worst 15 cycles from start beat to header, against
       58 before), ``top_reg_reset_write_behind_*`` (a write behind a register write that
       waits for the walk keeps its order and bound), the posted queue checker (``a_bypass_in_walk``,
       ``a_prefetch_record``, ``a_walk_holds_register``, ``a_fresh_holds_forward``), the
       egress bench (a forwarded write with nothing ahead reaches the head within 3 cycles,
       also during a walk), the proofs ``pq_order`` and ``pq_walk``, and the cover points
       ``posted_queue_fetch_bypass``, ``register_head_walk_held`` and
       ``forward_head_walk_held``.
   * - DR32
     - With both TX streams ready in 9 of 10 cycles, the host sent 256-byte writes toward
       the secure side as fast as its credits allowed and wrote its ``DB_MASK`` every 200
       cycles, and a commit made it the one-way sender. One of its mask writes was always
       queued behind its data, so the commit went live only 4,831 cycles after ``COMMIT``,
       once its traffic had stopped. A mask write in every fourth cycle with no other
       traffic held it for 3,511 cycles.
     - high
     - Once the sequencer is in its copy step and only the new sender's own register writes
       keep the flip waiting, it holds the sender's RX stream (``s_*_rx_ready`` low, no beat
       taken) until the flip step. The sender's queue drains at the receiver's pace with
       nothing added, and the flip follows. The flip condition is unchanged, so register
       writes keep their order with the port's posted writes up to the flip, and the hold
       ends before the mode is live. The hold starts only between TLPs: a first version
       stopped a TLP between its beats, whose record then never came, so the queue and the
       flip waited for ever (found by ``top_mode_reset_random`` on seed 30).
     - ``top_oneway_entry_traffic_1`` and ``_2`` (live 570 cycles after ``COMMIT``, the RX
       stream held for 399), ``top_oneway_entry_mask_stream_1`` to ``_10`` (a mask write in
       every 1st, 3rd, 4th, 5th or 6th cycle, live within 185 cycles), both ports as the
       sender, the port checker's ``rx_ready_out_of_reset`` (ready low only while such a
       commit is pending), the control bench's hold monitor (``ctrl_unit_*``), the proofs
       ``commit_entry``, the structural check of ``make formal``, the parser's checker and
       bench (the hold waits for a started TLP's end beat), ``top_mode_reset_random_*``,
       ``make isolation`` and ``make perf-reconfig-oneway``.
