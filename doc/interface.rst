Ipatinga-NTB interface specification
====================================

Ipatinga-NTB joins two PCI Express controllers at their transaction layer. Port H
(prefix ``host``) faces the untrusted host and port S (prefix ``secure``) the secure
domain. Each port is an ordinary endpoint on its own link, so every TLP that crosses the
bridge is received by one endpoint and sent again by the other with a new address and
the bridge's own requester ID. The secure microcontroller configures the bridge through a
32-bit AXI4-Lite slave. This document gives what can be seen at the ports and registers
of ``ipn_top``. It is written so that the block can be verified from it alone. The PCI
Express Base Specification (revision 4.0 or later) is the reference for every header
field and rule not restated here.

One clock, ``clk``, runs the block at 425 MHz (2353 ps). Every input is sampled and every
output changes on its rising edge. All resets are synchronous and active low.

Top-level ports
---------------

Signals of port H are listed. Port S has the same signals with ``secure`` in place of
``host``.

RX stream (from the controller)

=========================  =====  ======================================================
Port                       Width  Meaning
=========================  =====  ======================================================
``s_host_rx_data``         512    Beat data
``s_host_rx_valid``        1      Beat valid
``s_host_rx_ready``        1      Bridge accepts a beat. Low while the port's logic is
                                  in reset (global or port reset) and during the RX hold
                                  of a one-way entry (see `TLP streams`_), high otherwise
``s_host_rx_sop``          1      First beat of a TLP
``s_host_rx_eop``          1      Last beat of a TLP
``s_host_rx_byte_valid``   64     Bit b qualifies ``data[8b+7:8b]``
``s_host_rx_bar_hit``      3      BAR the request hit, one-hot: bit 0 BAR0, bit 1 BAR2,
                                  bit 2 BAR4. Zero for completions, messages and
                                  requests that hit no BAR. Valid on the start beat
``s_host_rx_poison``       1      Data poisoned by the controller (any beat)
=========================  =====  ======================================================

TX stream (to the controller)

=========================  =====  ======================================================
Port                       Width  Meaning
=========================  =====  ======================================================
``m_host_tx_data``         512    Beat data
``m_host_tx_valid``        1      Beat valid
``m_host_tx_ready``        1      Controller accepts the beat
``m_host_tx_sop``          1      First beat of a TLP
``m_host_tx_eop``          1      Last beat of a TLP
``m_host_tx_byte_valid``   64     As on RX
``m_host_tx_poison``       1      Asserted on every beat of a TLP whose data must be
                                  sent poisoned. The controller sets EP before
                                  transmission
=========================  =====  ======================================================

Partner credits, receive releases and initial credits

=============================  =====  ==================================================
Port                           Width  Meaning
=============================  =====  ==================================================
``host_partner_ph_limit``      12     Cumulative credit limit of the link partner, posted
                                      headers
``host_partner_pd_limit``      16     Same, posted data
``host_partner_nph_limit``     12     Same, non-posted headers
``host_partner_npd_limit``     16     Same, non-posted data
``host_partner_cplh_limit``    12     Same, completion headers
``host_partner_cpld_limit``    16     Same, completion data
``host_partner_infinite``      6      Class advertised infinite. Bit order PH, PD, NPH,
                                      NPD, CPLH, CPLD (bit 0 is PH)
``host_rx_release_ph``         8      Posted header credits released this cycle
``host_rx_release_pd``         12     Posted data credits released this cycle
``host_rx_release_nph``        8      Non-posted header credits released this cycle
``host_rx_release_npd``        12     Non-posted data credits released this cycle
``host_rx_init_ph``            12     Constant 64
``host_rx_init_pd``            16     Constant 1024
``host_rx_init_nph``           12     Constant 32
``host_rx_init_npd``           16     Constant 32
``host_rx_init_cplh``          12     Constant 0 (infinite)
``host_rx_init_cpld``          16     Constant 0 (infinite)
=============================  =====  ==================================================

Config shadow (may change in any cycle)

=============================  =====  ==================================================
Port                           Width  Meaning
=============================  =====  ==================================================
``host_cfg_bus``               8      Bus number of the port's function
``host_cfg_device``            5      Device number. The function number is always 0
``host_cfg_bar0_base``         64     BAR0 base address (16 KB BAR)
``host_cfg_bar2_base``         64     BAR2 base address (direct window)
``host_cfg_bar4_base``         64     BAR4 base address (lookup-table window)
``host_cfg_mps``               3      Max Payload Size, PCIe encoding (0 = 128 bytes,
                                      1 = 256 bytes). Larger values are treated as 256
``host_cfg_mrrs``              3      Max Read Request Size, PCIe encoding (0 = 128 up
                                      to 5 = 4096 bytes)
``host_cfg_bus_master_en``     1      Bus Master Enable
``host_cfg_msix_en``           1      MSI-X Enable
``host_cfg_msix_mask``         1      MSI-X Function Mask
``host_cfg_ext_tag_en``        1      Extended Tag Field Enable of Device Control. Set,
                                      the bridge may use tags 0 to 255 as a requester
                                      on this port; clear, only 0 to 31 (see
                                      `Read path`_). It has no reset value in the
                                      bridge, which reads it for every read piece
=============================  =====  ==================================================

Error requests

=============================  =====  ==================================================
Port                           Width  Meaning
=============================  =====  ==================================================
``m_host_err_valid``           1      Error request valid, held until accepted
``m_host_err_ready``           1      Controller accepts the request
``m_host_err_type``            5      Error type, see `Error requests`_
``m_host_err_header``          128    Header log. Header DW0 in bits 31:0, DW1 in 63:32,
                                      DW2 in 95:64, DW3 in 127:96 (zero for a 3-DW
                                      header)
=============================  =====  ==================================================

Management, interrupt, clock and resets

=============================  =====  ==================================================
Port                           Width  Meaning
=============================  =====  ==================================================
``clk``                        1      The only clock
``rst_n``                      1      Global reset
``host_rst_n``                 1      Port H reset (link down, hot reset or FLR)
``secure_rst_n``               1      Port S reset
``s_axil_aw*``, ``w*``,        \-     AXI4-Lite slave: ``awaddr`` 16, ``awprot`` 3,
``b*``, ``ar*``, ``r*``               ``wdata`` 32, ``wstrb`` 4, ``bresp`` 2, ``araddr``
                                      16, ``arprot`` 3, ``rdata`` 32, ``rresp`` 2, and
                                      the valid and ready of each channel. The
                                      protection bits are ignored
``irq``                        1      Level interrupt, see ``IRQ_STATUS``
=============================  =====  ==================================================

Build parameters

=================  =======  ============================================================
Parameter          Default  Meaning when 0
=================  =======  ============================================================
``LUT_WINDOW_EN``  1        No lookup-table window. BAR4 requests are outside every
                            window and the segment registers read as zero
``DOORBELL_EN``    1        No doorbells, scratchpads or MSI-X. ``DB_STATUS``,
                            ``DB_MASK``, ``DB_RING``, the scratchpads, the MSI-X table
                            and the PBA read as zero and ignore writes, and no MSI-X
                            write is sent. ``DROP_COUNT`` and rule 2 stay
``READ_PATH_EN``   1        No non-posted queues, trackers or completion buffers. Every
                            non-posted request that would be forwarded gets UR, every
                            received completion is unexpected (also in containment),
                            and the commit drain is empty
=================  =======  ============================================================

TLP streams
-----------

A beat carries at most one TLP. The start beat holds the header in its first three or
four DWs. Header DW k sits in ``data[32k+31:32k]`` with the bit numbering of the PCI
Express Base Specification figures, so ``data[31:29]`` is Fmt, ``data[28:24]`` is Type and
``data[9:0]`` is Length. The payload follows the header with no gap: payload DW j of the
TLP sits in DW lane ``(H + j) mod 16`` of beat ``(H + j) / 16``, where H is the header
size in DWs. Inside a payload DW the byte with the lowest address is in bits 7:0. When
TD is set the ECRC digest is the DW after the payload.

Tags have ten bits. T9 is ``data[23]`` and T8 is ``data[19]`` of header DW0, and
Tag[7:0] is bits 15:8 of DW1 in a request and of DW2 in a completion. Both links run at
16 GT/s or more, so the bridge is a 10-bit tag completer on each port. Every completion it
sends for a request carries all ten bits of that request's tag: returned read data, a UR
or CA passed on from the completer or made by the bridge, and BAR0 read data. For example
a read with tag 2A5h gets completions with T9 set, T8 clear and Tag[7:0] A5h. As a
requester the bridge uses 8-bit tags, so the writes, read pieces and MSI-X writes it sends
have T9 and T8 zero.

