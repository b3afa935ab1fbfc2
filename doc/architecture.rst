Ipatinga-NTB architecture
=========================

The bridge sits between two PCIe controllers, each of which makes its side of the bridge
look like an ordinary endpoint. A TLP that crosses is received by one endpoint and sent
again by the other, so nothing of the requester's identity reaches the far side: the
address is translated through a window, the requester ID becomes the bridge's own on the
egress port, and reads get a proxy tag. The two directions, host to secure (H to S) and
secure to host (S to H), are built from the same units. One clock of 425 MHz runs
everything, so there are no clock crossings.

.. code-block:: text

    port H RX -> parser H -> xlate H --> posted queue H>S ------------> egress S -> port S TX
                    |          |    \--> non-posted queue H>S --------/   ^   ^
                    |          \-----> local completer H -> egress H      |   |
                    \-> completion intake of tracker S>H                  |   |
                                 tracker S>H return engine ---------------+   |
                                 local completer S ---------------------------+
    (and the mirror image for port S RX)
    control registers and commit, error unit and audit log: reach every unit above

This document explains how the design works. The exact behaviour at the ports and
registers is in the interface specification, and the review of the plan is in the design
review table.

Hierarchy
---------

``ipn_top`` instantiates two ``ipn_port`` blocks (host and secure) and two ``ipn_dir``
blocks (H to S and S to H), and keeps only the units that both sides share: the control
registers, the error unit, the scratchpads and the audit log. A port holds everything
that belongs to one endpoint: parser, translator, local completer, receive credits,
doorbells and the egress arbiter and builder. A direction holds the posted queue and the
read path between its ingress port (X) and its egress port (Y). Seen from a port, the
direction its own TLPs travel in is outbound and the other one inbound, so the host
port's outbound signals connect to the ingress side of H to S and its inbound signals to
the egress side of S to H. Completions received on a port go to the inbound direction,
because they answer reads that direction issued, and completions returned to a port come
from its outbound direction.

The top builds both sides in one generate loop (``g_side``). Signals that come in pairs
are arrays indexed by port (0 is the host, 1 the secure side), and a direction takes the
index of its ingress port, so H to S is direction 0. Inside the loop, port ``side`` and
its outbound direction are ``g_side[side].u_port`` and ``g_side[side].u_dir``, and the
other port's signals are read at the index ``Far``. For example, the host port's inbound
posted queue is read from ``head_valid[1]``, which the S to H direction drives.

Ingress
-------

The parser of each port (``ipn_rx_parser``) decodes the header on the start beat and sorts
the TLP into the posted, non-posted or completion stream. It never stalls the RX stream.
Instead, a posted TLP reserves its buffer space at the start beat, and the credits the
bridge advertises are chosen so that every mix of TLPs that fits the credits fits the
buffer. The posted buffer is 256 rows of 64 bytes (16 KB). A data credit is 16 bytes and
the largest payload we accept is 256 bytes, so a posted TLP needs at most four rows and
64 headers with 1024 data credits always fit. This is why the supported Max Payload Size
is 256 bytes: with 512-byte payloads the rows run out before the credits do.

Non-posted requests take no buffer at the start beat, but every queue they later wait in
(the commit hold, the non-posted queue of the read path, the local completer) is sized by
the 32 non-posted header credits. The receive credits (``ipn_rx_credit``) therefore count
the non-posted credits the port holds, every start beat of the class less every release on
the outputs, and keep registered flags of the header count at its limit and of the data
count past its limit, and the free data credits. At a start beat they compare the
request's data credits with these and answer the parser in the same cycle, so the start
beat meets one compare against registers and no adder. A request without room is a
receiver overflow. Its record carries an overflow bit of its own, which lets it pass the
commit hold at once and makes the translator report it and answer nothing. It does not
reuse the entry bit, because for a posted record that bit carries the room of the queue
toward the other side, and the hold of a one-way sender must not read it. The receive
credits release the overflow's credits three cycles after its start beat was on the RX
stream. A one-way sender's count moves only with its own requests and their releases, so
the check needs no exception for it.

The parser writes the payload realigned so that its first DW sits in lane 0 of a row. A
beat can complete up to two rows (the tail of one row and a short last row), while the
payload RAM takes one write per cycle, so the parser keeps one row pending. The average
never exceeds one row per beat, because a TLP has at least as many beats as rows.

Every TLP leaves the parser as one record after its end beat has been checked, so
everything downstream sees a TLP whose length, poison and malformed status are final.
The record FIFOs are a module of their own (``ipn_rx_records``), which takes up to two
records a cycle and pops one. The heads of the request and completion FIFOs sit in
registers of their own, loaded with the entry behind them on a pop, so the translator's
decode and the error unit's request queue start from flops. The parser itself keeps the
header decode, the checks and the payload rows.
Store and forward costs nothing here, because a write has to be in the buffer before
egress can send it anyway.

Both links run at 16 GT/s or more, so the bridge is a 10-bit tag completer. The parser
takes T9 and T8 (DW0 bits 23 and 19) along with Tag[7:0], and the requester's tag keeps
all ten bits (``IPN_REQ_TAG_W``) through the translator and the commit hold, and then
through the local completer, or through the non-posted queue, the splitter, the tracker's
return RAM and the return engine. Every completion header we form puts T9 and T8 back in
DW0, whether the egress sends it or the return engine reports it as the header of a CA it
generated (see Egress for where they are formed). As a requester we issue 8-bit proxy tags
(``IPN_TAG_W``), so forwarded writes, read pieces and MSI-X writes leave with T9 and T8
clear.

Translation and policy
----------------------

``ipn_xlate`` takes at most one record per cycle and decides it by the table in the
interface specification. The checks that read the receiving side (its reset, its Bus
Master Enable, containment) come after the one-way sender check, so a sender's requests
are decided from its own inputs and the management state alone.

