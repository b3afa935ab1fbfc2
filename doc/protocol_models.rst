Protocol models
===============

The ordering, tracker and commit rules of the bridge were model-checked in Murphi before
the read-path RTL was written, and both models were brought up to the read path and the
commit sequencer as built and checked again. There are two models in ``dv/murphi``. The
message model (``ipn_order.m``) follows TLPs between the two link partners and the bridge's
queues. The cycle model (``ipn_tracker_pipe.m``) follows one read path clock by clock. Both
are checked exhaustively by rumur, and ``make model`` runs them through
``dv/murphi/run_models.sh``, which builds into ``build/models/``.

Message model
-------------

The model has two ports (host and secure), each with a link partner that can issue one
posted write, one memory read and one BAR0 register read, in any order and to either side.
The read is cut into two pieces, and each piece takes one of the two tags. The completer
answers a piece with data, with UR, or late. Only a late answer can run into the single
timeout. Management can request one commit, which is either an ordinary map change or
entry into one-way mode with either port as the sender.

Each partner sends on one in-order link, so a posted write that waits for credit also holds
back every completion behind it, as a partner that keeps its own P-before-Cpl order does.
The bridge keeps a posted queue toward each port with arrival numbers and a retire counter
per source port. Reads, completions and register read completions carry stamps and leave
only when the retire counter has reached their stamp. A TLP that the bridge does not expect
in its current state (a completion from a port that was sent no read, a read nobody issued)
stops the run with an error.

The checks are:

- nothing passes a posted write: a read piece, a forwarded completion or a register read
  completion must not reach its partner before a posted write that was ahead of it, and read
  data must not be older than a write sent ahead of the read;
- every original read gets exactly one outcome, and nothing arrives for it after the outcome;
- a tag is busy exactly while its piece holds data or waits for it;
- in one-way mode, no forwarded completion crosses the bridge, and the sender has no read
  in the tracker and no forwarded posted write queued toward it;
- no deadlock (``--deadlock-detection stuck``), and from every state all traffic can still
  finish (a liveness property).

The map change itself is abstract. Completions route home through the tracker and never
consult the window set, so the model only needs the hold, the drain and the flip. As in
``ipn_np_hold``, a read that arrives during the drain waits until the flip, and a register
read that arrives behind it from the same port waits too, because every later non-posted
request of a port queues behind a held one. The held register read keeps the stamp it
arrived with and is answered after the flip.

Cycle model
-----------

The cycle model fires one rule per clock cycle and follows the read path as it is built
(``ipn_tracker``, ``ipn_cpl_intake``, ``ipn_cpl_timeout`` and ``ipn_cpl_return``). Its inputs
for a cycle are the beat on the completer's RX stream (idle, a start beat for a tag, or the
next beat of the current completion), the parser's record of the oldest completion still
without one, the timer expiry, the requester's TX ready, the splitter's allocation grant and
the end of a quarantine period. It has a ring of 3 entries, 2 tags, 4 granules and 2 original
requests. Bytes are counted in units of 64 bytes (one row), so a granule is one unit, the
128-byte completion boundary is two units and Max Read Request Size is two units. The first
request is 192 bytes at offset 64 (two pieces). The second is one of three shapes: 64 bytes
at offset 64, 128 bytes aligned, or 192 bytes at offset 64, and ``run_models.sh`` checks
each shape in a run of its own.

The model has the stages, tables and stalls of the built pipeline:

- A start beat looks its tag up in the tag map. The lookup reads the map as it was at the
  start of that cycle, and a commit or a timeout clears the map entry, and returns the tag
  to its pool, one cycle after it frees the tag.
- In stage 2 a start beat is checked against the bytes its entry still expects, counting the
  completions of the same entry that wait for their records as if they had passed. The
  completion then joins the list of contexts, and its data is written to the buffer as each
  beat passes stage 2 if the check passed.
- The oldest context commits once its record has arrived and its last beat has passed, so
  entries change state in completion order. The commit checks again that the entry still
  waits with the same tag at the same offset.