``byte_valid`` marks the bytes of the beat that belong to the TLP (header, payload and
digest). It is all ones on every beat but the last, and on the last beat it is a
contiguous run starting at bit 0 whose length is a multiple of four. The RX side must
follow these rules and the TX side always does. TX beats of one TLP are sent in
consecutive cycles as long as ``m_*_tx_ready`` is high, and the bridge never inserts an
idle cycle inside a TLP except when ready is low.

On RX, a TLP is poisoned when EP is set in its header or ``s_*_rx_poison`` is high on
any of its beats. On TX, ``m_*_tx_poison`` is high on every beat of a TLP that must be
poisoned, and EP in the header is zero, because the bridge may only find out after the
start beat that the data is bad.

``s_*_rx_ready`` is low while the logic behind the port is in reset, and while a commit
that makes the port the one-way sender waits only for the port's own register writes (see
`Entering and leaving`_). It is high otherwise. A beat offered while ready is low is not
taken, and the controller holds it until ready is high.

Requests and their decode
-------------------------

The parser decodes every TLP on its start beat and finishes checking it on its end beat.
It sorts TLPs into three classes: posted (MWr, Msg, MsgD), non-posted (MRd, MRdLk, IO
and configuration requests, AtomicOps) and completions (Cpl, CplD, CplLk, CplDLk).
Completions go to the tracker of the read that the bridge issued on that port (see
`Read path`_). Posted and non-posted requests are decided by the table below, in order;
the first rule that applies decides. Three checks come before the table.

* **Receiver overflow.** A posted TLP that finds no room in the posted queue of its
  direction at its start beat (see `Flow control`_) gets no queue entry. In two-way mode
  this can only happen if the link partner exceeds its credits. The TLP is dropped and
  reported as Receiver Overflow, which always enters containment. It advances neither the
  arrival count nor the retire count. Its credits are still owed to the partner and are
  released as those of a dropped TLP (see `Flow control`_). On the sender of
  live one-way mode the TLP is decided by the table instead, and only a write that rule 10
  would forward or a doorbell ring becomes an overflow drop (see `One-way mode`_).

  A non-posted request is a receiver overflow when, at its start beat, the port already
  holds as many non-posted requests as it advertises header credits, or when its data
  credits would take the data credits held past those advertised (see `Flow control`_).
  This also happens only when the partner exceeds its credits, and it applies on every port
  in every mode, the one-way sender included. The request takes no place anywhere: it never
  waits in the commit hold, reaches no read path and no local completer, and gets no
  completion. It is dropped, reported to its own port as Receiver Overflow (which enters
  containment), counted in that port's ``OVERFLOW`` and logged with reason 12, and its
  credits are released at once.
* **Malformed.** A TLP is malformed when any of these holds: Fmt and Type form a reserved
  encoding, or Fmt is a TLP prefix (the bridge supports no end-to-end prefix); the payload
  DWs present (after the header, less the digest when TD is set) differ from Length for a
  TLP with data, or any payload is present for a TLP without data; the payload exceeds
  the port's own Max Payload Size (256 bytes at most); a memory request crosses a 4 KB
  address boundary; a memory request of Length 1 has a nonzero Last DW BE, or one of
  Length above 1 has a First or Last DW BE of zero; ``byte_valid`` breaks the rules
  above; a start beat arrives before the end beat of the previous TLP (the previous TLP is
  then malformed and the new one is decoded normally). A malformed TLP is dropped,
  reported as Malformed TLP and logged. A malformed non-posted request gets no completion
  but its credits are released. A TLP with a reserved Fmt and Type releases no credits,
  because its class is unknown.
* **Poisoned.** A poisoned TLP with data (posted or non-posted) is reported as Poisoned
  TLP and logged. A poisoned posted request is dropped. A poisoned non-posted request
  with data is answered UR (every such request type falls under rule 1) and counted in
  both ``POISONED`` and ``UR``, but only Poisoned TLP is reported. EP on a TLP without
  data is ignored.

============  ===================================  ==================  ========================  ===============  ==========================
Rule          Condition                            Non-posted          Posted                    Error request    Audit reason
============  ===================================  ==================  ========================  ===============  ==========================
1             Type not forwarded: IO,              UR                  Dropped                   UR (none for     ``UNSUPPORTED_TYPE``
              configuration, MRdLk, AtomicOp,                                                    Vendor Defined   (no record for Vendor
              message, AT not zero                                                               Type 1)          Defined Type 1)
2             One-way mode, this port is the       \-                  Dropped                   None             ``ONEWAY_RECEIVER_BAR0``
              receiver, BAR0 write to
              ``DB_RING`` or a scratchpad
3             BAR0 hit                             Register read       Register write            UR when the      ``BAR0_SIZE`` when the
                                                   (size rule, else    (size rule, else          size rule        size rule fails, else
                                                   UR)                 dropped)                  fails            none
4             No BAR2 or BAR4 hit, window          UR                  Dropped                   UR               ``OUTSIDE_WINDOW``
              disabled, address outside the
              window, segment invalid
5             One-way mode, this port is the       CA                  Goes on to rule 6         CA               ``ONEWAY_SENDER_NP``
              sender
6             Destination port in reset, or its    UR                  Dropped                   UR for           ``DEST_UNAVAILABLE``
              Bus Master Enable clear                                                            non-posted
7             One-way mode and this port is the    CA                  Dropped                   CA for           ``ONEWAY_OR_CONTAINED``
              receiver, or containment                                                           non-posted
8             Window policy refuses the class      CA                  Dropped                   CA for           ``POLICY``
                                                                                                 non-posted
9             H to S, and the translated page      CA (always)         Dropped (only while       CA for           ``SECURE_RANGE``
              lies in an enabled secure range                          the lock is set)          non-posted
10            Otherwise                            Forwarded (UR when  Forwarded                 None (UR when    None
                                                   the read path is                              no read path)    (``NO_READ_PATH``)
                                                   absent)
============  ===================================  ==================  ========================  ===============  ==========================

Rule 5 comes before every rule that reads the receiving side, so in one-way mode the
sender's non-posted requests are answered from the sender's own inputs and the management
state alone. The BAR0 size rule allows one DW at any DW address, or two DWs starting at
an 8-byte aligned address. Rule 2 applies when any DW the write covers is ``DB_RING`` or a
scratchpad, so it is checked before the size rule. A zero-length read (Length 1, First DW BE zero) is a legal
one-DW read, and a zero-length write changes nothing. The window decode of rule 4 and
the translation are described in `Windows and translation`_. Rule 9 compares the 4 KB
page of the translated address, because no TLP crosses a page.

Every UR and CA completion that the bridge generates is reported on the port of the
request with the matching error type. A posted request dropped by rules 1, 3 or 4 is
reported as UR. Posted requests dropped by rules 2 and 6 to 9 are logged and counted
but not reported. Every rejected, filtered, malformed or dropped TLP writes one audit
record (`Audit log`_). No arriving TLP causes more than one error request or more than
one audit record.

Windows and translation
-----------------------

Each side has a direct window on BAR2 and a lookup-table window on BAR4. Each window is
configured by a size exponent s from 20 (1 MB) to 36 (64 GB); any other value disables
the window. A window may be smaller than its BAR. The BAR base is aligned to the BAR
size, which is at least the window size, so an address A hits the window when
``A[63:s] == BAR_base[63:s]``. An address in the BAR but beyond the window is outside
the window (rule 4).

The direct window's target base T is aligned to 2^s (its bits below s are ignored), and
the translated address is ``{T[63:s], A[s-1:0]}``.

The lookup-table window has 128 segments of size 2^(s-7) (8 KB at least). The segment
index is ``A[s-1:s-7]``. Each segment has a valid bit and a target base aligned to the
segment size, and the translated address is ``{target[63:s-7], A[s-8:0]}``. An invalid
segment is outside the window.

The window policy allows or refuses posted and non-posted traffic separately (rule 8).
A window on side X carries requests from port X to the other port.

Posted writes
-------------

A forwarded posted write keeps its data, byte enables, TC and attributes (No Snoop,
Relaxed Ordering, ID-Based Ordering). The bridge writes a new header on the egress port:
MWr with a 3-DW header when the translated address is below 4 GB and a 4-DW header
otherwise, the egress port's own requester ID (its bus and device, function 0), tag 0,
TD, EP, TH and AT zero. Poisoned writes are never forwarded.