A window's size is a power of two and the BAR base is aligned to the BAR size, so "inside
the window" is an equality compare of the address bits above the window size, and the
direct window's translation just replaces those bits with the target base. No adder is
needed. The secure-range check compares 4 KB page numbers, because no TLP crosses a page.
The translator is four stages deep: register the record and sample the epoch, window
compare and translation, secure-range compares, decision. ``ipn_xlate`` decodes the
record and the direct window and carries the record through the stages. Three child
modules do the rest:

====================  ================================================================
Module                Work
====================  ================================================================
``ipn_xlate_lut``     Lookup-table window: BAR4 compare and segment index at entry, the
                      segment table read, and the segment translation in stage 2
``ipn_xlate_ranges``  Secure-range compares on the translated page, in 26-bit halves
                      registered in stage 3 and combined in stage 4
``ipn_xlate_decide``  Rule priority of the decision table and the output registers
====================  ================================================================

Each record carries the epoch bit it sampled as it entered, and reads the live
configuration bank of that epoch. A commit can therefore flip the live bank between any
two records.

Posted path, stamps and ordering
--------------------------------

``ipn_posted_queue`` holds one direction's payload rows and a 64-entry header queue. The
parser allocates the entry and rows at the start beat and gets an arrival number, which
is simply the entry's sequence number. The translator later writes the record into that
entry: a forward record with the translated header, a doorbell marker, a register record
for a BAR0 register write (see `Doorbells, scratchpads and MSI-X`_), or a skip record for
anything dropped or consumed (a refused write, a BAR0 write that took effect at once, a
malformed TLP). Records retire strictly in order at the head. Markers and
register records retire by themselves in one cycle, and forward records retire when the
egress builder has started their last piece.
The retire counter is therefore exact, and it is what the stamps are compared against.
Written records are read ahead into a four-entry FIFO whose head is held in registers of
its own, so the egress split of the head write starts from flops.

A retirement hangs on TX ready, which reaches the queue late in its cycle through the
builder and the arbiter. The head and the FIFO move on it at once, so the next record is
on show in the following cycle, but the counts of the queue take it a cycle later from a
register: the entry count, the retire count, the free rows, the queued credits and the
overflow groups. No counter of the queue is then driven from an input port. For that
one cycle the record still holds its entry and rows, so the queue may refuse room a
cycle longer than needed. A partner that keeps to its credits never sees this, because
the record's credits are released later still. A stamp waits one cycle longer for the
retire count. A drop in the cycle after a retirement leaves that record out of its lump,
because its credits go back with the retirement.

For the one-way entry the queue also counts the records it could still send (forward
records and doorbell markers) and, apart from them, its register records. ``send_empty``
is set when neither is left. A retirement hangs on TX ready, so it reaches both counts a
cycle late from a register, and ``send_empty`` compares each count with the retirement
still on its way. The flag is therefore exact in every cycle. A reset's discard count
takes only the first count, because a discarded register write counts nowhere.

Every forwarded non-posted request and forwarded completion carries a stamp: the arrival
count of the posted queue of its own ingress port when it arrived. Egress lets it go only
when the retire count has reached the stamp, so nothing passes a posted write that
arrived before it. Posted writes are never held back by anything but credits, so they
pass reads and completions freely, as PCIe requires to avoid deadlock. A BAR0 read is
stamped when it executes, against the queue toward its own port. Take a host that writes
a buffer and then a scratchpad flag: if the secure side reads the new flag, the flag was
written after the buffer arrived, so the read's stamp covers the buffer and the
completion leaves only after the buffer has been written into secure memory.

Stamps are 8 bits and the queue holds at most 64 records, so a stamped item is blocked
while its stamp lies between the retire count and the arrival count. An item that waits
for another reason while 256 posted TLPs pass it can be blocked a little longer than
needed, but never released early.

Only a TLP that obtained an entry gets an arrival number. A TLP that found no room
(a receiver overflow in two-way mode, an overflow drop in one-way mode) has no record
that could ever retire, so if it took a number every later stamp would wait for ever.

A receiver overflow still gets its credits back through the queue. The parser passes the
port's one-way role with the allocation, and every TLP without room that does not come
from the one-way sender joins an overflow group, which the queue keeps in a module of its
own (``ipn_overflow_groups``). A group starts with the number of records queued ahead of
it, counts it down as they retire (a cycle late, like the entry count) and is released
through the same release register as the records once nothing is left ahead. Its credits
therefore leave after every earlier record of the direction, as a dropped TLP's record
would. An overflow that finds no group
waiting forms the front group, and later ones gather in the back group, which moves up
when the front one has gone, so a partner that keeps overrunning cannot hold back credits
that are already due. A group shares the release fields with a record retiring in the same cycle and leaves
room for it, so a very large group goes out over several cycles. For example, if the
partner overruns by three writes while 64 records are queued, the first write forms the
front group and the other two the back group, both waiting for those 64 records. The
front group is released two cycles after the last of them has retired and the back
group one cycle later. The one-way sender's TLPs without room never join a group, because
the pacer alone returns the sender's credits.

The queue registers both outcomes of a cycle, with and without a record retiring, and a
flag that tells which one holds. The retirement hangs on TX ready through the builder and
the arbiter, and when it selected in front of the register, synthesis folded the select
into the adder of the group's share and a retiring record's credits, which left that path
with the least slack of the unit. A select right after the registers was no better,
because it then sat in front of the adders of the receive credits. The queue therefore
passes both values and the flag to the receive credits, which pick one after their own
adders.

Egress
------

Each port has an arbiter (``ipn_tx_arbiter``) and a builder (``ipn_tx_builder``). The
arbiter serves the eligible sources round robin. A source is eligible when its stamp
allows it and the partner has the credits for its whole next TLP, checked against the
cumulative limits with the usual modular compare. The builder writes the new header
(3-DW below 4 GB, 4-DW above), places the payload behind it with a DW rotator and sends
TLPs back to back. Writes are split at the egress port's Max Payload Size, sampled at the
start of every piece, and the builder reads Bus Master Enable again before each piece, so
a host that clears it gets nothing more even if writes were already queued.