- A failure (UR, or a timeout) marks its request as ended one cycle later. The splitter
  issues no further piece of an ended request, and a piece issued in the cycle of the mark
  inherits it.
- The timeout walker steps over the ring entries that no longer hold a tag and stops at the
  oldest one that does. A timeout needs the walker on that entry for three cycles. It is held
  off while a completion of the entry is anywhere between its start beat and its commit, and
  in a cycle where a commit fails a request.
- The return engine works from the state of the cycle before. It sends data first, and once
  the request has ended it sends the request's status at the first piece whose data cannot be
  sent, without waiting for data still in flight. After the outcome the rest of the request
  closes quietly, each piece once its tag is free.
- An entry retires at the ring head only when it is closed, the builder has read all its rows
  (in a cycle with TX ready) and its tag is free. Its granules and its ring slot are freed
  there, so a tag can be reused by a new entry while the entry that held it waits to retire.

The checks are exactly one outcome per original request, data in address order and from
the right request, partial completions ending on a 128-byte boundary, the timeout taking
the oldest entry that holds a tag, no completion lost that was legal when its start beat
arrived, each tag in exactly one of the pool, the quarantine FIFO, a free on its way to the
pool and an entry, the ring holding exactly the granules of its entries, no context with
data in flight toward a retired entry, and the liveness property that every request can
still end with an empty ring.

Decisions
---------

The models needed these rules, which the specification should adopt:

1. When the end beat of a piece's last completion and that piece's timeout fall in the same
   cycle, the intake commits first and the completion wins. The timeout then finds the piece
   complete and does nothing. Both orders were checked and each gives exactly one outcome.
   We chose intake first because the data is already in the buffer.
2. One-way entry flips only after both trackers are empty, that is, every completion has
   been sent and every orphan has retired. Only then are the newly blocked side's posted
   writes held and the posted queue toward the sender drained.
3. An overflow-dropped posted TLP takes no arrival number and retires nothing. It does not
   enter the posted header queue at all, unlike a skip record.
4. Posted writes are never held during the read drain of a commit (DR1).
5. Pieces of an ended request keep their tag and granules until their own completion or
   timeout, and their completions are accepted and discarded without a log (DR12). The
   splitter does not issue a piece of a request that has already ended.
6. A UR or CA from the completer frees the tag at once. Only a piece that ended without its
   completion (timeout) sends its tag through quarantine.
7. A data beat is written only while its piece is live and not timed out, and the end beat
   checks this again before it commits.
8. When the ring head retires past the timeout pointer, the pointer moves to the head.
   With the ring empty, the pointer rests at the head.

The built design keeps these rules in a wider form. Rule 1 holds from the cycle a
completion's start beat reaches intake until its commit: the timeout walker does not take
an entry while any completion of it is in flight. Rule 8 is kept by the walker, which steps
over ring entries rather than granules and moves to the new head when its entry retires.
Rule 7 holds because an entry keeps its granules until it retires, and it retires only once
its tag is free, that is after the commit of its last completion or its timeout.

Counterexamples
---------------

Every weaker rule can be selected on the script, and each such run is expected to fail.
The default run checks the rules as specified. Each counterexample is written up as a
directed test input in ``dv/tests/cases``.