The egress builder splits a write into pieces that end at the next boundary of the egress
port's Max Payload Size, so each piece is naturally aligned. MPS is sampled at the start
of each piece, so a change takes effect at the next piece. For a piece starting at byte
address a with r DWs left, the piece has ``min(r, (MPS - a mod MPS) / 4)`` DWs. The first
piece carries the request's First DW BE, the last piece its Last DW BE, and the DWs in
between have all bytes enabled. A piece of one DW has its Last DW BE zero. For example a
256-byte write to 0x1040 with MPS 128 leaves as 64 bytes to 0x1040, 128 bytes to 0x1080
and 64 bytes to 0x1100.

Before each piece the builder reads the egress port's Bus Master Enable again. If it is
clear, the rest of the write is discarded, counted in ``BME_DISCARD`` and logged. Once Bus
Master Enable has been clear for 9 cycles in which ``m_*_tx_ready`` was high, no write
piece, read piece or MSI-X write starts on the TX stream until it is set again.

A write whose ingress port is reset while one of its pieces is being sent has that piece
finished with ``m_*_tx_poison`` asserted, because its buffer space is released at once,
and its later pieces are discarded (see `Resets`_).

Read path
---------

Forwarded reads (MRd) are translated like writes and queued in the non-posted queue of
their direction (32 requests, the non-posted header credits the bridge advertises). In
the rest of this section X is the port the read arrived on and Y the port it is issued
on.

Splitting and issue. At Y a read is cut at multiples of Y's Max Read Request Size
(encodings 5 to 7 count as 4096 bytes), sampled for each piece a few cycles before it is
offered to Y's egress, so every piece is naturally aligned. Each piece is an
MRd with a 3-DW header below 4 GB and a 4-DW header otherwise, Y's own requester ID
(bus, device, function 0), a proxy tag (see below), and the TC and attributes of the
original request. The first piece carries the request's First DW BE and the last piece
its Last DW BE, and the DWs in between have all bytes enabled. A piece of one DW carries
its only byte enables as First DW BE and has Last DW BE zero. A piece is issued only
when the read's stamp allows it, Y's partner has a non-posted header credit, a tag is
free in the class that Y's Extended Tag Field Enable allows, fewer pieces are live than
that class allows, and the tracker can reserve completion buffer
space for it (32 KB in 256-byte granules, so the infinite completion credits of an
endpoint are always honoured). Pieces are issued one per cycle at most, in request
order. The non-posted credits of a read are released when its last piece has been
issued or when it has ended.

Proxy tags. The tags of the read path toward Y fall in two classes, 0 to 31 and 32 to
255, each with its own free list. While Y's Extended Tag Field Enable is clear, a piece
takes a tag from 0 to 31 and is issued only while fewer than 16 pieces of the read path
are live. While it is set, a piece takes a tag from 0 to 255 and is issued only while
fewer than 128 are live. A piece is live from its issue until the tracker retires it,
which is after every completion of it has arrived or it has ended, and orphans count.
After a flush of every live piece, at least half of the class in use is therefore still
free, and new reads are issued on those tags at once while the flushed ones wait in the
quarantine. Which free tag of an allowed class a piece takes is not specified.

The enable is sampled for each piece while the piece is offered to Y's egress, one cycle
after it is on the input. When the enable falls while the piece on offer has a tag above
31, the offer is withdrawn, as for Bus Master Enable, and the piece is offered again with
a tag from 0 to 31. This is the one case in which the tag on offer changes without an
issue or a free. Tags issued while the enable was set stay valid after it clears, and
their completions are matched as usual. Seen at the port, a read piece whose start beat
leaves Y with a tag above 31 was taken by the egress while the enable was set, so once the
enable has been clear for 32 cycles in which ``m_*_tx_ready`` was high, no piece with a
tag above 31 leaves Y until the enable is set again.

Completion intake. A completion received on Y is accepted when all of these hold: its
tag, all ten bits of it, belongs to a live piece, its requester ID is Y's own, its status is SC with data or
UR or CA without data, its byte count equals the bytes the piece still expects, its
lower address equals bits 6:0 of the address of the next byte the piece expects, its
data does not go past the end of the piece, and, unless it is the last completion of the
piece, it ends on a 64-byte address boundary. Anything else, locked completions and CRS
included, is an unexpected completion: it is dropped, counted in Y's
``UNEXPECTED_CPL``, logged and reported as Unexpected Completion on Y. Because the bridge
issues only 8-bit tags, a completion with T9 or T8 set belongs to no piece, so a
completion for tag 105h is unexpected even while a piece with tag 05h is live. A malformed
completion is dropped as malformed and leaves its piece waiting.

A poisoned completion that passes the checks is accepted. It is counted in Y's
``POISONED``, logged and reported as Poisoned TLP Received on Y, and every completion
returned to X that carries any of its bytes has ``m_*_tx_poison`` asserted.

Returning data. Completions go back to the original requester in issue order. Each
returned completion is a CplD with status SC, X's completer ID (bus, device, function
0), the original requester ID, all ten bits of its tag, its TC and attributes, BCM zero,
the byte count of the original request still to come (4096 is sent as 0) and bits 6:0
of the address of its first byte. The completions of one request leave in address order. Each ends at a
multiple of 128 bytes or at the end of the request and carries at most X's Max Payload
Size, sampled when the completion is built. How a request is cut within these rules is
not specified. A completion is sent only after all its data has arrived, and it leaves
after every posted write from Y that arrived before the last completion whose data it
carries, unless the original request has Relaxed Ordering set.

Outcomes. Every forwarded read ends with exactly one outcome, sent to X in issue order:

* all its data;
* the completer's UR or CA, passed on with the same status;
* CA from the bridge, after a completion timeout, containment, a reset of Y, or Y's Bus
  Master Enable found clear when a piece was due. It is counted and reported when X's
  egress takes the completion.

A read ends early at the first failure of any of its pieces in time. The requester then
receives a prefix of the read's data, never more than had arrived in order when the read
ended, and then one completion without data that carries the status, the byte count still
to come and the lower address of the first byte not returned. A CA that the bridge
generates is counted in X's ``CA`` and reported as Completer Abort on X with the header
of that completion. A status passed on from the completer is neither counted nor reported
again.

Once a read has ended, no further piece of it is offered, and its pieces still waiting for
data become orphans, including pieces issued before the one that failed. No piece of an
ended read starts on Y's TX stream after 32 cycles in which ``m_*_tx_ready`` was high and
Y's partner had a non-posted header credit, counted from the start beat of the completion,
or the error request, that ended it. A piece that was already offered to Y's egress may
still be issued once and is an orphan too. An orphan keeps its tag and granules until its
own completions arrive or it times out, and its data is discarded without any record or
error request, poisoned or not. A completion whose start beat arrives within 8 cycles after
its read ended may still be taken for its piece, and then reported as usual if it is
poisoned, but its data is never returned. A completion with UR or CA status ends its piece
and frees its tag at once. A tag whose piece timed out or was ended by containment or a
reset waits in a quarantine for one timeout period before reuse, and a completion carrying
it is unexpected.

Timeout. A piece's timer starts when it is issued. The timeout is programmed in
microseconds from 50 to 50,000 (``CPL_TIMEOUT``) and counted with ``TIME_US``, so a piece
times out between ``CPL_TIMEOUT`` - 1 and ``CPL_TIMEOUT`` microseconds after issue. The
pieces are checked one at a time in issue order, so when many fall due together the last
of them is reported up to 300 cycles later. It is
checked on the oldest piece that has not received all its data. A timeout is counted in
Y's ``CPL_TIMEOUT``, logged (reason 15) and reported as Completion Timeout on Y with the
header of the piece, also for an orphan. When the last completion of a piece and its
timeout fall in the same cycle, the completion wins and the piece is complete.

Resets and containment. A reset of X discards the reads of X still queued (their credits
are not released, because X restarts from its initial credits) and turns every issued
piece of X's reads into an orphan, so nothing from a read that arrived before the reset
is returned to X. A piece that Y's egress had already taken may still leave Y up to 8
cycles (with ``m_*_tx_ready`` high) after X's reset starts. When Y's Bus Master Enable
clears, a piece already offered is withdrawn and its read ends with CA (for the latency
see `Posted writes`_). A reset of Y, or containment, ends every queued read toward Y and
every piece still waiting for data with CA from the bridge. At most the data that had
arrived in order before is returned, as for every early end, and the CA covers the rest
of the read. A piece issued
while containment is in force ends in the cycle after its issue if containment still
holds then, and its tag waits in the quarantine. Completions arriving in containment find
no live piece and are unexpected.