A 256-byte write with a 4-DW header is 68 DWs, or 5 beats. At 425 MHz that gives
21.8 GB/s of payload per port, against the 14.4 GB/s target and the 15.75 GB/s of a
Gen4 x8 link.

The arbiter of a port has five sources: the posted queue head, the local completer, the
read pieces issued on the port, the completions returned for the port's own reads and the
port's MSI-X writes. The headers of the last three are formed by ``ipn_tx_header`` from
the fields the producers hold, and the arbiter forms the local completer's header itself.
Every credit check starts from registered sums and
limits, so no input reaches the grant through an adder. Two classes have two sources
each (PH and PD for posted writes and MSI-X, CPLH and CPLD for local and returned
completions). For the completions we compute each check a cycle ahead for every outcome
of the current grant (nothing issued, the local completion issued, the returned head
issued) and pick the right one with the registered outcome, so both sources can issue in
consecutive cycles.
MSI-X writes are rare, so they simply wait a cycle after a posted issue, and a posted
candidate rests for two cycles after an MSI-X write.

A completion header is formed in three places: in the arbiter for the local completer
(UR, CA, CplLk and BAR0 reads), in ``ipn_tx_header`` for returned completions, and in the
return engine for the CA header that the error unit and the audit log record. All three
call one function, ``ipn_cpl_header``, which builds the three DWs from the completer and
requester IDs, the status, byte count, lower address, the ten-bit tag, TC, Attr, the length
and the locked flag. Fmt follows the length, the Type follows the locked flag, and BCM is
always zero. DW0 itself comes from ``ipn_first_dw``, which the read pieces and MSI-X writes
use as well. Both functions sit in ``rtl/ipn_tlp_header.vh``, which is included inside the
body of each module that forms headers, since Verilog-2005 has no packages. The file has no
include guard, because a guard would leave every module after the first without the
functions, and their arguments carry a ``field_`` prefix so that they never shadow a name
of the module. The return engine leaves the completer ID of its CA zero, because only Y's
ID reaches the read path.

The posted check is registered as well. The next piece of a write is cut into candidate
registers, the credit check of the candidate is registered in the following cycle, and
the candidate requests from then on. A candidate is therefore checked again whenever it
is formed anew, after its own issue, a retirement or an MSI-X write. Between two
candidates only a refund can move the consumed counters, and it only lowers the need. The
egress MPS is registered where it enters the arbiter, and a candidate cut under an MPS
that has just changed waits for a fresh check. The extra cycle is hidden while the
builder sends a TLP of two or more beats, so it costs throughput only for back-to-back
single-beat writes. The piece is cut twice, once for the write being split and once for
the write at the queue head, and ``write_active_reg`` picks between the two results at
the end. A piece that is not the last one ends at the MPS boundary, so the rest of the
write follows from the room alone.

The arbiter is split into three modules. ``ipn_tx_posted_cut`` cuts the next posted piece,
forms its header and credit sums and holds the candidate registers. ``ipn_tx_cpl_credit``
keeps the CPLH and CPLD consumed counters with their checks for every outcome of the
grant. ``ipn_tx_arbiter`` itself keeps the write being split, the posted, non-posted and
MSI-X credits, the return queue and the grant.

A write retires from the posted queue once its last piece has started and all its rows have
been read, so a write in the builder's slots is still queued. The builder also tells the
queue when a piece of the head write has started, which a reset needs for its discard count
(see `Resets`_). A piece has started once its start beat is on offer, even while TX ready is
low.

A piece is taken in the cycle it is granted, because the tracker starts its timer at
issue. Returned completions and MSI-X writes are accepted into small queues in front of
the arbiter (three entries and one), so their ready never waits for the grant. An accepted
completion keeps its buffer rows until ``rcpl_sent``. A reset of the port drops the
completions it has accepted and not yet reported, so the read path reclaims their rows
with its own reset of that side. The producers check Bus Master Enable before they offer,
but a piece or an MSI-X write offered before it fell may still wait for credits, so the
arbiter also issues neither while Bus Master Enable is clear.

The builder fetches completion data from the completion buffer into its own four-row
FIFO, apart from the posted rows, because a flush of the posted queue must leave
completion data alone. ``rcpl_sent`` is pulsed one cycle after the last row of a
completion has come back from the buffer, in the order the completions were accepted.
A one-beat TLP costs one cycle. An MRd, a Cpl or an MSI-X write carries all it sends in
the command, and a CplD whose data lies in one buffer row takes that row in the cycle it
arrives. A one-beat CplD whose data crosses into a second row takes two cycles, one per
buffer read. For example, every 4-byte read gets back a CplD of one DW, and a stream of
them leaves at one TLP per cycle.

Read path
---------

Reads are translated like writes and wait in a 32-entry non-posted queue per direction.
At the egress port a splitter cuts each read at Max Read Request Size boundaries, and the
tracker of that direction reserves completion space for each piece before it is issued,
because an endpoint advertises infinite completion credits and must never refuse a
completion. The completion buffer is 32 KB in 256-byte granules, used as a ring, so
pieces are allocated and retired in issue order. Each piece also takes a proxy tag, and a
tag-to-granule map finds the piece when a completion arrives. At most 128 pieces are live
per direction.

Completion intake writes data at its offset in the granules, whole 64-byte rows at a
time. The buffer has even and odd row banks, so a one-beat completion that straddles two
rows is written in one cycle. Everything intake and the timeout read (length, offset,
issue time, bytes received, status, flags) is in flops, and the RAM of static fields
(original requester ID, its ten-bit tag, attributes, window, epoch) is read only by the
return engine.

The return engine works at the ring head, in issue order. It builds completions for the
original requester, no larger than that side's MPS and ending only at 128-byte address
boundaries or the end of the request, because the bridge is an endpoint with a read
completion boundary of 128 bytes. The timeout runs on the oldest piece that is still
missing data: every piece has the same timeout, so that piece always expires first.
Containment or a reset of Y flushes every waiting piece, but the flush of a piece waits
for a completion of it whose record has already come, so that completion lands first. The
walker holds off a piece while its flush is pending, also when the flush lands after the
containment or reset has ended, so a flushed piece is never timed out as well.