.. list-table::
   :header-rows: 1

   * - Option
     - Model
     - What fails
     - Case file
   * - ``--weak-drain``
     - message
     - One-way entry that counts a read drained when its data has arrived flips with the data
       still in the sender's return engine, so the sender receives a completion after the flip.
       With two threads the run reports either the one-way invariant or the completion
       crossing the bridge, whichever state is reached first.
     - ``model_oneway_weak_drain.txt``
   * - ``--weak-overflow``
     - message
     - An overflow drop that takes an arrival number leaves the receiver's register read
       completion waiting on its stamp for ever (deadlock).
     - ``model_overflow_stamp.txt``
   * - ``--hold-posted``
     - message
     - Holding posted writes during a map-change drain stops the completer's completions
       behind its own write, so the drain never ends (deadlock).
     - ``model_commit_posted_hold.txt``
   * - ``--retire-orphans``
     - message
     - Retiring the other pieces when the first returns UR makes the second piece's own
       completion an unexpected completion.
     - ``model_orphan_retire.txt``
   * - ``--no-quarantine``
     - cycle
     - A tag freed at its timeout is reused, the late completion matches the new piece, and
       the requester receives another request's data.
     - ``model_tag_reuse_no_quarantine.txt``
   * - ``--rcb-64``
     - cycle
     - The return engine sends a partial completion that ends on a 64-byte boundary.
     - ``model_rcb_64.txt``
   * - ``--no-walk-busy``
     - cycle
     - The walker may time out an entry whose completion is in intake. A completion that
       commits in the cycle of the timeout frees the tag while the timeout sends it to
       quarantine, so the tag is in the pool and in quarantine at once.
     - ``model_timeout_in_intake.txt``

The earlier ``--no-pointer-clamp`` option is gone. The walker now counts its place from the
ring head, as the built walker does when its entry retires, so it cannot fall behind the head.

Also found while the cycle model was written: a quarantine period that ends while a
completion on that tag is still arriving lets its remaining beats write into the piece that
reuses the tag. A quarantine period (at least 50 us) is far longer than any TLP on the link,
so the model assumes that no quarantine ends during a completion on its own tag, and that no
completion arrives later than one quarantine period after its piece timed out.

What the models leave out
-------------------------

Neither model has Relaxed Ordering, poison, containment, port resets, leaving one-way mode
or the pacer. The message model has no window contents, no splitting of a piece into several
completions and no tag reuse, which the cycle model covers. Timer expiry is free in both
models, so a timeout can fire at any cycle once it is allowed. In the message model only a
completer that answers late can time out, because a timeout that also rescues a stalled
drain would hide DR1. The commit sequencer's fixed waits (the 16 cycles before the drain, the
8 cycles before the segment copy, the two cycles before the hold drops) are left out of the
message model, which moves from hold to drain to flip in single steps.

The cycle model leaves out these parts of the built read path:

- dead entries, flushes by containment or a reset, poisoned and malformed completions, and
  the stamps of completions;
- an MPS limit separate from the completion boundary (both are two units);
- sizes: 3 ring entries, 2 tags, 4 granules, 2 requests of which the first is always the
  192-byte one, and at most 2 completions between their start beat and their commit, where
  the built list holds eight;
- the timing of the piece read in stage 1. The model checks a start beat in stage 2 against
  the entry as it is at the start of that cycle, and the RTL's forwarding of a commit in the
  cycle before is not modelled;
- the piece index that a tag map entry keeps after it is cleared. The model clears it, so a
  lookup that misses never holds the walker off, which in the RTL only delays a timeout;
- the builder's row FIFO. The builder finishes the rows of the oldest closed entry in any
  cycle with TX ready;
- backpressure in the run with two long requests, where TX is ready whenever the return
  engine or the builder has work. With backpressure that run took 587,594 states together
  with the other two shapes and 11 min 34 s on one thread, past the five-minute limit of a
  run, so it was cut down. The runs with a short or an aligned second request keep it.

Results
-------

Measured with ``make model`` (``dv/murphi/run_models.sh`` with no arguments) on 2 threads,
against the read path and commit sequencer as built:

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
   * - message model
     - 226,181
     - 775,512
     - 6 s
   * - cycle model, second request short
     - 122,008
     - 1,071,402
     - 118 s
   * - cycle model, second request aligned
     - 116,913
     - 1,167,582
     - 134 s
   * - cycle model, second request long, TX always ready
     - 64,634
     - 381,338
     - 43 s

Every run passed, and no counterexample came up against the built pipeline. The whole
target, with code generation and C compilation, took 7 min 50 s. Each of the seven options
in the counterexample table was also run and failed as described, the message-model ones
within 1 s and the cycle-model ones within 33 s of checking. The cycle model with every shape
and backpressure in one run also passed, on one thread (587,594 states, 5,546,306 rules
fired, 11 min 34 s).