Local completions
-----------------

The local completer of each port answers the port's own non-posted requests that are not
forwarded and executes BAR0 reads, in the order the requests arrived. Every completion
has the port's own completer ID, the request's requester ID, all ten bits of its tag,
its TC and attributes, and BCM zero.

A BAR0 read is answered with CplD, status SC, Length equal to the request's, and the
register DWs in address order. UR and CA completions have no data (Cpl, or CplLk for
MRdLk). The Byte Count and Lower Address follow the PCI Express Base Specification,
section 2.2.9: for memory reads (MRd and MRdLk) Byte Count is the request's total byte
count as computed from Length and the byte enables (a zero-length read counts 1) and
Lower Address is the byte address of the first enabled byte, bits 6:0 (bits 6:2 from the
address, bits 1:0 from the First DW BE). For AtomicOps Byte Count is the operand size and
Lower Address zero. For IO and configuration requests Byte Count is 4 and Lower Address
zero.

Flow control
------------

The bridge advertises 64 posted headers, 1024 posted data credits, 32 non-posted headers,
32 non-posted data credits and infinite completion credits. Every cycle it releases
credits through ``*_rx_release_*`` and the controller adds them to its advertised limits.

* A posted TLP with a queue entry releases 1 PH and ``ceil(Length/4)`` PD (Length 0 counts
  1024 DWs) when its record leaves the posted queue: after the egress has started its
  last piece, which may still wait for TX ready, when it is dropped or consumed by a
  register write, or when the queue is flushed by a reset of the other port.
* A posted TLP dropped as a receiver overflow has no queue entry. This holds in two-way
  mode and on the receiving port of one-way mode, but not on the sender, whose credits
  follow the pacer. It releases 1 PH and ``ceil(Length/4)`` PD as if it had the record of a
  dropped TLP, so they leave after every earlier record of its direction.
* A non-posted request releases 1 NPH, and ``ceil(Length/4)`` NPD for a request with
  data, when the egress has taken its completion (local completions), which may be before
  the TX stream accepts it, or when its last piece has been issued (forwarded reads). A
  malformed one releases them when its drop leaves the local completer.
* A non-posted receiver overflow releases its 1 NPH and ``ceil(Length/4)`` NPD on the
  outputs three cycles after the cycle in which its start beat is on the RX stream, beside
  any other non-posted release of that cycle.
* In one-way mode the sender's posted credits follow the pacer instead (see
  `One-way mode`_).
* The credits of a TLP discarded by a reset may be released before its end beat has
  arrived.
* Records leave the posted queue in arrival order, so the record of a dropped or consumed
  TLP leaves only after every earlier record of its direction.

With payloads of at most 256 bytes a posted TLP takes at most four 64-byte rows of the
16 KB posted buffer, so 64 headers and 1024 data credits always fit. Space is reserved at
the start beat, and a TLP that finds none is a receiver overflow. A record's rows are free
again at most two cycles after it leaves the queue, which is no later than its credits are
released outside one-way mode.

Each port counts the non-posted credits it holds: 1 NPH and the NPD of every non-posted
request whose start beat it has received, receiver overflows included, less every NPH and
NPD it has released. A non-posted request whose start beat is on the RX stream in cycle t
is checked against the requests whose start beats came before t, less the releases that
were on ``*_rx_release_nph`` and ``*_rx_release_npd`` up to and including cycle t. It is a
receiver overflow when 32 or more NPH are then held, or when the NPD held plus its own would
exceed 32. A partner that keeps to its credits never causes one, because the bridge
releases NPH only after a request has left every queue, and no queue of non-posted
requests (the commit hold, the local completer's and the read path's) holds more than 32.
For example, a partner that has 32 reads outstanding, none of them released yet, and sends
a 33rd gets a Receiver Overflow for it, and that read's NPH is on the release outputs three
cycles after its start beat, while the 32 others come back as their completions leave or
their last pieces are issued. A reset of the port clears the count, because the controller
restarts its credits.

On TX the bridge keeps its own consumed counters per class, which start at zero when the
port's logic leaves reset. A TLP needing h header and d data credits of a class may start
only if, for both the header and the data counter, ``(limit - (consumed + need)) mod 2^W
<= 2^(W-1)``, with W 12 for headers and 16 for data, unless the class is infinite. The
data credits of a TLP are its payload bytes divided by 16, rounded up.

Ordering
--------

Each posted TLP that obtains a queue entry gets an arrival number. Each forwarded non-posted
request and forwarded completion carries a stamp, the number of posted TLPs of the same
ingress port that arrived before it, and leaves its egress port only after every one of them
has left the posted queue. A BAR0 read of port X executes only once every register write of
X that arrived before it has taken effect or been discarded, so it returns them, and it
takes its stamp when it executes, against the posted queue toward X. UR and CA completions
carry no stamp, and neither does any local completion on the sender's port in one-way mode.
Completions with Relaxed Ordering set ignore their stamp. Posted writes pass non-posted
requests and completions freely.

The scoreboard must accept exactly these orders:

* Posted writes from one port leave the other port in arrival order, and the pieces of
  one write in address order.
* A forwarded read, or a completion returned for a read, leaves after every posted write
  of its ingress port whose start beat was received before its own start beat. It may
  leave before posted writes that arrived after it.
* A BAR0 read completion on port Y leaves after every posted write toward Y whose start
  beat was received before the read's start beat. If the returned value was written by a
  posted TLP W from the other port, it also leaves after every posted write from that port
  that arrived before W and was neither dropped nor discarded.
* Local completions of one port leave in request arrival order.
* Everything else may be reordered: posted writes may pass reads and completions, and
  TLPs of different sources are interleaved by round robin.

Latency and throughput
----------------------

With the egress port idle, the header of a forwarded posted write leaves no more than 32
cycles after the start beat of the write arrives. This holds after a reset of either port
too, while the queue goes through the entries the reset flushed (see `BAR0 map`_), for a
write with nothing of its port ahead of it. Such a write may leave before the register
writes that the reset flushed have taken effect, but a forwarded write never passes a
register write or doorbell ring of its own port that is queued ahead of it, nor one whose
start beat came after the reset's first cycle. So a write queued behind a register write
or ring that waits for the flushed register writes leaves after that write has taken
effect. With N flushed entries that can be up to N + 8 cycles after the reset's first
cycle, more than 32 cycles after the write's start beat when N is large. Both directions together sustain
256-byte posted writes at the link rate of Gen4 x8 (at least 14.4 GB/s of payload per
direction) when partner credits are released at that rate.

AXI register map
----------------

Registers are 32 bits wide and addressed by byte, on 4-byte boundaries. Bits not named
in a register's fields read as zero and ignore writes. Address bits 1:0 are ignored. Writes must have
``wstrb`` 1111. A write with another strobe is ignored and answered SLVERR. Reads of
unmapped addresses return zero with OKAY and writes to them are ignored with OKAY.

A write is accepted, with ``awready`` and ``wready`` high together, in a cycle where
``awvalid`` and ``wvalid`` are both high and no write response is pending (``bvalid`` is
low); ``bvalid``
rises in the next cycle. A read is accepted when ``arvalid`` is high and no read response
is pending; ``rvalid`` rises two cycles after acceptance. A write takes effect at the end
of its acceptance cycle, so a read accepted in the same cycle returns the old value.

Global registers

========  ====================  ======  ======  ===========================================
Offset    Name                  Access  Reset   Fields
========  ====================  ======  ======  ===========================================
0x0000    ``ID``                RO      \-      0x49504E31
0x0004    ``BUILD``             RO      \-      bit 0 ``LUT_WINDOW_EN``, bit 1
                                                ``DOORBELL_EN``, bit 2 ``READ_PATH_EN``,
                                                bits 15:8 version (1)
0x0010    ``COMMIT``            WO      \-      bit 0: write 1 to start a commit. A write
                                                with bit 0 clear starts nothing. SLVERR
                                                while a commit runs
0x0014    ``COMMIT_STATUS``     RO      0       bit 0 busy, bit 1 last commit refused,
                                                bit 2 live epoch, bits 31:16 commits that
                                                went live (wraps, refused ones do not
                                                count)
0x0018    ``LOCK``              RW1S    0       bit 0 lock. Cleared only by ``rst_n``
0x0020    ``CPL_TIMEOUT``       RW      10000   bits 15:0 completion timeout in
                                                microseconds. Writes are clamped to 50 to
                                                50,000