Every original read ends with exactly one outcome, sent by the return engine: all its
data, the completer's UR or CA, or CA from the bridge after a timeout, containment or a
reset. When a read ends early its remaining pieces become orphans. They keep their tags
and granules until their own completions arrive or time out, and their data is
discarded quietly. Without this, a 16-piece read answered UR on its first piece would
free 15 pieces whose URs then arrive as unexpected completions. A tag whose piece ended
without all its data waits in a quarantine for one timeout period before reuse.

What a read may still return is fixed when it ends. The return engine can reach the
read's pieces long after that, for example when an earlier read ahead of it still waits
for its data, so it cannot judge by what the buffer holds when it gets there. Each piece
therefore has a late flag, set when a completion with data commits to it after its
request was marked ended, the cycle of the mark included, because such a completion came
after the failure. Intake still counts and writes that data, so the piece's later
completions pass their checks, and it reports no poison for it. The snapshot of a late
piece shows nothing arrived, and the engine sends the request's status from where it
stands on that piece, with the byte count still to come and the lower address of the
first byte not returned. We keep one flag rather than a second byte count, so when part
of a piece had arrived before the end and the rest after it, the earlier part is not
returned either. Containment and a reset of Y need no flag, because a flushed piece no
longer waits and its later completions are unexpected.

For example, take a 4-byte read A and then a 256-byte read B cut into B1 and B2 at an
MRRS of 128. B2 is answered UR while A and B1 still wait, and B1's data arrives 100
cycles later, before A's. The engine reaches B1 after A and finds it late, so the
requester gets A's data and one UR for B with byte count 256 and lower address 0.

The tag pool (``ipn_tag_pool``) splits the 256 tags into a short class, 0 to 31, and a
long class, 32 to 255, because Y may use only the short tags while its Extended Tag Field
Enable is clear. Each class hands out tags from a counter after reset and then from a
free FIFO of its own. The quarantine is shared, and a tag that leaves it goes back to the
FIFO of its class. With the enable set, the pool shows a long tag when it has one and a
short tag otherwise. The class it shows is chosen again only at an issue or when that
class runs dry, because a piece on offer must keep its tag while the other class fills
up. When the enable clears, the pool shows a short tag from the cycle the splitter has
registered the bit. The enable also caps the live pieces at half of its class: fewer than
16 with the enable clear and fewer than 128 with it set, counted as ring entries in use,
orphans and dead entries included. After a containment or a reset of Y has flushed every
live piece, half of the class is therefore still free for new reads while the flushed
tags wait out their quarantine. The ring space keeps a registered flag for the short cap
beside its free counts.

Non-posted queue and splitter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ipn_np_queue`` keeps the translated reads of one direction in arrival order, each with
its stamp, window and epoch. An entry is 122 bits, so the 32 entries stay in flops behind
``ipn_ram_1r1w``. The oldest entry is read ahead into the RAM's output register, which is
the head the splitter sees, and only entries written in an earlier cycle are read, so a
read never meets its own write. The queue has no full signal. The 32 non-posted header
credits bound what the requester can send, and a read keeps its credit until it leaves
the splitter. A reset of the requester port (X) empties the queue at once.

``ipn_splitter`` sits at the egress of the completer port (Y). It has a single stage that
holds the piece on offer together with the position in its request that follows the
piece. While the piece is not on offer it is cut again every cycle from its own start, so
the MRRS that counts is the one of two or three cycles before the offer. Once offered, the
piece is held until the arbiter takes it, whatever MRRS does meanwhile. There are two
exceptions. When Bus Master Enable clears, the offer is withdrawn at once, because the
piece may wait at the arbiter for credits and the port must not send a request once the
bit is clear. When Extended Tag Field Enable clears while the piece holds a tag above 31,
or while 16 or more pieces are live, the offer is withdrawn as well. The read does not end
then: the piece is cut again and offered with a short tag once the short class has a tag
and room for it. The splitter registers both bits with the other inputs of the completer
port and passes the registered Extended Tag Field Enable to the tag pool
(``alloc_ext_tag``). The arbiter reads ``piece_valid`` in the cycle it grants. A second
copy of the cutting logic prepares the next piece, either from the rest of the request or
from the queue head, so the arbiter can take one piece per cycle, also across requests.

A piece runs from its start to the next multiple of MRRS or to the end of the request,
whichever comes first. For example, a 600-byte read at 0x1040 with an MRRS of 256 bytes
leaves as 192 bytes at 0x1040, 256 bytes at 0x1100 and 152 bytes at 0x1200. MRRS
encodings 6 and 7 are reserved and we treat them as 4096 bytes. A piece is offered only
when its request's stamp is clear of the posted queue of X toward Y, the tracker shows a
free tag of the allowed class, a free ring slot under the cap of that class and enough
free granules, Y is out of reset, its Bus Master Enable is set and containment is low. The stamp is checked once, when the request reaches
the stage, and stays clear from then on, because the 8-bit counts could wrap past it
later. The piece takes the tag the tracker shows (``alloc_tag``), and the ring entry is
written in the cycle the arbiter takes the piece.

These values go with every ring entry:

=====================  ===================================================================
Field                  Value
=====================  ===================================================================
``alloc_bytes``        byte count of the piece's MRd (a zero-length read counts 1), 0 for
                       a dead entry
``alloc_remaining``    bytes of the request from the piece's first byte to its last
                       enabled byte
``alloc_granules``     ceil(((addr mod 256) + 4 * DWs) / 256), 0 for a dead entry
``alloc_last``         last piece, a dead entry, or a piece taken after its request ended
``alloc_serial``       taken when the request reaches the stage, one more per request
=====================  ===================================================================