0x0024    ``TICK_DIV``          RW      425     bits 9:0 clock cycles per microsecond
                                                (zero counts as one)
0x0028    ``PACER_CREDITS``     RW      \*      bits 7:0 posted header credits and bits
                                                23:12 posted data credits released per
                                                interval in one-way mode. Reset
                                                0x0004_0004 (4 headers, 64 data
                                                credits)
0x002C    ``PACER_INTERVAL``    RW      256     bits 15:0 pacer interval in cycles (zero
                                                counts as one)
0x0030    ``CONTAIN_STATUS``    RW1C    0       bit 0 containment (write 1 to leave), bits
                                                12:8 error type that entered it (kept
                                                after leaving until the next entry)
0x0034    ``CONTAIN_MASK``      RW      \*      bits 31:0, bit n enters containment on
                                                error type n. Reset 0x0046_0000 (Receiver
                                                Overflow, Malformed, Internal). Bit 17
                                                always reads 1
0x0040    ``IRQ_STATUS``        RW1C    0       bit 0 commit done, 1 commit refused, 2
                                                containment entered, 3 audit log not
                                                empty, 4 audit record dropped, 5 overflow
                                                drop, 6 error request on port H, 7 error
                                                request on port S
0x0044    ``IRQ_ENABLE``        RW      0       bits 7:0, one per ``IRQ_STATUS`` bit.
                                                ``irq`` is high while
                                                ``IRQ_STATUS & IRQ_ENABLE`` is nonzero
0x0050    ``LOG_STATUS``        RO      0       bits 8:0 records held (0 to 256), bits
                                                31:16 records dropped because the log was
                                                full (saturates)
0x0054    ``LOG_POP``           WO      \-      any write removes the oldest record
0x0058    ``TIME_US``           RO      0       free-running microsecond counter
0x0060    ``LOG_DATA0..7``      RO      0       the oldest record, eight words (see
                                                `Audit log`_). Zero when the log is empty
========  ====================  ======  ======  ===========================================

The ``IRQ_STATUS`` bit of an event is set in the cycle after the event. Writing 1 clears a
bit, and an event in the same cycle as the clear leaves the bit set.

``LOG_DATA0..7`` and ``LOG_STATUS`` show the log as it is at the end of the cycle before
the read is accepted, so a read accepted in the cycle after a ``LOG_POP`` write already
sees the next record. A ``LOG_POP`` write to an empty log does nothing.

``IRQ_STATUS`` bit 3 is set when a record is stored and bit 4 when a record is dropped
or lost. Both bits are set two cycles after the record reaches the log, as the error
request bits 6 and 7 are set two cycles after the request is queued.

Counters. Port H's counters start at 0x0200 and port S's at 0x0280, one word each, in
this order. Each counts events caused by TLPs that arrived on its port, except
``RESET_DISCARD`` and ``BME_DISCARD``, which count records discarded because of that
port's reset or its Bus Master Enable. Counters wrap, and a write of any value clears one.
A counter changes two cycles after the event it counts, and a clear and an increment
arriving at the counter in the same cycle leave the increment's value. Counters count
decisions: a write decided by rule 10 counts in ``FWD_POSTED`` even if it is later
discarded at egress (then also in the egress port's ``BME_DISCARD``) or by a reset (then
also in ``RESET_DISCARD``). Rule 6 looks at the destination's reset when the request is
decided, at most 8 cycles after its end beat, so a write near a reset edge of its
destination may be counted under either rule. A TLP whose end beat arrives in the 8
cycles before its own port's reset starts may be lost in the pipeline without being
counted or reported, and a TLP whose end beat has not arrived when the reset starts is
lost.

``RESET_DISCARD`` counts what a reset took away, once for each TLP: the writes decided by
rule 10 and the doorbell rings that the reset discards (see `Resets`_). A ring counts
because a discarded ring never sets its bit, and the counter is the only trace of that.
Every other posted TLP that the reset discards counts only under its own decision. A TLP
dropped by a rule counts in ``DROP_POSTED`` or its error counter, also when rule 6
dropped it because of this very reset, and a register write other than a ring counts
nowhere. A TLP whose start beat had arrived but which was not yet decided when the reset
discarded it is counted when its decision comes, at most 8 cycles after its end beat. For
example, a write from port H whose start beat arrives while port S is in reset, and which
is decided while S is still in reset, adds 1 to H's ``DROP_POSTED`` and nothing to S's
``RESET_DISCARD``. A write that ends 2 cycles before S's reset adds 1 either to H's
``DROP_POSTED`` or to both H's ``FWD_POSTED`` and S's ``RESET_DISCARD``.

======  ====================  ===============================================================
Offset  Name                  Counts
======  ====================  ===============================================================
0x00    ``RX_TLP``            TLPs received (every start beat decoded, overflow included),
                              counted for a request when it is decided and for a completion
                              when it is checked
0x04    ``FWD_POSTED``        posted writes forwarded (decided by rule 10)
0x08    ``FWD_NP``            non-posted requests forwarded
0x0C    ``DROP_POSTED``       posted requests dropped by rules 2 and 6 to 9
0x10    ``UR``                requests answered or reported UR
0x14    ``CA``                requests answered CA
0x18    ``MALFORMED``         malformed TLPs
0x1C    ``POISONED``          poisoned TLPs (requests and accepted completions)
0x20    ``UNEXPECTED_CPL``    unexpected completions
0x24    ``CPL_TIMEOUT``       completion timeouts of pieces issued on this port
0x28    ``OVERFLOW``          receiver overflows: posted ones outside the one-way sender,
                              and non-posted ones
0x2C    ``OVERFLOW_DROP``     one-way overflow drops counted on this port as the receiver
0x30    ``RESET_DISCARD``     forwarded writes and doorbell rings discarded by this port's
                              reset
0x34    ``BME_DISCARD``       posted writes toward this port discarded at egress
0x38    ``ERR_SENT``          error requests accepted by this port's controller
======  ====================  ===============================================================

Shadow set. Port H's block starts at 0x0400 and port S's at 0x0440. Reading an address
from 0x0800 to 0x08FF returns the live copy in force of the shadow register 0x0400 lower.
Shadow writes while a commit runs are ignored and answered SLVERR. Everything resets to
zero, so all windows are closed.

=======  =====================  ==============================================================
Offset   Name                   Fields
=======  =====================  ==============================================================
+0x00    ``DWIN_CTRL``          bit 0 enable, bit 1 allow posted, bit 2 allow non-posted, bits
                                13:8 size exponent (20 to 36, other values disable)
+0x08    ``DWIN_TARGET_LO``     target base bits 31:0 (bits below the size are ignored)
+0x0C    ``DWIN_TARGET_HI``     target base bits 63:32
+0x10    ``LWIN_CTRL``          as ``DWIN_CTRL``, for the lookup-table window
0x0480   ``MODE``               bit 0 one-way mode, bit 1 direction (0: H sends to S, 1: S
                                sends to H)
0x0490   ``SECURE_RANGE0``      +0x0 bits 31:12 base bits 31:12 and bit 0 enable, +0x4 base
                                bits 63:32, +0x8 bits 31:12 limit bits 31:12, +0xC limit bits
                                63:32. The limit is the last 4 KB page in the range
0x04A0   ``SECURE_RANGE1``      as range 0
0x04B0   ``SECURE_RANGE2``      as range 0
0x04C0   ``SECURE_RANGE3``      as range 0
=======  =====================  ==============================================================

Segment tables: port H's 128 segments start at 0x1000 and port S's at 0x1400, 8 bytes
each. Word +0x0 holds bit 0 valid and bits 31:13 of the target base (bits below the
segment size are ignored), word +0x4 bits 63:32. They read as zero when
``LUT_WINDOW_EN`` is 0.

BAR0 map
--------

Each port's BAR0 is 16 KB and the register offset is address bits 13:0. An access is
one DW at any DW offset or two DWs at an 8-byte aligned offset (the size rule of
`Requests and their decode`_), and a two-DW access reads or writes both DWs it
covers, whatever registers they are. Offsets not listed read as zero and ignore
writes. Reads have no side effects. Writes honour the byte enables.

========  ===================  ======  ========  ============================================
Offset    Name                 Access  Reset     Meaning
========  ===================  ======  ========  ============================================
0x0000    ``DB_STATUS``        RW1C    0         Doorbell bits rung by the other side
0x0004    ``DB_MASK``          RW      all ones  Bit set: the doorbell raises no MSI-X event
0x0008    ``DB_RING``          WO      \-        Bits written as 1 are set in the other
                                                 side's ``DB_STATUS``. Reads as zero
0x000C    ``DROP_COUNT``       RO      0         One-way overflow drops counted on this side
                                                 as the receiver (present in every build)
0x0100    ``SCRATCH0..15``     RW      0         16 scratchpads, shared by both sides
0x2000    MSI-X table          RW      \*        32 entries of 16 bytes: +0x0 message address
                                                 bits 31:2 (bits 1:0 read as zero), +0x4
                                                 address bits 63:32, +0x8 message data, +0xC
                                                 vector control (bit 0 mask). Reset: address
                                                 and data zero, mask 1
0x3000    MSI-X PBA            RO      0         8 bytes. Bit n of the DW at 0x3000 is the
                                                 pending bit of vector n, and the DW at
                                                 0x3004 reads as zero
========  ===================  ======  ========  ============================================

The controller's MSI-X capability must point at BAR0 with table offset 0x2000, table
size 32 and PBA offset 0x3000. Reserved bits of vector control read as zero.

A doorbell ring is a write that enables at least one byte of ``DB_RING``. It travels to
the other side as a marker in the posted queue and sets the bits when it reaches the
head, so the MSI-X write it causes never passes data written before the ring. Every
other register write (``DB_STATUS``, ``DB_MASK``, the scratchpads and the MSI-X table)
travels the same way, as a record in the posted queue from its own port, and takes effect
when it reaches the head, once the egress has started the last piece of every earlier
posted TLP from that port (see `Flow control`_). A port's
register writes therefore take effect in the order they arrived.

A reset of the writer's own port discards the records queued at its first cycle, and a
record that reaches the head in that cycle is discarded too. The port's own doorbell
registers and MSI-X table return to their reset values anyway. A reset of the other port
discards the data and rings queued toward it, but not the writer's writes to its own
``DB_STATUS``, ``DB_MASK`` and MSI-X table: those queued at the reset's first cycle, and
those whose queue entry the reset flushes before they are decided, still take effect. They
take effect in arrival order, before any later register write of that port and before a
BAR0 read of that port that arrived after them executes. The queue goes through the
flushed entries at one per cycle from the first cycle of the reset, and reaches an entry
whose record is still to come in the cycle after the record comes. A write with N flushed
entries ahead of it therefore takes effect no later than N + 8 cycles after that first
cycle or 8 cycles after its own decision, whichever is later, unless writes from an
earlier reset of that port are still waiting. With at most 64 entries queued, a write that
was queued when the reset started takes effect within 72 cycles. A scratchpad write is
discarded when a reset of either port starts while it waits, that is when its start beat
came in the reset's first cycle or before and it has not yet taken effect, because the
data written ahead of it went toward the reset port. A scratchpad write whose start beat
comes after the first cycle of the other port's reset takes effect when it is decided, in
order with the other register writes of its port as above, unless a further reset starts
before it has taken effect. A register write that takes effect when it is decided (in one-way
mode, below) does not wait, so no reset of the other port discards it. A discarded register
write counts nowhere.

While the queue goes through flushed entries, a register write or doorbell ring of the
port that reaches the head waits there until the last flushed entry has been gone through,
so it keeps its order with the flushed register writes. A forwarded write that reaches the
head waits there too while a register write whose start beat came after the reset's first
cycle is still to take effect, so that it does not pass that write. Other forwarded writes
of the port leave as usual, also while the queue goes through flushed entries (see
`Latency and throughput`_), so they may pass the flushed writes to the port's own
``DB_STATUS``, ``DB_MASK`` and MSI-X table, which the other port cannot read.

In one-way mode the register writes of both ports take effect when they are decided, from
the flip of a commit entering the mode until the flip of a commit leaving it, because the
sender must see the same results whatever the receiver does. A write of the sender whose
start beat arrived while the mode was live also takes effect when it is decided after a
commit leaving the mode has flipped, whether or not it found room in the queue. The
writes of that port decided before and after the flip therefore keep their arrival order,
and the first write that waits in the queue again is one whose start beat came after the
flip. While a commit entering the mode decides the receiver's requests as the receiver's
(see `Entering and leaving`_), a register write of either port waits in its queue as
usual, but takes effect when decided if the queue from its port holds no write, no ring
and no register write and none is on its way there, which is the point at which it would
reach the head anyway. The receiver's writes toward the sender are dropped in that phase,
so once its queue holds none of these, the receiver's register writes no longer wait.

Doorbell bit n belongs to MSI-X vector n. The vector gets an event when a ring carries
bit n as 1 while ``DB_MASK`` bit n is clear, also when ``DB_STATUS`` bit n is already
set, or when a write changes ``DB_MASK`` bit n from 1 to 0 while ``DB_STATUS`` bit n is
set. A ring is decided by the mask as it was before a mask write in the same cycle,
and an unmask by the status after a ring or clear in the same cycle, so a ring that
meets the unmask of its own bit raises one event and is never lost.

An event sends the MSI-X write if the vector is unmasked, the port's MSI-X Enable and
Bus Master Enable are set, the Function Mask is clear and the port is not the sender
of live one-way mode. Otherwise it sets the vector's PBA bit. A pending vector sends
once, and its PBA bit clears, as soon as all these conditions hold. Events of a vector
whose message has not yet been handed to the egress, or is handed over in the cycle of
the event, are merged into that message. For example, three rings of a masked vector
followed by its unmask give one MSI-X write.

An MSI-X write is a posted MWr of one DW to the entry's address with its data, First
DW BE 1111, the port's requester ID, TC 0 and attributes 0. Each port sends one at a
time, lowest vector first among the vectors that may go. An event owes its message from
the next cycle, so the message is handed to the egress one cycle after the event at the
earliest. The conditions and the entry are read when the message is handed to the
egress, and a message already handed over is sent even if they change. A message that waits behind an earlier one goes to the
PBA if its vector or the port is masked before it is handed over.

Control plane and commit
------------------------

The shadow set (both sides' windows, segments and policies, one-way mode and direction,
secure ranges) has two live copies. Each TLP samples the live epoch as it enters
translation and is decided by that copy. Writing ``COMMIT`` starts a commit:

1. Check. If the lock is set, the commit is refused when any enabled host-side window or
   valid segment of an enabled host-side lookup-table window that allows posted or
   non-posted traffic has a target range overlapping an enabled shadow secure range, or
   when the shadow secure ranges differ from the live ones in any bit, disabled ranges
   included. A refused commit changes nothing and sets ``COMMIT_STATUS`` bit 1.