A request ends in the splitter in three ways. Its last piece is issued. The tracker names
it on ``end_valid``, and then no further piece of it is offered. Or Y is in reset, its Bus
Master Enable is clear or containment is high when a piece is due, and the splitter
writes one dead entry that stands for the rest of the request. A dead entry carries the
byte address of the first byte not issued, the remaining length and byte enables as an
MRd for the rest would have them, and needs only a free ring slot. It does not wait for
the stamp, because the CA it turns into carries none. A reset of Y or containment ends
every read present at that time, also those still queued, so we count the reads present
in every cycle of it and end that many afterwards, even after a single-cycle reset. In each
of these cases the splitter releases one non-posted header credit to X in the next cycle.
A reset of X drops the queue and the stage without a ring entry or a credit release, and
the tracker orphans the pieces that were already issued.

The tracker must keep three promises for this to work. Its free counts and the tag it
shows change only through our ring entries and its own frees, so a piece on offer keeps
its room. The one exception is a fall of Extended Tag Field Enable, after which the pool
shows a short tag and the splitter withdraws a piece that held a long one. It names on ``end_valid`` only requests that have issued a piece. And it sends only
the first outcome of a request, because a piece already on offer is still issued after
its request ended, and a dead entry can come in the cycle of ``end_valid``.

Completion intake and the tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion's start beat looks its tag up in the tracker's tag map, reads its piece in
the next cycle and is checked in stage 2 against the bytes the piece still expects.
The map is indexed by the low byte of the tag alone. Our proxy tags never set T9 or T8,
so a completion that does belongs to no piece, and stage 1 clears its hit with a flag
taken from the registered start beat. It then fails its check and is reported as
unexpected, even when a live piece holds its low byte (tag 105h while piece 05h waits).
Completions whose parser records have not arrived yet wait in a list of eight contexts,
and the next completion of the same piece is checked as if they had passed. The oldest
context commits once its record is there, so pieces change state in completion order.

Each context keeps the next byte of its piece and the bytes still expected after it, so
only one adder follows the pick of the youngest context of the same piece in stage 2. The
commit writes the state of any of the 128 pieces and is the widest fan-out of the read
path. We keep a copy of the head context in registers of its own, and a live bit for
every context, which is set when the piece still waits and still holds the context's tag.
The live bit is formed when the context is inserted and follows every event that changes
either: a commit that frees the piece, a flush, a timeout release and a new issue into the
same ring entry. The commit therefore reads no piece array before it decides. Its other
inputs are registers too: the head context's valid, end-beat and check flags and the
oldest record's malformed bit each have a copy that is loaded from the next state of the
entry that will be the head, so only the live bit is still picked by the head pointer.

``ipn_cpl_intake`` keeps the context list and the commit, and has three children.
``ipn_cpl_check`` holds stages 1 and 2 (tag lookup, header decode, piece read, the checks
and the placement in the buffer), ``ipn_cpl_records`` the parser records in arrival order,
and ``ipn_cpl_writer`` stage 3, which rotates the beats into the buffer's lanes and writes
the rows to the even and odd banks.

The tracker keeps its free granules and ring slots as counts that the issue and the
retirement of each cycle move, and holds the close mark and granules of the piece at the
retire pointer in registers. A request's serial is kept with every piece for the end
marks, which compare it once per piece. The return engine reads its copy from the return
RAM and the timeout walker from the RAM of issued pieces. The splitter compares an ended
serial with the serial its stage will hold in the next cycle, and the return engine keeps
the start of its next plan in registers that follow the offer.

Inside ``ipn_tracker`` the flags and fields of the 128 entries, with all their read ports
and the snapshot of the return engine's piece, sit in ``ipn_piece_table``. The pointers,
the free counts and the retire decision sit in ``ipn_ring_space``, and the end marks of
requests in ``ipn_end_marks``. The tracker itself keeps the tag map and connects these to
intake, the timeout walker, the tag pool and the completion buffer.

Doorbells, scratchpads and MSI-X
--------------------------------

Each side has an ``ipn_doorbell`` that holds its doorbell status and mask, its 32-entry
MSI-X table and PBA, all in flops, and that serves the side's BAR0 reads one cycle after
the local completer asks. A ring written on the other side rides the posted queue as a
marker and reaches the unit when it retires, so its MSI-X write cannot pass the data
written before it. Every unmasked ring bit, and every unmask of a bit whose status is set,
owes one message to the vector of that bit. We keep one owed bit per vector and hand the
lowest vector that may go to the egress, one message at a time. The PBA is simply the owed
vectors that are masked or blocked, so a vector that is unmasked again goes out once and
drops out of the PBA in the same step. A new message is picked only while the channel is
empty, which keeps the arbiter's ready off the pick logic and costs one idle cycle
between messages. The pick and the 32-way select of the entry read registers alone. An
event (from a ring or from a register write) only sets its owed bit, and the message is
picked from the owed bits in the next cycle, so the write decode, the pick and the entry
select never share a cycle. The port's own conditions (MSI-X Enable, Function Mask, Bus
Master Enable and the one-way block) arrive late from the config inputs and are the same
for every vector, so the pick leaves them out and they only gate whether the pick is
taken. The 16 scratchpads sit in ``ipn_scratchpad``, shared by both sides and reset only
by ``rst_n``. A byte that both sides write in one cycle takes the secure side's value.

Register writes in order
~~~~~~~~~~~~~~~~~~~~~~~~

A BAR0 register write (``DB_STATUS``, ``DB_MASK``, a scratchpad or the MSI-X table) must
not pass the posted writes its port sent before it, so the translator does not apply it.
It writes a register record into the queue from its own port instead, with the 64 data
bits in the address field, the byte enables in the first and last BE and the DW offset in
a field of its own (the header RAM is 100 bits wide, which still fits two 64x64 tiles).
When the record retires at the head, the queue hands the write back to its port
(``ipn_dir`` and ``ipn_port``), and the doorbell unit takes it on the same write port as a
write from the translator. A ring makes only its doorbell marker and no register
write, because the only other DW it can cover is the read-only ``DROP_COUNT``. For
example, take a host whose writes toward S wait for S's posted credits. It writes a
64-byte buffer and then ``SCRATCH7``. The scratchpad keeps its old value until the buffer
has left S, and if H is reset meanwhile, both are gone and S reads the old value. The same
holds for an MSI-X vector-control write followed by a ``DB_MASK`` unmask: both wait behind
the data in arrival order, so the unmask cannot send a message that the vector mask
holds in the PBA.