2. Hold and drain. New non-posted requests to the affected windows wait at the input of
   translation. The hold is in force at most 300 cycles after the ``COMMIT`` write is
   accepted, also while the management port reads registers meanwhile. A window is
   affected when one of its own shadow registers (``DWIN_*`` or ``LWIN_CTRL`` and the
   side's segments) was written since the last commit that went live, and every window is
   affected when ``MODE`` or a secure range was written. A request waits when it hits an
   affected window's BAR, and once one request of a port waits, every later non-posted
   request of that port waits behind it, so they keep their order. Malformed requests and
   receiver overflows never wait, and a receiver overflow passes the requests that wait.
   Posted writes are never held here, because a held posted write stops the partner's
   posted credits and the partner may not send the awaited completions past its own
   posted writes. The commit waits until every read through an affected window has
   received all its data or ended. Meanwhile the segment shadow is copied into the
   inactive live table.
3. Flip. The live copy and the epoch change in one cycle between two TLPs. Waiting
   requests are then decided under the new copy, in their order, in cycles in which the
   port has no newly received TLP to decide, so posted writes received meanwhile may be
   decided first. A commit goes live within 2,000 cycles after its last affected read
   drains. A commit that enters or leaves one-way mode also waits for the conditions of
   `Entering and leaving`_, and goes live within 2,000 cycles after the last of them
   holds.

Completions route home through their tracker entry and never consult the window set, so
a remap never misroutes a completion.

One-way mode
------------

In one-way mode from X (sender) to Y (receiver) only posted memory writes and doorbell
rings pass from X to Y. Everything from Y is filtered at Y's translation by rules 2 and 7,
and nothing reaches X from Y: no completion, message, doorbell, scratchpad write or MSI-X
write. X's non-posted requests to its windows are answered CA by rule 5, and X's BAR0
reads by its local completer, both without a stamp. X takes no doorbell ring and sends no
MSI-X write (its events set PBA bits).

Pacer
~~~~~

While the mode is live and no commit that leaves it is running, X's posted credits are
released by a pacer and by nothing else. The releases of X's records as they leave the
queue are withheld. The pacer counts the credits X is owed: 1 PH, and ``ceil(Length/4)``
PD for a TLP with data, for every posted TLP received from X (dropped, malformed and
BAR0 writes included, and receiver overflows of two-way mode), less every posted credit
released to X. Every ``PACER_INTERVAL``
cycles it releases the smaller of the ``PACER_CREDITS`` header field and the owed
headers, and likewise for data. The first release comes ``PACER_INTERVAL`` cycles after
the flip cycle, and the interval restarts when the pacer resumes after a refused commit.
In this section the flip cycle is the first cycle in which the new set is live, which is
the cycle in which ``IRQ_STATUS`` bit 0 is set. The
pacer never looks at the queue or at Y. A reset of X's port clears the count and restarts
the interval, because X's controller restarts its credits. For example, with ``PACER_CREDITS`` 0x0004_0004
and ``PACER_INTERVAL`` 256, X receives at most 4 headers and 64 data credits (1 KB) every
256 cycles, about 1.7 GB/s at 425 MHz.

A receiver overflow of X in two-way mode owes X its credits like any other received TLP,
and they are released behind X's earlier records. When X becomes the sender while they are
still owed, because X's writes ahead of the overflow were still queued at the flip, the
pacer releases them at its rate with the rest of what X is owed. For example, if Y withholds
its posted credits while X overruns its own and 20 writes of 256 bytes overflow, the 64
queued writes and the 20 overflows are owed at the flip, and the pacer returns all 84
headers and 1344 data credits at 4 headers and 64 data credits per interval.

The non-posted check stays in force on X. X's count moves only with X's own requests and
their releases, which in the mode come from X's local completer alone, because rule 5
answers every request to a window. The check comes before the table, so X's partner sees
the same overflows whatever Y does.

A posted TLP of X that finds no room at its start beat is decided by the table as usual.
If rule 10 would forward it, or it is a doorbell ring, it is an overflow drop: it is
counted in Y's ``OVERFLOW_DROP`` counter and BAR0 ``DROP_COUNT``, sets ``IRQ_STATUS`` bit
5, writes an audit record with reason 12 and is not an error. A ring dropped this way
still executes the other registers its write covers. Every other decision is taken as
with room: X's BAR0 register writes take effect and X's error reports (malformed,
poisoned, UR) are sent, so X sees the same results whatever Y does.

Entering and leaving
~~~~~~~~~~~~~~~~~~~~

A commit enters the mode when the shadow ``MODE`` enables it and the live one does not,
or names the other direction. Writing ``MODE`` affects every window, so all non-posted
requests to windows wait. The drain then waits until both read paths are empty: every
read has ended with its one outcome, every completion has been sent and every orphan has
retired. Next, Y's posted requests are decided as those of the one-way receiver (rules 2
and 7) although the mode is not yet live, so Y's writes toward X are dropped and logged
and Y's BAR0 writes to its own registers still take effect. The register writes of both
ports keep their order with their ports' posted writes in this phase (see `BAR0 map`_).
The flip waits until the posted queue toward X holds no write, no doorbell ring and no
register write, the posted queue from X holds no register write and none is on its way
there, no posted BAR0 write of X is in the last three cycles before its decision, and the
last beat of every write from Y has left X's TX stream. After the flip nothing that came
from Y is queued toward X. Once Y's requests have been filtered for 16 cycles and the flip
waits only for X's own register writes (a register write queued in the posted queue from X
or on its way there, a posted BAR0 write of X in the last three cycles before its decision,
or one that the queue is still writing to X's registers), X's ``s_*_rx_ready`` goes low in
the next cycle, or after the end beat of a TLP whose start beat was taken, and stays low
until the flip cycle, in which it is high again. A TLP is never held between its beats,
because its record, and so the flip, waits for its end beat. X then adds nothing, its
register writes leave its queue in order behind its data as Y's egress sends it, and the
flip follows. With the posted queue from X full (64 entries, 16 KB) and Y's TX stream
ready in 9 of 10 cycles, that takes about 400 cycles. Register writes of X therefore keep
their order with X's posted writes up to the flip, and after it none is queued. A BAR0 read
completion of X that was stamped before the flip no longer waits for its stamp after it.

A commit leaves the mode when the live ``MODE`` enables it and the shadow does not, or
names the other direction (a change of direction both leaves and enters). The pacer stops
at the end of the cycle in which the ``COMMIT`` write is accepted, so a grant of that
cycle still shows on the release outputs in the next one. The flip waits until, for headers and for data,
the credits X is owed are at least the credits of X's records still in the queue, so the
queue's free space covers every credit X holds. In the cycle after the flip cycle the
port releases every owed credit except those of X's records still queued, which are
released as the records leave. A receiver overflow of X from before the mode counts here
as a queued record while an earlier record is still queued, so its credits also leave
behind that record, as the flow control rules say. A commit that stays in the mode changes nothing of the pacer.

The isolation property: from the flip into one-way mode until a commit leaving it is
requested, every output of X's port (TX stream, receive releases and initial credits,
``s_*_rx_ready`` and error requests) is the same cycle for cycle across runs that differ
only in Y's inputs (RX stream, TX ready, partner credits, config shadow, error ready and
Y's port reset). The management port is trusted and sees both sides.

Error requests
--------------

``m_*_err_type`` is the bit position of the error in the AER Uncorrectable Error Status
register. The controller owns severity, masking and the message. Requests are queued per
port (16 deep) and sent in order. When the queue is full a further request is not sent,
but the event is still counted and logged.

=====  ==========================  ============================================================
Code   Error                       Raised for
=====  ==========================  ============================================================
12     Poisoned TLP Received       poisoned requests and accepted poisoned completions
14     Completion Timeout          a piece issued on this port that timed out
15     Completer Abort             CA completions the bridge sends
16     Unexpected Completion       completions that match no live piece or break its rules
17     Receiver Overflow           posted TLPs without room, except on a one-way sender, and
                                   non-posted requests beyond the non-posted credits
18     Malformed TLP               malformed TLPs
20     Unsupported Request         UR completions the bridge sends and posted requests of
                                   rules 1, 3 and 4
22     Uncorrectable Internal      reserved for internal faults
=====  ==========================  ============================================================

A port can raise several requests in one cycle. They enter its queue in this order: the
translator's decision, a malformed completion, an unexpected or poisoned completion, a
completion timeout, a Completer Abort generated by the bridge. When the queue has room
for fewer than all of them, the first ones in this order are queued and the rest are not
sent. A request that leaves the queue in the same cycle frees its entry only for the
next cycle.

Containment
-----------

An error whose type bit is set in ``CONTAIN_MASK`` enters containment (Receiver Overflow
always does). In containment every new request is refused by rule 7, queued and live reads end with
CA, arriving completions are dropped and logged, and queued posted writes drain normally.
Writing 1 to ``CONTAIN_STATUS`` bit 0 leaves containment. If a new containing error arrives
in the same cycle, containment stays.

In live one-way mode containment changes nothing the sender can see, whichever port
caused it. The sender's non-posted requests get CA by rule 5 before rule 7, its posted
writes are dropped by rule 7 without an error request, and a
completion it receives matches no live read in either case, so it is reported as
unexpected on the sender as without containment.

Audit log
---------

The log holds 256 records and keeps the oldest when full. In each cycle it stores at
most two records, in this order: one arrival record of port H, one of port S, and one
slow record when fewer than two arrival records came. Slow records wait in a queue until
a cycle has a free slot. A record that finds the log full is dropped and counted in
``LOG_STATUS`` bits 31:16, also in a cycle in which ``LOG_POP`` is written, because a pop
frees its entry only for the next cycle. The count also takes records that were lost
before they reached the log, when the 8-entry arrival queue of a port or the 8-entry slow
queue was full. This does not happen while each port's arrival records come at most one
per cycle on average and no source is more than seven cycles behind another.

=================================  ======  ==========  ===========  ==========  ======  =======================
Record                             Reason  Error type  Port         Epoch       Posted  Header
=================================  ======  ==========  ===========  ==========  ======  =======================
Rejected, filtered or dropped TLP  table   reported    arrival      the TLP's   TLP's   as received
Malformed completion               1       18          arrival      0           0       as received
Unexpected completion              13      16          Y            the piece   0       as received
Accepted poisoned completion       2       12          Y            the piece   0       as received
Completion timeout                 15      14          Y            the piece   0       the piece's MRd
Reset or Bus Master Enable         15      0           that port    0           1       DW0 bits 7:0 hold the
discard                                                                                 number of records
Containment entry                  9       the cause   the cause's  0           0       zero
Commit that went live              0       0           0 (H)        the new     0       zero
=================================  ======  ==========  ===========  ==========  ======  =======================

Each source keeps its records in order: a port's translator in the order of its decisions,
its parser and its read path in arrival order, and the timeouts of a port in issue order.
Records of different sources may pass each other on their way to the log. For example, a
malformed write received on port H just after an unexpected completion on H may be stored
ahead of that completion's record.

A discard record stands for the writes and rings that one port's ``RESET_DISCARD`` and
``BME_DISCARD`` count in one cycle, so the discard records of a reset add up to what it
adds to ``RESET_DISCARD``. The port of a containment entry is that of the first
containing event of its cycle, taking port H's events before port S's and each port's in
the request order above. A Completer Abort generated by the bridge writes no record,
because the timeout, reset or containment that caused it has its own. A malformed
request's record carries the epoch it sampled as it entered translation. An unexpected
completion whose tag belongs to no live piece has no epoch of its own, and the epoch bit of
its record is not defined.

Without the read path (``READ_PATH_EN`` 0) every completion that is not malformed is
logged as unexpected (reason 13) on the port that received it.

The oldest record reads through ``LOG_DATA0..7``:

====  ===========================================================================
Word  Contents
====  ===========================================================================
0-3   Header DW0 to DW3 as received (DW3 zero for a 3-DW header)
4     bits 3:0 audit reason, 8:4 error type (zero if none), 9 port (0 H, 1 S),
      10 epoch, 11 posted
5     ``TIME_US`` when the record was written
6-7   zero
====  ===========================================================================

Audit reason codes: 1 malformed, 2 poisoned, 3 unsupported type, 4 one-way receiver BAR0
write, 5 BAR0 size rule, 6 outside window, 7 one-way sender non-posted, 8 destination
unavailable, 9 one-way receiver or containment, 10 policy, 11 secure range, 12 overflow,
13 unexpected completion, 14 no read path, 15 discarded (reset, Bus Master Enable or
timeout).

Resets
------

No port accepts a transfer while the logic behind it is in reset. ``s_*_rx_ready``,
``m_*_err_valid`` and the AXI4-Lite ready signals are low in every cycle in which the reset
input is low. ``m_*_tx_valid`` and the releases are low from the cycle after the first
clock edge of the reset until it ends. For the signals of a port the reset is ``rst_n`` or
that port's reset, and for the AXI4-Lite slave it is ``rst_n``.

* ``rst_n`` clears everything, the lock included, and leaves every window closed.
* A port reset clears the port's parser, credit state, egress, local completer, doorbell
  status and mask (the mask to all ones), MSI-X table (every vector masked) and PBA, and
  any MSI-X write not yet sent. Posted records queued toward the port, and records
  accepted from the port but not yet sent, are discarded at once, so the port's buffers
  are empty when its credits restart. Precisely, when port Y's reset is asserted, every
  posted TLP of either direction through Y whose start beat was received in that cycle or
  earlier, and whose first beat has not yet left on the egress port, is discarded,
  whatever stage it has reached. The same holds in every further cycle of the reset.
  Among them, the other port's register writes to its own ``DB_STATUS``, ``DB_MASK`` and
  MSI-X table still take effect, and so do its scratchpad writes whose start beat came
  after the first cycle of the reset (see `BAR0 map`_). The
  forwarded writes and doorbell rings among them are counted in Y's ``RESET_DISCARD`` and
  logged. A TLP that was not yet decided is counted when its decision makes it one of
  them (see `AXI register map`_). A ring has left once it reaches the head of its queue
  and sets its bits. A ring from Y sets its bits if it reached the head before the first
  cycle of the reset. One that reaches the head in that cycle is discarded and counted.
  When records from the other port are discarded because this port reset, their credits
  are released to the other port. Credits of the port's own discarded records are not
  released, because the port restarts from its initial credits.
  A write from the port whose piece is being sent on the other port when the reset starts
  has that piece finished with ``m_*_tx_poison`` asserted on its remaining beats, and its
  later pieces are discarded. The piece being sent is the one the egress builder has
  started, which may still wait for ready, so at most one piece of such a write leaves
  after the reset began, as the first posted write on that TX stream, and it is poisoned.
  A piece whose start beat is on offer when the reset starts counts as started and is
  finished poisoned. Such a write counts in ``RESET_DISCARD`` when any of its pieces had
  not started. Error requests still queued for the port are discarded. A TLP being sent on
  the port itself is abandoned, because the port's TX stream is in reset, and a write
  whose start beat was on offer there when the reset started counts as started, so it is
  not counted in ``RESET_DISCARD``. Reads that the bridge issued on
  the port end with CA toward their requesters. Reads the port itself issued stay in the
  tracker until their completions arrive or time out, and their data is discarded.
* While a port is in reset, requests from the other port toward it are refused by rule 6.
* Scratchpads, the control registers and the audit log keep their state across a port
  reset.

Where requests meet
-------------------

============================================  ===============================================
Case                                          Outcome
============================================  ===============================================
Both sides write one scratchpad in a cycle    Bytes written by both take the secure side's
                                              value, other bytes take the only writer's
Doorbell ring and status clear of one bit     The bit ends set, so no ring is lost. The ring
                                              raises an event if the bit is unmasked
Doorbell ring and ``DB_MASK`` unmask of its   The bit ends set and the vector gets one event
bit in one cycle
``DB_MASK`` unmask and ``DB_STATUS`` clear    No event unless a ring of that cycle leaves the
of one bit in one two-DW write                bit set
MSI-X mask write and a doorbell event in one  The message sees the new mask, because it
cycle                                         is handed over one cycle after the event at
                                              the earliest
Unmask of a vector with its PBA bit set       The message is sent once and the PBA bit
                                              cleared
Vector masked while its message waits behind  The message stays pending in the PBA
an earlier one
MSI-X Enable, Bus Master Enable or Function   Owed vectors stay in the PBA and each is sent
Mask turned off with vectors owed             once, lowest first, when all conditions hold
                                              again
Scratchpad write of port H queued behind      Discarded with the write. A BAR0 read of the
H's data when H's or S's reset starts         scratchpad from either port returns the old
                                              value
Write of port H to its own ``DB_STATUS``,     Discarded with the write when H resets. When
``DB_MASK`` or MSI-X table queued behind H's  S resets it takes effect, after every earlier
data when a reset starts                      register write of H and before H's later ones
Scratchpad write of port H whose start beat   Takes effect when decided, after every earlier
comes while S is in reset, after the reset's  register write of H that S's reset flushed, and
first cycle                                   before H's later writes leave or take effect
MSI-X table write to the entry of a message   The message carries the entry as it was
being handed to the egress in that cycle
Port reset with doorbells set or MSI-X        Status, mask, table and PBA return to their
writes owed                                   reset values and nothing owed is sent
Shadow write while a commit runs              Ignored, SLVERR
``COMMIT`` write while a commit runs          Ignored, SLVERR
AXI read and write of one register in one     The read returns the old value
cycle
Last completion and its timeout in one cycle  The completion wins, the piece is complete
Completion reusing a quarantined tag          Unexpected completion, dropped and logged
Stale completion of a piece that timed out,   Checked against the new piece like any other,
after its tag went to a new piece             so it is unexpected unless it fits that piece
                                              exactly
Flush of a piece whose completion fails its   The piece ends once, by the flush. No
commit as the flush ends, and the piece's     Completion Timeout is counted, logged or
timeout in the next cycle                     reported for it
Remap while a read through the window is      The flip waits for the read, which finishes
half complete                                 under its own epoch
One-way mode switched on with reads           Entry waits until both trackers are empty
outstanding from either side
Egress MPS shrinking during a commit          Independent: every piece samples MPS at its
                                              start
Extended Tag Field Enable cleared while a     The offer is withdrawn and made again with a
piece with a tag above 31 waits for credits   tag from 0 to 31. Pieces already issued keep
                                              their tags
Extended Tag Field Enable cleared with more   No piece is issued until fewer than 16 are
than 16 pieces live                           live
Completion with T9 or T8 set whose low byte   Unexpected completion, dropped and logged
is the tag of a live piece
Bus Master Enable cleared with writes queued  The queued writes are discarded at egress and
toward the port                               counted
Port reset with a TLP being sent from that    The TLP is finished poisoned
port's queue
Containment exit and a containing error in    Containment stays
one cycle
Counter clear and increment in one cycle      The counter holds the increment
Two error requests for one port               Sent in event order
============================================  ===============================================