A reset of the writer's own port drops the records queued at its first cycle with the
queue, and a record at the head in that cycle is dropped too, since the queue retires
nothing while it drops. Nothing is lost by that, because the port's own doorbell registers
and MSI-X table are reset in the same cycle. A reset of the other port is different: the
data ahead went toward the reset port, but the writer's own registers must still see its
writes. Without this, the secure side could not keep its MSI-X table and mask while the
host port restarts. The queue therefore walks the flushed records once more. In the first
cycle of the flush, if register records are queued, the walk starts at the oldest record
that had not retired and reads the header RAM at one entry per cycle. A register record
read this way goes through two registers and then to the port. Records that the translator
writes for flushed entries while the walk runs (the parser and translator still hold the
last few TLPs, and the port may send more while the other port is in reset) are stored in
the RAM as usual, so the walk meets them in order. The walk runs to the last entry the
flush took. A late register record that finds no walk has nothing left ahead of it and is
applied at once. The flushed entries can be allocated again while the walk runs, but it
stays ahead of the allocations, because it had at most 64 entries to read and reads one per
cycle from the first cycle, while allocations start no earlier than the second. A 64-entry
walk takes 66 cycles.

A scratchpad write among the flushed records is discarded only if it waited when the reset
started, because the data written ahead of it went toward the reset port. Each entry has a
flag (``entry_fresh_reg``) that is cleared for every entry in the first cycle of a reset of
the egress port and set when an entry is allocated later than the cycle after it, which
takes the start beats of that first cycle. The walk and the late record keep a scratchpad
write whose flag is set, and drop it if a further reset starts before it leaves. For example,
the host writes ``SCRATCH6`` ten cycles into a reset of the secure port: its entry is
flushed at once, since the queue drops for the whole reset, but the flag is set, so the
write takes effect when its record comes in, or in its turn in the walk.

The prefetch cannot read the header RAM while the walk does, and a 64-entry walk would hold
the first writes queued after a short reset past the 32-cycle latency. While the walk reads,
the prefetch therefore takes the record that the translator writes for the next entry it
would fetch straight from the write port (``fetch_bypass``) and keeps it in a register for
the FIFO or the head, in place of the RAM's read data. Once it has fallen behind the
writes it waits for the walk to end. The walk decides the order of the writer's register
writes, so a register record or ring at the head waits while the walk is busy. A forwarded
write at the head waits as well, but only while the walk holds a register write whose
start beat came after the reset's first cycle (``walk_fresh_reg``), because data written
after that write must not reach the other port before the write takes effect. A forwarded
write behind a waiting register record waits with it, which is the one case in which a
write after a reset can take longer than 32 cycles.

Every register write leaves the queue through one output register, whatever its source
(head, walk or late record), which keeps the retire pointer and the head's flops off the
port's register decode. Register records count nowhere, neither in ``RESET_DISCARD`` nor
in a discard record.

A BAR0 read of port X must return X's earlier register writes. The local completer holds
a read in its execute stage until the queue from X has no register record pending, or the
queue's retire count has reached the read's stamp (the number of X's posted TLPs before
it, which the translator carries for every non-posted request). The pending flag counts a
record from the cycle it sits in the translator's output register until the cycle after it
left the queue's output register, so the read data includes the write. The retire count
jumps past the flushed records at a reset, so while a walk runs, or a write is in the
output register, the stamp settles nothing. A read that has passed stays passed, because
the 8-bit counts could wrap past its stamp while the data stage holds it. The read then
takes its stamp against the queue toward X.

In one-way mode the queue from the sender drains at the receiver's pace, so a register
record there would let the receiver decide when the sender's own registers change. The
translator therefore applies a register write at once when the live set has one-way mode
on at the decision, whatever epoch the TLP sampled. A TLP that saw the old epoch just
before the flip is decided under the new live set and is applied at once, so the sender's
later BAR0 read never waits on the receiver's credits. At the exit the same holds for every
TLP whose start beat arrived while its port was the live sender: the parser records the
role at the start beat, where it also checks the room, and the translator applies such a
write when decided, with or without room, even after the flip. Start beats and decisions
come in arrival order, so the writes of a port that are applied at once all come before the
first one that is queued again, and their order holds across the exit.

While a commit entering the mode filters, a register write still waits behind its port's
data. It is applied at once only when nothing of its port is ahead in its queue
(``records_clear``: no write, ring or register record queued or in the translator's output
register), which is where it would reach the head anyway. The receiver's queue holds no
new data in that phase, because its writes toward the sender are dropped, so once it is
clear it stays clear, and the receiver cannot hold the flip with its register writes. The
new sender's register records do hold the flip until they have retired, and since the flip
follows its condition by two cycles (the condition is registered, then the copy and the
flip take a cycle each), the condition also covers the sender's posted BAR0 writes in the
translator's last three stages (``bar0_write_pending``), which could otherwise be queued
under the old live set after the flip was decided. A sender that keeps register writes
behind data that the receiver's credits hold back, or sends a BAR0 write every few
cycles, would hold the flip for as long as it goes on. Once the sequencer is in its copy
step and only the new sender's own register writes keep the flip waiting, it therefore
holds the sender's RX stream (``rx_hold``, which drops ``s_*_rx_ready`` and makes the parser
take no beat) until the flip step. The parser applies the hold only between TLPs, because
the translator writes a record after the TLP's end beat, and a TLP held between its beats
would leave its entry without a record, so the queue would stall and the flip never
come. The sender's queue then drains at the receiver's pace
with nothing added, its register records retire in order behind its data, and the flip
follows. With a full queue of 256-byte writes and the receiver's TX ready in 9 of 10
cycles that takes about 400 cycles. The hold ends with the flip step, so the sender's
stream takes beats again in the flip cycle, and nothing of the hold reaches the mode.
Because the translator
applies a write at once only while its port has nothing queued, and no register record is
queued while the mode is live, the two sources of the doorbell unit's write port are never
valid in the same cycle, and the checker asserts it.

Control plane and commit
------------------------

``ipn_ctrl_regs`` decodes AXI writes and holds the plain registers, the microsecond time
and the interrupt status. The time counts in two 16-bit halves. The upper half keeps its
successor ready in a register and loads it when the lower half wraps, so no carry runs
through all 32 bits in one cycle. It has two children of its own. ``ipn_shadow_set`` holds the
shadow set (windows, policies, one-way mode and direction, secure ranges) and its two live
banks in flops, and knows their layout, so it also answers which shadow words exist and
which commit scope a write touches. ``ipn_ctrl_read`` is the read channel. The AXI read
address arrives late in its cycle, so every readable word is laid out in advance as a
table of finished words (the global block from ``ipn_ctrl_regs``, the shadow block and
each live bank from ``ipn_shadow_set``), and the acceptance cycle only selects one word of
each table by the address. The next cycle picks the region. A live word is selected in
that next cycle, from the address and the epoch sampled at acceptance. The bank that was
in force then cannot have changed, because a copy only ever writes the other bank.

The segment tables live in ``ipn_seg_tables``: per side, a shadow table written through
AXI and one live RAM of 256 rows (both epochs), read by the side's translator. Valid bits
are kept in flops, so nothing has to sweep the RAMs after reset.

``ipn_commit_seq`` runs a commit in five steps:

1. Check. The host direct window is compared with the four shadow secure ranges, the
   shadow ranges are compared with the live ones, and at the same time the segment
   tables are copied into the inactive epoch one row per cycle, with every host segment
   compared against the shadow ranges on its way through. The copy waits until the
   inactive bank has been out of use for 8 cycles after the last flip, because TLPs that
   sampled the old epoch may still be reading it. A refused commit leaves the inactive
   bank half written, which does no harm, since it is not live and the next commit
   writes it again.
2. Hold. Every shadow write marks the scope it touched (one window of one side, or
   everything for the mode and the secure ranges), and the commit holds the windows so
   marked. ``ipn_np_hold`` sits between each port's parser and translator. A non-posted
   request that hits a held window's BAR goes into a 32-entry FIFO, and every later
   non-posted request of the port follows it there, so the port's non-posted requests stay
   in order. Posted writes pass. The FIFO never overflows, because the parser marks a
   non-posted request beyond the 32 header credits the bridge advertises as a receiver
   overflow (see Ingress), and an overflow passes the hold at once. The hold's checker
   asserts that no request to hold finds the FIFO full.
3. Drain. After 16 cycles, which covers every request that passed the hold before it
   rose on its way into the non-posted queues, the sequencer waits until the read path
   reports no read of an affected window queued or missing data.
4. Copy. The shadow set is copied into the inactive bank in one cycle.
5. Flip. The epoch changes. The hold, which leaves the sequencer from a register, drops
   two cycles later, and the held requests enter translation in cycles where the parser
   offers nothing, so they see the new epoch. The translator takes one record per cycle,
   so a port that receives a TLP in every cycle delays them until its stream has a gap.

Completions always route home through their tracker entry, so a flip cannot misroute them.

The lock bit can only be cleared by the global reset. Once it is set, no commit may open a
host-side window onto a secure range or change the secure ranges, and host writes into
secure ranges are refused.

One-way mode and isolation
--------------------------

In one-way mode from X to Y only posted writes and doorbell rings pass from X to Y, and
everything from Y is refused at Y's translator. What makes isolation provable is one
principle: on the sender's side, a TLP either gets its buffer space at the start beat or
is dropped, and after that nothing on the sender's side waits for anything the receiving
port frees. Concretely:

* the sender's posted credits are released by a fixed-rate pacer that counts only the
  TLPs it has received, never the queue state;
* the sender's non-posted requests are answered CA locally, without a stamp;
* the sender's BAR0 register writes take effect when decided and its error reports need
  no queue room, so a stalled receiver can neither delay nor drop them;
* entering one-way mode waits until both trackers are empty and the queue toward the
  sender has drained, so nothing from Y is left queued toward X after the flip.

The pacer sits in the sender's ``ipn_rx_credit``. It keeps the credits the sender is owed
(everything received less everything released) and, for the exit, how many of them the
queue still holds in records or overflow groups. The parser marks every posted arrival
whose credits the queue will release (``rx_posted_queued``), which is all of them except
the sender's own TLPs without room. While the mode is live the queue's own releases of the
sender's records only lower the queued count, and the output carries the pacer's grants
alone. The counts of each class (headers and data) sit in an ``ipn_rx_credit_count`` of
their own, and the parent keeps the pacer's interval and the non-posted releases.
``oneway_sender`` is decoded from the live epoch and reaches the counts late, so each
count forms its outcome in the mode and out of it from registers, and the mode bit only
picks one of them. The queue's release comes as two values and a flag, so each count
also forms every sum that takes the release for both values, and the flag picks one just
before the registers. For the same reason the count the exit release starts from is kept in
a register, loaded with the unqueued count in every cycle of the mode.

Entry runs as extra steps of the commit sequencer. After the usual drain it waits for both
read paths to report empty, which covers orphans and completions still being returned. Then
the receiver-to-be's translator decides its posted writes by the receiver's rules
(``posted_filter``), a guard of 16 cycles lets writes decided before that reach the queue,
and the flip waits for the queue toward the sender to report that it holds no write, no
doorbell marker and no register record (``send_empty``), for neither queue to have a
register record pending, and for no BAR0 write of the new sender to be in the translator's
last three stages (`Register writes in order`_). If only the new sender's register writes
are left, its RX stream is held until the flip. The plan first held these writes at
the translator input instead. Every one of them is dropped by rule 7 after the flip anyway,
and a hold would have needed a FIFO of up to 96 full requests per port beside the non-posted
hold, so we decide them at once. The receiver also gets its credits back sooner.

The formal proof of the bridge (``make formal-iso``) runs two copies of the design that
share the sender's inputs, the management port and the global reset, lets the receiving
port's inputs differ after the flip, and compares every output of the sending port. It
is bounded. A second proof (``make formal``) takes two copies of the receive credits
alone and shows, without a bound, that the sender's releases are equal in both while the
mode is live.

Leaving one-way mode stops the pacer when the commit is requested and flips only when the
sender's queue can absorb every credit the pacer has granted (``exit_ready``: the owed
credits cover the queued ones). At the flip the bridge
returns all credits it has received but not released, except those the queue still holds
(records and overflow groups from before the mode), so the sender gets its full credit
back.

Errors, containment and audit
-----------------------------

``ipn_err_contain`` turns the events of the translators, parsers and read paths into error
requests on the port whose own TLP caused them, keeps per-port counters and holds the
containment state. An error whose type is enabled in the containment mask (receiver
overflow always) enters containment: new requests are refused by rule 7, live reads end
with CA, arriving completions are dropped, and queued traffic drains.

A port can see up to five events in one cycle: a translator decision, a malformed
completion from its parser, an unexpected or poisoned completion and a timeout from the
read path issued on it, and a bridge-generated CA from the read path returning to it. We
put them all into the port's 16-deep request queue in that fixed order, so nothing waits
and requests leave in event order. The queue is a small multi-write FIFO in flops
(``ipn_event_queue``), and the counters sit in ``ipn_err_counters``. Everything of one
port (its request queue, its merge queue toward the audit log and its counters) is in
``ipn_err_port``, and ``ipn_err_contain`` keeps the containment state and the slow queue.
A counter clear comes late from the AXI address decode, so it is registered and applied a
cycle later. In that cycle the counter reads as the increment that arrived with the clear,
and the register then takes that increment and the next one, so the delay cannot be seen
from the register map.

Each arriving TLP causes at most one audit record, so a port's records arrive at one per
cycle on average. Its sources have different latencies, though (the translator is four
stages behind the parser), so two or three records of one port can fall into one cycle.
An 8-entry merge queue per port absorbs that and hands the log one record per cycle.
Timeouts, discards, containment entry and commits are rare, so they share one slow queue
whose head waits until a write slot of the log is free.

``ipn_audit_log`` keeps 256 records in two RAM banks of 128, even and odd slots, so the
two records of a cycle always go to different banks. The oldest record is held in a
register, because ``LOG_DATA`` can be read in any cycle. Every cycle we also read the
record behind it from the RAM, or catch it from the write port when it is being written,
so a pop can refill the head at once. The pop comes late in its cycle from the AXI write,
so at every edge we keep two heads, the one without a pop and the one a pop would bring,
and the registered pop picks between them in the next cycle. When the log is full new
records are dropped and counted, and so are records that found their merge or slow queue
full. The drops of a cycle reach the count register a cycle late, because the offers come
late, and ``LOG_STATUS`` adds them back so the delay cannot be seen.

Resets
------

A port reset must leave the port's buffers empty before its controller restarts credits
at their initial values, otherwise the first burst after the reset would overflow. The
posted queue of each direction therefore drops every record at once while either of its
ports is in reset, by moving the retire count up to the arrival count. Records still in
the parser or translator are below that count, so a late record write for them lands in a
free entry that nobody reads, unless the walk of a reset of the egress port is running
(`Register writes in order`_). When the records came from the port that was not reset,
their credits go back to it in one lump. A drop leaves the overflow groups with nothing
ahead, so they are released after the lump, and a reset of the ingress port clears them
because its controller restarts its credits. The queue's credit sum takes allocations and
retirements a cycle late, from registers, and the lump adds the allocation of its own
cycle as a final select between two sums, so the late grants stay off the adders. A write
that the egress builder is sending when its ingress port resets can no longer trust its
payload rows, so it is finished with the poison sideband set.

The discard count of a reset is the queue's count of written writes and rings, less the head
write if it has started. A reset of the egress port takes the head write as started from its
first piece on, because its first beat has left or is on offer. A flush takes it as started
only once its last piece has started, because the flush finishes the piece being sent and
drops the pieces after it, and such a write still counts. For example, a 256-byte write from
H, cut in two at S's MPS of 128, whose first piece has gone is not counted when S resets,
but is counted when H resets. The mark is a register of the builder, so TX ready reaches no
counter through it.

RAMs
----

Every array is behind ``ipn_ram_1r1w`` (one read and one write port, registered read).
Arrays over 4096 bits are tiled from the ASAP7 register-file macros, smaller ones stay
in flops.

=========================  =====  ==================  ==========================
Array                      Count  Size                Mapping
=========================  =====  ==================  ==========================
Posted payload             2      256 x 512           16 x fakeregfile 128x64
Posted header queue        2      64 x about 100      macros
Commit hold                2      32 x 270            6 x fakeregfile 32x46
Non-posted queue           2      32 x 122            flops
Completion buffer          4      256 x 512           macros
Tracker static fields      2      128 x 57            1 x fakeregfile 128x64
Segment shadow tables      4      128 x 19, 128 x 32  flops
Segment live tables        2      256 x 51            macros
Audit log                  2      128 x about 180     macros
=========================  =====  ==================  ==========================

Budgets
-------

Latency of a posted write with idle egress, from its start beat: the end beat of a
256-byte write comes 4 cycles later, the parser emits the record about 3 cycles after the
end beat, the translator takes 4, the queue makes the record visible in 1 to 2, and the
egress needs about 8 to its first beat. That is about 20 cycles against the target of 32.

Throughput: 5 beats per 256-byte write in each direction, independently. The builder may
lose at most one cycle per TLP (6 cycles per write is 18.1 GB/s).

Credits: 64 posted headers and 1024 data credits cover a credit loop of about 480 cycles
at 14.4 GB/s.
