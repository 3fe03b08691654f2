Markab-NTB interface specification
==================================

Markab-NTB is a PCIe 5.0 x8 non-transparent bridge between two independent
PCIe hierarchies, called side A and side B. Each side sees one Type 0 endpoint
function of the bridge. A request that enters on one side and hits an enabled
window leaves on the other side as a new request issued by that side's
function. Its completions are collected, put back in address order and
returned to the original requester. The bridge runs on one clock, ``clk`` at
400 MHz, with one synchronous active-low reset ``rst_n``.

A direction is named by the side a request enters. Direction A2B carries
requests from host A into hierarchy B and their completions back to A. In the
rules below, X is either side and Y is the other one.

This document specifies what you see at the ports and in the registers. It is
complete enough to verify the block without reading its RTL.

Ports
-----

Every port is synchronous to ``clk``. Ports named ``_a`` belong to side A and
exist again as ``_b`` for side B.

.. list-table::
   :header-rows: 1
   :widths: 30 8 12 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_rx_a_data``
     - in
     - 1024
     - Receive stream data
   * - ``s_rx_a_valid``, ``s_rx_a_ready``
     - in, out
     - 1, 1
     - Receive stream handshake
   * - ``s_rx_a_sop``, ``s_rx_a_eop``
     - in
     - 2, 2
     - Start and end of a TLP, one bit per 512-bit half
   * - ``s_rx_a_last_dw``
     - in
     - 8
     - Index (0 to 15) of the last DW of a TLP that ends in half h, in bits [4h+3:4h]
   * - ``s_rx_a_nullify``
     - in
     - 2
     - Nullify, per half, meaningful with ``eop``
   * - ``m_tx_a_*``
     - out
     - as above
     - Transmit stream, same format (``m_tx_a_ready`` is an input)
   * - ``s_fc_a_ph``, ``_nph``, ``_cplh``
     - in
     - 8 each
     - Transmit header credit limits (CREDIT_LIMIT) from the data link layer
   * - ``s_fc_a_pd``, ``_npd``, ``_cpld``
     - in
     - 12 each
     - Transmit data credit limits
   * - ``s_fc_a_inf``
     - in
     - 6
     - Infinite flags in the order PH, PD, NPH, NPD, CPLH, CPLD (bit 0 is PH)
   * - ``m_rxfc_a_ph_ret``, ``_nph_ret``
     - out
     - 2 each
     - Receive header credits returned in this cycle
   * - ``m_rxfc_a_pd_ret``, ``_npd_ret``
     - out
     - 7 each
     - Receive data credits returned in this cycle
   * - ``m_rxfc_a_init_ph``, ``_init_nph``, ``_init_cplh``
     - out
     - 8 each
     - Initial header credit advertisement
   * - ``m_rxfc_a_init_pd``, ``_init_npd``, ``_init_cpld``
     - out
     - 12 each
     - Initial data credit advertisement
   * - ``m_rxfc_a_init_valid``
     - out
     - 1
     - The data link layer may complete flow-control initialization
   * - ``link_up_a``
     - in
     - 1
     - DL_Up level of side A
   * - ``hot_reset_a``
     - in
     - 1
     - Hot reset received on side A, one-cycle pulse
   * - ``s_apb_a_paddr``
     - in
     - 16
     - APB4 address of management port A
   * - ``s_apb_a_psel``, ``_penable``, ``_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_a_pwdata``, ``_pstrb``, ``_pprot``
     - in
     - 32, 4, 3
     - APB4 write data, strobes and protection (ignored)
   * - ``s_apb_a_pready``, ``_prdata``, ``_pslverr``
     - out
     - 1, 32, 1
     - APB4 response

MSI-X writes and messages leave on the transmit stream as ordinary TLPs.
Nothing else is on the boundary.

TLP streams
-----------

A beat is 1024 bits, split into half 0 (``data[511:0]``) and half 1
(``data[1023:512]``). DW k of a beat is ``data[32k+31:32k]``. Inside a DW the
first byte on the wire is in bits [31:24], so header fields sit at the bit
positions of the PCIe figures (Fmt is DW0[31:29], Length is DW0[9:0]). Payload
bytes follow the same rule: payload byte 4i is in bits [31:24] of payload DW i.

A TLP starts only at DW0 of a half, so each half holds at most one start and at
most one end. A TLP may end in half 0 and another start in half 1 of the same
beat. When TD is set, the digest is the last DW of the TLP. ``last_dw`` of a
half gives the index of the TLP's last DW within that half and is valid with
``eop`` of that half. ``nullify`` is valid with ``eop`` and marks a TLP that the
sender wants discarded.

On the receive stream, ``valid`` may drop between beats of a TLP. The bridge
holds ``s_rx_x_ready`` low while ``rst_n`` is low. Otherwise it drops
``ready`` when its request queue of six records is nearly full, for one cycle
after the first beat that carries posted payload following a posted TLP whose
received size did not match its Length, or a link-down that cut off a posted
TLP, while the posted buffer holds nullified writes beyond its reserve, while
a posted TLP within the link partner's credits waits for buffer space (see
`Receive credits`_), and while the completion buffer's column write queues
are nearly full. During a wait for space the bridge takes at most one beat
after the header beat and keeps it, so no beat is lost or reordered. The
request queue fills only when configuration or BAR0 accesses arrive faster
than the register arbiter serves them. Note that completions share the
stream, so in these cases they wait too.

On the transmit stream, once ``valid`` is high, ``valid`` and every field
stay stable until ``ready`` is high, except that a down of the side withdraws
the beat (see `Containment sequence`_). ``valid`` may drop inside a TLP only
while the payload of a cut-through posted write has not arrived yet. The
bridge sets ``nullify`` with ``eop`` on a TLP whose payload failed after its
header left (see `Errors`_). A receiver, and therefore a testbench, returns
no credit for a nullified TLP.

Flow control
------------

Transmit credits
~~~~~~~~~~~~~~~~

``s_fc_x_*`` carry the CREDIT_LIMIT values that side X's data link layer
received from its link partner, cumulative modulo 2^8 for headers and 2^12 for
data, as in PCIe flow-control accounting. They are valid while ``link_up_x`` is
high. The bridge keeps CREDITS_CONSUMED per type, restarted at 0 when the link
comes up, and sends a TLP only when

   (limit - (consumed + need)) mod 2^N <= 2^(N-1)

holds for its header type and, if it has data, its data type, or the type's
infinite flag is set. A TLP needs one header credit and ceil(Length / 4) data
credits. Posted writes and messages use PH and PD, read requests NPH and NPD,
completions CPLH and CPLD.

When the bridge nullifies a TLP, or discards one after its credits were
charged, it takes the charge back, because the receiver returns no credit for
it. A nullified egress write therefore never leaks transmit credits.

Receive credits
~~~~~~~~~~~~~~~

The bridge advertises its receive buffers on ``m_rxfc_x_init_*`` while
``link_up_x`` is low. The data link layer may complete flow-control
initialization in any cycle in which ``link_up_x`` is low and
``m_rxfc_x_init_valid`` is high, except the first cycle of a down, and only
then. From the cycle
``m_rxfc_x_init_valid`` rises, the ``m_rxfc_x_init_*`` values stay fixed until
``link_up_x`` rises or side X goes down again, so the partner holds the same
credits whichever of those cycles it sampled in. While side X stays down,
``m_rxfc_x_init_valid`` never falls once it has risen. Space freed after the
advertisement was fixed is returned on ``m_rxfc_x_*_ret`` once the link is up,
as counts per cycle, so at quiescence the partner holds 63 PH, 992 PD, 32 NPH
and 64 NPD however many downs have happened. A posted return computed just
before a down can still show in the first two cycles of the down. The data
link layer ignores returns while the link is down, and the next advertisement
is computed from the free space, so no credit is lost.

After ``rst_n`` rises, ``m_rxfc_x_init_valid`` rises within 160 cycles, once
the posted buffer has been cleared. It is registered, so in the cycle in which
``link_up_x`` falls it is still high, and it is low from the next cycle. After
a ``hot_reset_x`` pulse while the link is up, it is low from the first cycle
of down. It rises again only after the flush of the old link has ended (see
`Flush of the old link`_). The advertisement is recomputed from the free space
in every cycle of the flush until ``m_rxfc_x_init_valid`` has been high, and
it keeps its last value after the flush. A write of the old link that takes
buffer space before the advertisement is fixed lowers it, because the next
link's partner never counted that write.

A ``hot_reset_x`` pulse is one cycle of down. If ``link_up_x`` stays high
across it, the bridge counts the advertisement as taken in the first cycle in
which ``m_rxfc_x_init_valid`` is high again after the pulse. A data link
layer that initializes flow control again must take ``link_up_x`` low to do
so. If ``link_up_x`` stays high across ``rst_n``, the bridge counts the
partner as holding 63 PH, 992 PD, 32 NPH and 64 NPD from the first cycle
after ``rst_n``.

.. list-table:: Receive credit advertisement
   :header-rows: 1

   * - Type
     - Capacity
     - Reserve
     - Advertised
     - Returned when
   * - PH
     - 64 headers
     - 1
     - at most 63, at least 1
     - the write's last unit is read by the transmitter or its record is discarded
   * - PD
     - 1024 units of 16 bytes
     - 32
     - at most 992, at least 32
     - as PH
   * - NPH
     - 32
     - none
     - 32
     - the request's completion leaves, or a forwarded read leaves the read queue
   * - NPD
     - 64
     - none
     - 64
     - as NPH
   * - CPLH, CPLD
     - unbounded
     - none
     - 0 (infinite)
     - never

The posted buffer keeps, per type, the credits the link partner holds (owed)
and the free space (free). At initialization it advertises
clamp(free - reserve, minimum, maximum) and sets owed to that value. In each
cycle it returns min(port maximum, max(0, min(free - reserve, maximum) -
owed - pending)), where pending is the consumption of TLPs whose end has not
arrived yet. A posted TLP consumes its credits when its header arrives. A
posted TLP that arrives nullified gives its consumption back to owed, because
the link partner never counted it, and its space is freed in order without a
return. A TLP that ends without nullify but is dropped at the receive side
(malformed, or beyond the advertised credits) returns its credits, because
the link partner counted it: one header credit and ceil(Length / 4) data
credits, where Length 0 counts as 1024 DW. The class and the data credits
come from the first header DW after any TLP prefix DWs (Fmt 100b). Type 0_0000
with Fmt[1] set and Type 1_0xxx return posted credits, Type 0_101x returns
nothing, and any other Type returns non-posted credits. Data credits are
returned only when Fmt[1] of that DW is set. The header DW is looked for among
the TLP's DWs in the half where the TLP starts. If all of them are prefixes,
the TLP returns one NPH credit and no data credit. A malformed TLP returns its
credits at once. A posted TLP beyond the credits returns the type it overran
only as the buffer frees the space that type stands for, and the other type at once,
because returning the overrun type at once would give the partner a credit
with no room behind it.

The receive side keeps its own count of the credits the link partner holds,
by the PCIe receiver rules: the advertisement plus every return, less the
credits of every posted header received. A posted TLP that ends nullified
gives its credits back at its end, and two TLPs in one beat are counted in
order. A posted TLP whose header needs more PH or PD credits than the count
is dropped and counted in ``RX_OVERFLOW``, and its credits are returned as
described above. A posted TLP within the credits is never dropped for lack of
space. Its space can be short only because the slot and ring units of a
nullified TLP stay occupied until they are freed in arrival order, while its
credits are already back with the link partner. Such a TLP waits at its
header, with the receive stream held, until the space is there. The space
always comes, because the writes ahead of the nullified slots leave on the
other side and depend only on its transmit credits. To keep the reserve free
for the next advertisement, the bridge also holds the stream while a
nullified write is held and the partner's credits reach into the reserve.

In normal operation the partner can never hold more than free space less the
reserve, so the reserve of 1 PH and 32 PD is always free when a link goes down
and the next advertisement is at least the PCIe minimum and never zero, which
PCIe would read as infinite. Writes that were fully received before the
link-down keep flowing to the peer, and their credits are held back until the
reserve is whole again. If the link goes down a second time before that, the
free space can be below the minimum. ``m_rxfc_x_init_valid`` then stays low
until enough of the old writes have drained, so the link waits in
flow-control initialization rather than being given credits that the buffer
cannot hold.

NPH and NPD are advertised at 32 and 64. ``m_rxfc_x_init_valid`` also waits
until every non-posted request of the previous link has been discarded,
including the reads that wait in the read queue.

Link events, containment and resets
-----------------------------------

Side states
~~~~~~~~~~~

Side X is *down* while ``link_up_x`` is low and in the cycle after a
``hot_reset_x`` pulse. A hot reset is handled exactly like a link-down of that
length. Side X is *usable* while its link is up, its function's Bus Master
Enable is set, its bus number has been captured from a configuration write
and its function is in D0. A function in D3hot is treated like one with Bus
Master Enable clear, and its side becomes usable again when the host returns
it to D0.

While peer Y is not usable, posted writes toward it are dropped and counted
(counter ``PEER_DROP`` of side X), and queued writes toward it are discarded
and counted. A read toward Y is answered on side X in the direction's
completion mode if Y is not usable when the read leaves the read queue. A
read that still waits in the read queue when Y becomes usable again is
forwarded, so it can reach Y after its host has enumerated the function
again. Read sub-requests that wait in the queues toward Y when it stops
being usable never leave, and their reads are answered on side X in the
completion mode. A peer that reboots and brings its link up therefore
receives nothing until its host has enumerated the function and set Bus
Master Enable.

While Y is not usable, the egress queues of side Y select no request of the
bridge (forwarded write, read sub-request or MSI-X write). A read sub-request
that reaches the head of its queue in that time is discarded, its read is
answered on side X in the completion mode and its tag is freed without
quarantine. An MSI-X write of function Y that has not been queued yet waits
until Y is usable again. One that is already queued, including one queued in
the first cycle in which Y is not usable, is discarded, and its vector is
raised again as it leaves the queue (as a doorbell raise if a doorbell raised
the write). The write is therefore sent once Y is usable again, by the rules
of `Doorbells, scratchpads and MSI-X`_. A queued MSI-X write that is
discarded because Y goes down is not raised again, because the down resets
the MSI-X state of function Y. Note that a request selected just before Y
stops being usable without going down (its host clears Bus Master Enable,
for example) can still leave on ``m_tx_y``.

Containment sequence
~~~~~~~~~~~~~~~~~~~~

When side B goes down, the bridge runs this sequence. The same applies with A
and B exchanged.

#. The receive side B discards a partial TLP. A TLP already cut through toward
   A is nullified there. Every TLP whose last beat was taken before B went
   down, including a beat taken in the cycle of the ``hot_reset_b`` pulse, is
   still handled in full under the old link's configuration, except that
   non-posted requests are dropped because their requester is gone (see
   `Flush of the old link`_). Side B's receive port takes no beat until then.
#. Every pending read of direction A2B is failed, all of them in one cycle,
   as soon as the completions among the TLPs that B's receive port took before
   the down have reached the tracker. Such a completion is therefore still
   taken. The requests are answered on side A in the selected mode,
   and each tag is freed without quarantine as soon as its answer is queued
   and its queued sub-request, if any, has been discarded, because no
   completion can follow a link reset. A sub-request whose departure reaches
   the tracker before B is usable again left on the old link and is freed in
   the same way. A read whose tags are still being allocated when B goes down
   is failed as a whole, and the tags it takes after the down are failed as
   they are allocated, so none of its sub-requests leaves on the next link.
#. The transmit side B discards its queues. Discarded posted writes are
   counted, and their buffer space and side A credits return. A TLP left
   open on the wire is abandoned without a closing beat, because B's data
   link layer drops a partial TLP when its link goes down. Its buffer space,
   and the side A credits of a posted write, return as for a discarded
   entry, and it is counted in ``TX_NULLIFIED`` and not in ``PEER_DROP``.
   In a cycle that follows a cycle in which ``link_up_b`` is low or
   ``hot_reset_b`` is high, ``m_tx_b`` offers no beat. No beat of a TLP of
   the old link is therefore offered on the next link, however short the
   down, and the first beat of the next link starts a TLP in its first half.
#. Every pending entry of direction B2A becomes an orphan, because A's link
   is still up and its completions will still arrive. Reserved entries are
   cancelled, and entries that were already complete are freed once their
   queued output is discarded. Queued completions toward B and reads from B
   that still wait for tags are discarded.
#. Posted writes from B that were fully received keep flowing to A. Side B's
   next advertisement follows the reserve rule.
#. Function B's configuration and BAR0 state, doorbells and MSI-X state return
   to reset values when the flush of step 1 ends. Sticky AER bits and the APB
   registers keep their values.
#. When B's link comes up, B serves configuration requests again. When B's
   host sets Bus Master Enable, and once step 2 has finished for every tag and
   every queued sub-request toward B has been discarded, B becomes usable and
   the peer-link event is raised to A. With no read outstanding toward B and no
   TLP left in B's receive port, step 2 has finished within 8 cycles of the
   down.

After a peer link-down with 256 reads outstanding, every read is completed on
the survivor within 2,048 cycles. Traffic flows again within 256 cycles of the
peer's link up once Bus Master Enable is set and step 2 has finished.

Flush of the old link
~~~~~~~~~~~~~~~~~~~~~

When side X goes down, requests that it received earlier can still wait in
its receive queue or in the translation pipeline. The bridge commits every one
of them before it resets function X, so each is matched against the BARs,
windows, translation bases and allow lists of the old link, and none of them
meets the reset function or the next link's requests. This flush starts in
the first cycle of down. It ends in the cycle after the one in which the last
of these requests has passed the commit stage, or in the second cycle of down
if there is none. Function X is reset in that cycle and in every later cycle
until the side is up again.

.. list-table:: Requests of the old link
   :header-rows: 1
   :widths: 35 65

   * - Request
     - Outcome during the flush
   * - Posted memory write to a window
     - As in `Requests`_, with the old configuration. It is forwarded if the
       peer is usable
   * - Memory write to BAR0
     - Performed on function X before its reset. Writes to the lookup table,
       the allow lists and the peer's doorbell and scratchpad registers keep
       their effect, and the rest is reset with the function
   * - Message
     - As in `Messages`_, except that nothing is sent toward side X, so
       PME_Turn_Off gets no PME_TO_Ack
   * - Non-posted request
     - Discarded without a completion, an error log or a credit return
   * - Completion
     - Not affected, as completions do not pass the translation pipeline

Errors of posted requests of the old link are logged and counted under the
old configuration. Their AER status bits, First Error Pointer and header log
follow the old masks and severities, and the APB counters and error logs
count them. Device Status and the Status register record them until the
function reset clears them, and the sticky AER bits keep them for the
software of the next link. No error message is sent toward side X, and no
error vector is raised in its MSI-X state, from the down event until two
cycles after function X is reset, when its reporting enables read as their
reset values. A message raised in that time is dropped and is never sent on
the next link.

Note that the error of a posted write that is dropped for UR or CA (a BAR0
write of a wrong size included), or forwarded with EP set, is raised when
``mkb_split`` takes the write from the posted buffer, in arrival order. A
poisoned write that cuts through raises it when its ingress end arrives,
before the next write is taken. The writes ahead of it may then still wait
in the egress queues, with their payload in the buffer. The error belongs to
the function of the link on which the write arrived. An old write can be
taken after function X has been reset, because the writes ahead of it wait
for the peer's credits. If it is taken in the first cycle of the function
reset or later, its error is counted in the APB counters and written to side
X's APB error log as any other error, but
it sets no Status, Device Status or AER status bit, First Error Pointer or
header log of function X. It raises no error message and no MSI-X error
vector, and its log entry is never taken as the header of another error.
This holds however many times side X goes down before the write is taken.
An old write that is taken before the function reset follows the rules above.
A header parity error of a buffered write is an internal error of the bridge
and is reported by function X as it is when found, whatever link the write
came from, and so is an ECC error in its payload.

While the flush lasts, side X's receive port takes no beat, its doorbell and
MSI-X state is held at reset values so that no MSI-X write leaves toward X,
and ``m_rxfc_x_init_valid`` is low from its second cycle on (see `Receive
credits`_).

The flush ends within 512 cycles of the down event when every write of the
old link finds posted buffer space. A write within the partner's credits that
waits for buffer space (see `Receive credits`_) holds the flush until its
space is free.

Resets
~~~~~~

``rst_n`` resets the whole bridge. While it is low, ``s_rx_x_ready`` and
``s_apb_x_pready`` are low and the transmit streams are idle. In the first
cycle after ``rst_n`` rises, a receive stream whose link is up may accept a
beat and an APB access may start. An APB access that starts in that cycle
sees the reset values. ``s_rx_x_ready`` is low while side X is down and
until the flush of its old link has ended, including the cycle in which
``link_up_x`` rises and the cycle after it, so a beat offered in that cycle
is taken two cycles later at the earliest.

A down side resets only its own function and the state behind its own ports,
the function once the flush has ended:
the configuration space except sticky AER bits, BAR0 registers, window
control and translation, bus and device numbers, and the queues toward that
side. It does not reset the APB registers, the counters, the error logs, the
lookup table, the allow lists or the other side. The lookup table and allow
lists are configuration that the management core sets up, so they survive a
host reboot. Note that the window enables in ``WIN_CTRL`` do not survive, so
the peer's host must enable its windows again.

A configuration request that arrives in the first cycle after a side comes up
sees reset values.

TLP handling
------------

The bridge checks each received TLP and then forwards it, serves it locally,
answers it with Unsupported Request (UR) or Completer Abort (CA), or drops it.
A TLP has no side effect before its end has arrived without nullify. The only
exception is a posted write that cuts through, whose last egress beat waits for
the ingress end.

Malformed TLPs
~~~~~~~~~~~~~~

A malformed TLP is dropped and logged (``RX_MALFORMED``), with no other side
effect. These checks are made:

- Fmt and Type form a defined TLP. TLP prefixes are not supported and are
  malformed.
- The received size matches the header, Length and digest.
- The payload is no longer than the function's programmed Max Payload Size.
- A memory request does not cross a 4 KiB boundary.
- Byte enables: Length 1 has Last BE 0000. Length above 1 has non-zero First
  and Last BE. Non-contiguous byte enables occur only with Length 1 or a
  QW-aligned Length 2.
- A configuration request has Length 1, Last BE 0000, TC 0 and Attr 0.
- A non-posted request ends in the beat of its header. One that does not is
  malformed, as is a TLP whose size fits in its header beat but which does
  not end there.

The Max Payload Size check uses the programmed value capped at 512 bytes. A
configuration write of Device Control changes that value when the bridge
performs the write, before its completion leaves. A TLP received after the
completion is checked against the new value, and one received while the
write is in flight can be checked against either. A
malformed TLP is logged with its first four DWs as received, TD included, and
with DW3 zero when the Fmt of DW0 gives a 3-DW header. For a TLP with
prefixes, these DWs start with the first prefix. A TLP that ends nullified is
counted in ``RX_NULLIFIED`` only, even if it is also malformed.

Requests
~~~~~~~~

.. list-table:: Request outcomes
   :header-rows: 1
   :widths: 35 65

   * - Request
     - Outcome
   * - Memory write hitting an enabled window, requester allowed, peer usable
     - Forwarded to the peer
   * - Memory write hitting an enabled window, requester allowed, peer not usable
     - Dropped, ``PEER_DROP``
   * - Memory read hitting an enabled window, requester allowed
     - Forwarded to the peer. If the peer is not usable when the read leaves
       the read queue, answered without tags in the direction's completion
       mode (see `Completion tracking`_)
   * - Memory request hitting a window, requester not allowed
     - CA. A write is dropped and logged
   * - Memory request missing every BAR, hitting a disabled window or an
       invalid lookup-table entry, Memory Space Enable clear, or function in
       D3hot
     - UR. A write is dropped and logged
   * - Memory read or write to BAR0, one DW or an aligned QW
     - Served locally
   * - Memory read to BAR0 of another size
     - CA
   * - Memory write to BAR0 of another size
     - Dropped and logged, ``BAR0_DROP``. Reported in AER as a CA
   * - Poisoned memory write to a window
     - Forwarded with EP set, ``RX_POISONED``
   * - Poisoned memory write to BAR0
     - Dropped, ``RX_POISONED``
   * - Configuration read or write, type 0, function 0
     - Served locally
   * - Configuration request to another function number
     - UR
   * - Poisoned configuration write
     - Not performed, UR. Counted in ``UR`` and ``RX_POISONED``
   * - Configuration type 1, IO, locked read, AtomicOps, memory request with
       AT not 00
     - UR. Posted ones are dropped and logged
   * - Completion
     - Matched in the tracker of its direction (see `Completion tracking`_)

A UR or CA for a non-posted request is a completion with that status, with
Byte Count and Lower Address set as the PCIe rules require for the request.
For a posted request it is a drop with a log entry and counter. Requests that
a side received before it went down are handled as described in
`Flush of the old link`_.

Messages
~~~~~~~~

Messages are never forwarded to the peer.

.. list-table::
   :header-rows: 1

   * - Message
     - Outcome
   * - PME_Turn_Off
     - Answered with PME_TO_Ack (Msg, routed to the root complex, code 1Bh)
   * - Set_Slot_Power_Limit
     - Value and scale captured into Device Capabilities
   * - Vendor_Defined Type 1
     - Dropped silently (counted in ``MSG_DROPPED``, no error)
   * - Vendor_Defined Type 0 and every other message
     - Unsupported Request, dropped and logged

Translation and splitting
-------------------------

Windows
~~~~~~~

Each function has three windows. BAR2/3 and BAR4/5 are direct windows. BAR1
is the lookup-table window.

A direct window translates by replacing the address bits above the window
size with the bits of the window's translation base: for a window of 2^n
bytes, the egress address is ``{XLAT[63:n], address[n-1:0]}``. The
translation base is written as two DWs in BAR0 and takes effect as a whole
when its upper DW is written, so a TLP always uses either the old or the new
value.

The lookup-table window of 2^s bytes is cut into 256 equal segments of
2^(s-8) bytes, at least 4 KiB, so that no TLP crosses a segment. Segment k is
translated by lookup-table entry k: the egress address is the entry's address
bits above the segment size with the request's offset below it. An entry whose
valid bit is clear is a window miss. An entry takes effect as a whole when its
upper DW is written.

Each window has an allow list of 32 entries. A request that hits an enabled
window is forwarded only when its requester ID equals the ID of a valid entry
of that window's list.

Egress header
~~~~~~~~~~~~~

A forwarded write leaves as a memory write of the egress side's function:

- address translated, in 3-DW format when it is below 4 GiB and in 4-DW format
  otherwise;
- requester ID {bus, device, 0} of the egress function, tag 0;
- TC and EP kept; Relaxed Ordering, No Snoop and ID-based Ordering kept unless
  the egress function's Enable Relaxed Ordering, Enable No Snoop or IDO
  Request Enable is clear, in which case that attribute is cleared;
- TD, TH, LN and AT cleared. The digest is not regenerated.

Writes
~~~~~~

A forwarded write is cut at the egress function's Max Payload Size so that no
piece crosses an MPS-aligned address boundary. The first piece keeps the
original First BE, the last piece the original Last BE, and every other DW is
enabled. A one-DW piece carries its byte enables in First BE and has Last BE
0000.

A write that leaves as one TLP cuts through: its header can leave before its
ingress end has arrived, and its last egress beat waits for that end. A write
that is cut into several TLPs waits for its ingress end before its first piece
leaves, so no piece of a bad write ever leaves as good.

Reads
~~~~~

A forwarded read waits in the read queue of its direction, which is as deep
as the NPH credits of its side, so reads never hold up other requests. It is
cut into sub-requests at the addresses base + k * step, where base is its
start address rounded down to 128 bytes and step is the smaller of 256 bytes
and the egress Max Read Request Size in force when the read's tags are
reserved. A change of Max Read Request Size while the read waits in the queue
therefore applies to it, and a later one does not. Every sub-request except
the first starts on a 128-byte boundary, and each fits a 256-byte completion
slot. Each sub-request takes one tag. The read leaves the queue, and returns
its NPH credit, once all its tags are reserved, and its sub-requests then
leave in address order.

A sub-request leaves as a memory read of the egress function, with the
address, requester ID and attribute rules of a forwarded write and an 8-bit
tag. The first sub-request carries the original First BE and the last one
the original Last BE, and every other DW is enabled. A one-DW sub-request
carries its byte enables in First BE and has Last BE 0000.

Completions are returned to the requester in address order. They are cut at
every multiple of min(requester's MPS, 256 bytes) and at every sub-request
boundary, so every piece except the last ends on a 128-byte boundary and so
meets either Read Completion Boundary. A piece carries the original requester
ID and 10-bit tag, the ingress function as completer, the original TC, Relaxed
Ordering and No Snoop, and the original ID-based Ordering when the ingress
function's IDO Completion Enable is set. Byte Count and Lower Address follow
the PCIe rules for the original request, including partial byte enables and
zero-length reads (a read of Length 1 with both byte enables 0000 is answered
with one DW, Byte Count 1). A piece is poisoned when it overlaps the data of
a poisoned completion from the peer or a completion buffer line with an
uncorrectable error. Completions are store-and-forward and are never
nullified.

Ordering
--------

Fences
~~~~~~

Each side counts the posted TLPs it receives. Every request and completion is
stamped with a fence, a 16-bit value of that count, when it arrives. The
egress side counts the posted writes of that ingress side that it has retired,
in ingress order. A posted write that is dropped is retired in its place, so
drops never stall the count. An entry with a fence may leave only when the
retired count has reached its fence.

.. list-table:: Fences
   :header-rows: 1

   * - Entry
     - Fence
   * - Posted write
     - none, posted writes leave in ingress order
   * - Forwarded read
     - posted count when it arrived
   * - Completion, Relaxed Ordering clear
     - fence of the completion that finished the sub-request
   * - Completion, Relaxed Ordering set
     - none
   * - Request or completion with ID-based Ordering set
     - count after the last posted write from the same ID (requester ID for
       requests, completer ID for completions), kept in 16 hashed buckets.
       A collision only makes the fence stricter
   * - Completion of a local access
     - the other side's received posted count when the access commits, so a
       scratchpad read cannot overtake the peer's earlier writes to this host
   * - MSI-X write from a doorbell
     - enters the posted queue only after every posted write that arrived
       before the doorbell write

Every stored fence carries a reached flag. The flag is set by a sweep, one
entry per cycle, long before the count can advance half its range past the
fence. A fence that is old, for example in an ID-based Ordering bucket of a
requester that stopped writing long ago, therefore never looks like a future
one after the count wraps.

Posted writes pass reads and completions. Completions may pass reads. Among
eligible queue heads whose credits are available, the transmit side selects in
round robin, so heavy write traffic cannot starve reads or completions.

Egress queues
~~~~~~~~~~~~~

Each egress side holds four queues in ``mkb_order``. A queue in flops is a
pointer FIFO of at most 16 entries. The two queues in RAM present their head
from a register stage of two entries. An entry goes straight to that stage
when the stage has room and no older entry is in the RAM or being read from
it, and to the RAM otherwise. While the head of such a queue waits, for
example for credits, its third and later entries are held in the RAM.

.. list-table::
   :header-rows: 1
   :widths: 22 10 23 45

   * - Queue
     - Entries
     - Storage
     - Depth
   * - Posted
     - 8
     - flops
     - A 512-byte write holds the egress port for five cycles (header and
       four payload beats) while ``mkb_split`` and ``mkb_edit`` deliver one
       piece per cycle, so five entries keep the next writes ready. A full
       queue backs up into the posted buffer, which holds 64 headers.
   * - Local completion
     - 32
     - RAM, 64 x 256 bits
     - One entry per NPH credit that the side advertises, because the credit
       of a local access returns only when its completion leaves. The queue
       therefore never fills.
   * - Non-posted
     - 8
     - RAM, 64 x 192 bits
     - At link rate a 256-byte sub-request leaves about every three cycles.
       Eight entries hold the sub-requests of four reads while the other
       queues are served. Reads that wait for NPH credits back up into the
       read queue of ``mkb_split``.
   * - Forwarded completion
     - 4
     - flops
     - A piece enters only when its payload lines already wait in the
       output FIFO of the completion buffer, which holds a few pieces.

A posted write at the head of the posted queue leaves within four cycles in
which its posted credits suffice and ``mkb_tx`` can take a record, whatever
waits in the other queues. The verification plan gives the proof.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two hosts write one scratchpad or doorbell register
     - Both writes are performed, one after the other, in the order the
       register arbiter serves them. Which host goes first is free.
       Doorbell bits are set by either write and never lost
   * - A window, translation base, allow-list or lookup-table entry is
       rewritten while TLPs hit it
     - Each TLP uses the old or the new value, never a mix. A TLP that
       arrives on the same side after the write's completion or after the
       posted write itself uses the new value. A TLP from the other side, or
       from APB, is ordered only by the arbiter
   * - APB and BAR0 access one register in the same cycle
     - Served one per cycle in round robin among APB A, APB B, xlat A and
       xlat B. The later one wins. The order is free
   * - Both APB ports access one register in the same cycle
     - As above
   * - A completion and a timeout reach one tag in the same cycle
     - The completion is applied first, and the timeout sees the new state.
       A completion that finishes the read wins. Otherwise the timeout fails
       the read and the rest of its data is dropped

Errors
------

Poison and nullify
~~~~~~~~~~~~~~~~~~

The posted buffer and the completion buffer are protected by SECDED (72,64). A
corrected error is counted (``ECC_COR``). Posted buffer errors are counted
once per 128-byte line read that holds at least one corrected or
uncorrectable 64-bit word, and completion buffer errors as described under
`Completion buffer`_. An uncorrectable error in a posted write's payload poisons
the write (EP set) when it is found before the header leaves, and nullifies it
otherwise. The same holds for a posted write whose ingress end arrives
nullified or malformed after its header left.

Every stored header carries one parity bit per DW. A header parity error
found before the header leaves discards the TLP and counts ``HDR_PARITY``. It
is never turned into poison, because the wrong bit may be in the address and
the write must not reach any memory. The buffer space and credits of a
discarded write return as for a dropped one. A non-posted request whose
header fails parity is discarded without a completion, because its requester
ID and tag cannot be trusted. Its credits return, and the requester's own
completion timeout ends the request. A read that waits for tags is also
protected by SECDED while it is stored (see `Read queue records`_), so a
single bit error there is corrected. ``HDR_PARITY`` is counted and logged
on the side where the TLP, or the read it belongs to, entered: forwarded
writes and read sub-requests on their ingress side, completion pieces and
local completions on the side of the requester they answer, and messages
and MSI-X writes that the bridge makes itself on their own side. A TLP found bad
in one unit is counted there once and discarded by the units after it
without a second count.

A completion is never nullified. The completion emitter reads and checks
every line of a piece before the header leaves, and a poisoned completion from
the completer or an uncorrectable error makes the emitted piece poisoned.

Read sub-requests with a bad header
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The record of a read sub-request carries its 8-bit egress tag twice: in DW1
of its header and in a tag copy with its own parity bit. ``mkb_edit`` writes
both from the tag that ``mkb_split`` reserved. A sub-request whose header
fails parity at the head of the non-posted queue, or that ``mkb_edit`` marked
as bad, never leaves. ``mkb_order`` discards it without charging NPH or NPD
credits and reports its tag to the tracker as dropped. The tag is taken from
DW1 when DW1 passes parity and from the copy otherwise. The tracker fails the
sub-request as it fails a reserved one at a flush. The read is answered in
the direction's completion mode (one Cpl with status CA and the remaining
byte count, or all-ones data), the rest of its chain follows the rules of
`Completion tracking`_, and the tag and its completion slot are freed at once
without quarantine, because the request never reached the link. The
originator therefore receives exactly one completion set. ``HDR_PARITY`` is
counted and logged once, on the ingress side of the read.

When DW1 and the copy both fail parity, the tag is unknown and no drop is
reported. The sub-request is still discarded and counted. Its tag stays
reserved until the read times out, which answers the originator in the
completion mode, and the tag and its slot then stay in use until ``rst_n``,
so ``OCC_TAGS`` keeps counting the tag. This needs two independent faults in
one record. After a single fault, every tag, slot and credit returns and
``OCC_TAGS`` reads 0 again once the read is answered.

A test can corrupt a queued sub-request through the injection port of the
RAM model of the non-posted queue, the ``mkb_ram_1r1w`` instance ``u_np.u_ram``
in ``u_order_a`` and ``u_order_b`` (side A and side B egress). Its word holds
the fields below. The third and later sub-requests that wait in the queue,
for example while the NPH credits of the egress side are withheld, are held
there. The flip must land while the sub-request is in the RAM, either on the
write that stores it or later.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - [127:0]
     - header, DW i in bits [32i+31:32i]; the tag is in bits [47:40]
   * - [131:128]
     - header parity, bit 128+i even parity with DW i
   * - [139:132]
     - tag copy
   * - [140]
     - even parity with the tag copy
   * - [141]
     - already counted by ``mkb_edit``
   * - [143:142]
     - payload source, 0

Read queue records
~~~~~~~~~~~~~~~~~~

A read that waits for tags is stored in the read queue RAM of its direction
as one record of 234 bits: the header and its four parity bits, the
translated address and its two parity bits, the fence and the arrival stamp.
The record is protected by SECDED (72,64) as four code words. The last code
word carries 42 record bits and 22 zero bits that are not stored, so a queue
word is 266 bits wide. The record is checked and corrected as the read leaves
the queue for the cutter, and its header and address parity are checked after
the correction.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Stored record
     - Outcome
   * - No error
     - The read is cut and issued as described under `Reads`_.
   * - One bit wrong in one or more code words
     - The record is corrected and the read is cut and issued as if nothing
       had happened. ``ECC_COR`` is counted once for the read on its ingress
       side, and AER records a Corrected Internal Error there.
   * - Two bits wrong in one code word
     - The read is discarded without a completion and its NPH credit returns.
       ``ECC_UNCOR`` is counted once on the ingress side, and AER records an
       Uncorrectable Internal Error there. The error logs are not written,
       because the stored header cannot be trusted.
   * - Header or address parity fails after the correction
     - The record was already bad when it was stored. The read is discarded
       without a completion, counted in ``HDR_PARITY`` and logged, as
       described under `Poison and nullify`_.

A single bit error in the queue therefore never costs a read its completion
set. A read is lost only after two bit errors in one code word of its record,
or a fault before the record is stored, and the requester's own completion
timeout then ends it. Three or more bit errors in one code word can be
miscorrected. A correction that would land in one of the unstored zero bits is
treated as uncorrectable.

A test can corrupt a waiting read through the injection port of the RAM
model of the read queue, the ``mkb_ram_1r1w`` instance ``u_read.u_queue`` in
``u_split_a2b`` and ``u_split_b2a``. A read that is alone in an empty queue
can be taken from a bypass register instead of the RAM, so the flip reaches
the read only while another read waits ahead of it. The word is laid out as
follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - [20:0]
     - arrival stamp
   * - [21]
     - fence reached at arrival
   * - [37:22]
     - fence
   * - [39:38]
     - address parity, bit 39 even parity with address bits [63:32] and bit
       38 with bits [31:2]
   * - [101:40]
     - translated address bits [63:2]
   * - [105:102]
     - header parity, bit 102+i even parity with DW i
   * - [233:106]
     - header, DW i in bits [32i+137:32i+106]
   * - [265:234]
     - check bits, bits [234+8w+7:234+8w] for code word w, which holds
       record bits [64w+63:64w] (word 3 holds [233:192])

AER
~~~

Each function has the AER extended capability. Its status bits are set by
the errors of its own side and follow the PCIe masks and severities. Status
bits are sticky: a link-down or hot reset keeps them, ``rst_n`` clears them.

The First Error Pointer moves only while the status bit it points to is
clear. It then takes the lowest unmasked status bit that goes from 0 to 1 in
that cycle, from any source. The header log is updated only when that error
comes with a logged header (malformed TLP, UR, CA, BAR0 write of a wrong
size, unexpected completion, header parity) in the same or the previous cycle,
and otherwise keeps its value.

.. list-table:: Error sources
   :header-rows: 1

   * - Event
     - AER status bit
   * - Malformed TLP
     - Malformed TLP
   * - Unsupported request
     - Unsupported Request Error
   * - Allow-list miss, BAR0 read or write of a wrong size
     - Completer Abort
   * - Poisoned TLP received
     - Poisoned TLP Received
   * - Credit overrun by the link partner
     - Receiver Overflow
   * - Unexpected completion
     - Unexpected Completion
   * - Completion timeout
     - Completion Timeout
   * - Uncorrectable buffer error, header parity error
     - Uncorrectable Internal Error
   * - Corrected buffer error
     - Corrected Internal Error

An unmasked uncorrectable error raises ERR_FATAL when its severity bit is set
and ERR_NONFATAL otherwise, and an unmasked correctable error raises ERR_COR.
ERR_COR is sent only while Correctable Error Reporting Enable is set.
ERR_NONFATAL needs Non-Fatal Error Reporting Enable or SERR# Enable, and
ERR_FATAL needs Fatal Error Reporting Enable or SERR# Enable. A UR or CA
follows the rules of the next section instead. The message is a Msg routed to
the root complex (routing 000b) with the function's requester ID and TC 0,
and it leaves in the posted queue of the function's own side. The transmit
path of the side holds one message while it waits for room in that queue.
The error unit offers the next message as soon as the path has taken the
previous one, and behind the offered message it keeps one waiting message
of each other kind. An error of a kind whose message waits in the error
unit, offered or not, is merged into that message. The message in the
transmit path and the offered one therefore leave in the order of their
errors, and the messages behind them are offered by kind, ERR_FATAL first,
then ERR_NONFATAL, then ERR_COR. Errors of several kinds raised in one cycle
are also taken in that order. The reporting enables, masks and severities
are sampled when the error occurs. No message is sent while the side is
down or its old link is flushed (see `Flush of the old link`_), and a
waiting message is dropped when the side goes down.

Device Status records every error whatever the masks and enables: Correctable
Error Detected for a correctable or advisory error, Non-Fatal or Fatal Error
Detected for any other uncorrectable error by its severity, and Unsupported
Request Detected for every UR. An unexpected completion, a completion timeout
and a poisoned TLP are reported by their severity and are never advisory.

The Status register is the upper half of DW 04h, so Status bit n is bit
n+16 of the DW. Its error bits below are RW1C: writing 1 clears a bit,
writing 0 leaves it, and a bit that is set and cleared in the same cycle
stays set. A function reset clears them. The other Status bits read 0,
except Capabilities List, which reads 1.

.. list-table:: Status register error bits
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Name
     - Set by
   * - 11
     - Signaled Target Abort
     - every CA of the function's side, a BAR0 write of a wrong size included
   * - 14
     - Signaled System Error
     - every ERR_FATAL or ERR_NONFATAL message that the function sends while
       SERR# Enable (Command bit 8) is set. SERR# Enable is taken as it
       reads when the error unit hands the message to the transmit path of
       its side. That path holds one message, and the error unit offers
       the next one as soon as the path has taken the previous one, in the
       order given under `AER`_. The hand-over therefore happens within a
       few cycles of the error being recorded in the AER status, or, while
       earlier error messages of the function still wait, when the message
       handed over before it enters the posted queue. A change of SERR#
       Enable while the message itself waits for posted credits is
       therefore not seen. The bit is set before the message's
       first beat leaves on the link, so a Status read that arrives after
       the message has left returns it set. ERR_COR
       never sets it, and neither does an error that sends no message, such
       as a masked error, a message dropped at a down event or an old
       write's error after the function reset
   * - 15
     - Detected Parity Error
     - every poisoned TLP received by the function's side

Unsupported requests and completer aborts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A UR or CA is advisory when its request is non-posted, so the bridge answers
it with a completion of that status, and the severity bit of the error (bit
20 for UR, bit 15 for CA) is clear. A UR or CA of a posted request, which is
dropped, is never advisory, and neither is one whose severity bit is set. A
BAR0 memory write of a wrong size is a CA of a posted request. It is dropped,
counted in ``BAR0_DROP`` only (not in ``CA``) and logged with code
``BAR0_DROP`` in the error logs, and for AER it is a Completer Abort like any
other.

.. list-table:: Effects of one UR or CA
   :header-rows: 1
   :widths: 30 35 35

   * - Register
     - Not advisory
     - Advisory
   * - Device Status
     - Non-Fatal or Fatal Error Detected by severity. Unsupported Request
       Detected for a UR
     - Correctable Error Detected. Unsupported Request Detected for a UR
   * - Status, Signaled Target Abort
     - set for a CA
     - set for a CA
   * - Correctable Error Status, Advisory Non-Fatal Error (bit 13)
     - unchanged
     - set
   * - Uncorrectable Error Status, bit 20 (UR) or 15 (CA)
     - set
     - set only while the Advisory Non-Fatal Error mask bit is clear
   * - First Error Pointer and header log
     - by the rule above, when the UR or CA mask bit is clear
     - by the rule above, when the UR or CA mask bit and the Advisory
       Non-Fatal Error mask bit are both clear
   * - Message
     - When the UR or CA mask bit is clear, ERR_FATAL (severity set) or
       ERR_NONFATAL (severity clear). A CA needs SERR# Enable or the
       severity's reporting enable. A UR needs SERR# Enable, or both
       Unsupported Request Reporting Enable and the severity's reporting
       enable
     - ERR_COR, when the Advisory Non-Fatal Error mask bit is clear and
       Correctable Error Reporting Enable is set. A UR also needs
       Unsupported Request Reporting Enable. SERR# Enable and the UR or CA
       mask bit play no part

The Advisory Non-Fatal Error mask bit comes up set, so by default an advisory
UR or CA changes only Device Status, Signaled Target Abort and the Advisory
Non-Fatal Error status bit, and sends nothing. The Advisory Non-Fatal Error
status bit is RW1C and sticky like the other status bits, and it raises the
error summary event when it goes from 0 to 1 while its mask bit is clear.
Unsupported Request Reporting Enable is bit 3 of Device Control, read-write
with reset value 0. It acts only on the messages in the table.

The requests that get a UR or CA are listed in `Requests`_. The advisory ones
are, while their severity bit is clear:

- memory reads that miss, hit a disabled window or an invalid lookup-table
  entry, or arrive with Memory Space Enable clear or in D3hot (UR), and
  memory reads that miss an allow list or read BAR0 with a wrong size (CA),
- configuration requests to another function number, poisoned
  configuration writes, configuration type 1, IO, locked reads, AtomicOps
  and memory reads with AT not 00 (UR).

Memory writes and messages that get a UR or CA, and BAR0 writes of a wrong
size, are not advisory.

Counters
~~~~~~~~

Each side has 16 counters, one per event, readable and clearable over APB.
An event is counted on the side where the TLP entered. Errors found in a
completion or in its completion buffer lines are counted on the side where
the completion entered. A completion timeout is counted, and reported in
AER, on the side of the function that issued the sub-request, which is the
side where its completion would have entered. A read that times out while it
still waits for tags is counted there too.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``RX_MALFORMED``
     - malformed TLPs dropped
   * - 1
     - ``RX_NULLIFIED``
     - TLPs received with nullify
   * - 2
     - ``RX_OVERFLOW``
     - posted TLPs dropped because the partner exceeded its credits
   * - 3
     - ``HDR_PARITY``
     - TLPs discarded for a header parity error
   * - 4
     - ``UR``
     - requests answered or dropped as Unsupported Request
   * - 5
     - ``CA``
     - requests answered or dropped as Completer Abort
   * - 6
     - ``PEER_DROP``
     - posted writes dropped or discarded because the peer is not usable,
       counted once per write on its last TLP. A write whose first beat has
       already left on the peer's link when the peer goes down is abandoned
       on the wire and counted in ``TX_NULLIFIED`` instead
   * - 7
     - ``BAR0_DROP``
     - BAR0 writes of a wrong size dropped
   * - 8
     - ``ECC_COR``
     - corrected buffer errors
   * - 9
     - ``ECC_UNCOR``
     - uncorrectable buffer errors
   * - 10
     - ``TX_NULLIFIED``
     - TLPs nullified on the egress side, and TLPs abandoned on the wire at
       a down of their side
   * - 11
     - ``CPL_UNEXP``
     - unexpected completions
   * - 12
     - ``CPL_TIMEOUT``
     - reads failed by timeout
   * - 13
     - ``MSG_DROPPED``
     - Vendor_Defined Type 1 messages dropped
   * - 14
     - ``RX_POISONED``
     - poisoned TLPs received
   * - 15
     - (reserved)
     - reads 0

Counters are 32 bits and saturate. A write of any value clears a counter. An
increment in the same cycle as the clear is kept.

The first and last error logs of a side record malformed TLPs, unexpected
completions and requests answered or dropped with UR, CA, ``PEER_DROP``,
``BAR0_DROP`` or ``HDR_PARITY``, with the TLP's header as received, TD
included. Dropped Vendor_Defined
Type 1 messages, nullified TLPs and corrected errors are counted but not
logged. Every malformed TLP gets its own entry, because the receive side logs
two TLPs per cycle. When several TLPs are logged in one cycle, the first log
takes the lowest source and the last log the highest, in this order: the
receive side (the earlier TLP first), translation, the splitter, the tracker,
then the egress units. Writing 1 to bit 31 of ``ERR_FIRST`` clears both logs, codes and
headers included.

Completion tracking
-------------------

Each direction has 256 tags. A forwarded read reserves one tag per
sub-request, all at once, before its first sub-request is issued, and each
tag owns a 256-byte completion slot.

A completion received on side Y belongs to direction X2Y and is matched by
its tag. It is accepted when the tag is pending or orphaned, its requester ID
is function Y's ID, and its completer ID equals that of the first completion
accepted for the sub-request. A completion with status SC must also carry a
Byte Count equal to the bytes the sub-request still lacks and a Lower Address
equal to the low 7 bits of the first byte it lacks, bring no more bytes than
that, and end either with the sub-request's last byte or on a 64-byte
boundary. A sub-request's bytes are counted when the completion ends without
nullify and is not malformed. Status UR or CA fails the sub-request. Status
CRS and the reserved values, which a memory read cannot receive, are handled
as CA. Any other completion is an Unexpected Completion. It is dropped,
counted in ``CPL_UNEXP`` and logged with its header on the side where it
entered.

The tracker decides on a completion three cycles after its header beat
enters the tracker, at any load. Completions for one tag in consecutive
beats, or in both halves of one beat, are checked in arrival order, and each
one sees the entry as the one before it left it.

You see the tracker at the ports through these rules:

- A read is stamped with its arrival time when it enters the read queue, and
  its tags carry that stamp. Time is counted in ticks of 16 cycles, and a
  read fails when more than ``CPL_TIMEOUT`` * 25 ticks have passed since its
  stamp, which is 1 to 16 cycles after its timeout. A read is completed
  between its programmed completion timeout and that timeout plus 2 us,
  whether it waited for tags or not, as long as the answers fit on the
  requester's link as described in `Answers to timed-out reads`_. A read
  whose timeout expires while it still waits for tags is answered without
  tags, as for an unusable peer.
- In completer-abort mode, a failed sub-request ends the read with one Cpl of
  status CA carrying the remaining byte count and the Lower Address of the
  failed sub-request's first byte. The remaining sub-requests
  become orphans. In all-ones mode, a failed sub-request returns all-ones data
  with successful status and the read continues. The mode is chosen per
  direction in ``CPL_MODE``.
- A completion with status UR or CA from the egress side is passed on in the
  same way as a failure.
- A tag that fails before its sub-request left is cancelled. The sub-request
  is dropped when it reaches the head of its queue and the tag is freed only
  then, so two requests with one tag are never on the link.
- A tag whose sub-request left and which has neither all its bytes nor an
  error-status completion is quarantined for the ``QUARANTINE`` period before
  it is freed, whatever failed it. Only the link-down flush frees such tags at
  once, and it also frees orphans and quarantined tags of that direction at
  once. A ``QUARANTINE`` of 0 is treated as 1 us.
- The flush frees at once the tags of sub-requests sent on the link that went
  down. Because the egress side becomes usable only after the flush, and no
  sub-request leaves before that, every departure reported before the egress
  side is usable again is taken as one of the old link.
- A read that fails by timeout counts one ``CPL_TIMEOUT``, however many of its
  sub-requests time out.
- A completion for an orphan is checked and counted normally, its data is
  dropped without an error, and the tag is freed at its last byte.
- A read from a side that goes down is never answered on that side's next
  link, also after a one-cycle hot reset. A sub-request allocated in the
  first cycle of down or in the cycle after it is cancelled, and an answer
  without tags allocated in those cycles is discarded. An answer that the
  tracker hands to the completion buffer after the first cycle of down is
  passed as a drop, which only frees its slot. A read whose tags are still
  being allocated when its side goes down is discarded in the first cycle of
  down, like the reads that wait in the read queue. It allocates no tag after
  that cycle, its NPH credit is not returned, and the read queue serves the
  next link's reads as soon as they arrive. The tags that it already holds
  are cancelled or orphaned like those of any other read of the old link.
- A completion that finds its tag idle, reserved, complete, failed or
  quarantined is an Unexpected Completion. It is dropped and logged. A
  completion for a pending or orphaned tag that fails the Byte Count, Lower
  Address or length check is dropped and logged too, and the entry is left as
  it was, so it ends by timeout.
- A completion with status UR or CA fails its sub-request even after partial
  data, and the data already received for it is discarded. In completer-abort
  mode the requester gets the completer's status with the Byte Count remaining
  at the start of that sub-request. In all-ones mode the whole sub-request is
  returned as all ones. The tag is freed without quarantine, because the
  completer has ended the request. A sub-request failed by timeout or flush is
  answered with status CA. An error-status completion for an orphan frees it.
- When a read is aborted, its later reserved tags are cancelled, pending ones
  become orphans, and complete ones are freed with their data discarded.
- A sub-request that the egress queue drops before it left, because its
  header failed parity or the egress side is not usable, fails its tag even
  when the tag was not cancelled.
  The read is answered as for a flush in the selected mode, and the tag is
  freed without quarantine, because nothing went on the link.
- A read answered without tags gets, in completer-abort mode, one Cpl with
  status CA and its full Byte Count, and in all-ones mode all-ones data cut
  at every multiple of min(requester's MPS, 256 bytes).
- Completions passed on from the peer with UR or CA, and reads answered
  without tags or after a failure, are not counted in ``UR`` or ``CA``, which
  count the requests that the bridge itself rejects.
- The departure of a sub-request is recorded before any completion for it can
  arrive, and a tag cancelled while its sub-request is already leaving is
  treated as sent. ``QUARANTINE`` must be longer than the longest time a
  completion can stay on the link after its request timed out. The default of
  100 ms leaves a wide margin over the PCIe completion timeout ranges.
- A quarantined tag is freed between one and two ``QUARANTINE`` periods after
  it entered quarantine, plus up to one sweep round of 256 cycles. The
  generation of the quarantine is taken one cycle after the tag enters it.

Answers to timed-out reads
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker compares the stamps with a sweep that visits one tag per cycle
and steps down through the tags, against the upward order in which idle tags
are handed out. A visit after the timeout fails a tag that still waits for
data, and marks a tag that already has all its data as late.

The tracker hands the ready sub-requests to the completion buffer in two
classes. The urgent class holds the sub-requests failed by a timeout, a flush
or a drop at the egress queue, those of a requester that went down, and the
late ones. Urgent sub-requests always go ahead of the others, which are data
and failures reported by the completer until they become late. After each
answer the next sub-request of the same read follows at once if it is ready,
whatever its class. Within a class the lowest tag goes first, except that a
tag answered in the current round waits for the next one. A round ends when
every ready tag of the class has been answered in it, so no sub-request waits
for a second answer of any other tag, however many new reads arrive.

A tag is handed to the completion buffer at most 264 cycles after its read
fails (one round of 256 cycles and 8 cycles of pipeline), and the first beat
of its answer leaves about 21 cycles later when the requester's link is free.
A read that times out alone is therefore answered at most 16 + 264 + 21 = 301
cycles after its timeout, which leaves 499 cycles of the 2 us window for
waiting behind other answers.

Answers queue for the requester's link. Each piece takes one half-beat per
64 bytes of header and data, rounded up, and two pieces can start in one
beat. A 256-byte answer, with data or all ones, takes 5 halves (2.5 cycles)
at a requester Max Payload Size of 256 bytes or more, and two pieces of 3
halves (3 cycles) at 128 bytes. A completer-abort answer takes one half.

When a read fails, a few answers of other reads can still be ahead of it: up
to 4 records in the tracker, 8 records and 8 pieces in the completion buffer,
and at most 16 further answers of the read whose sub-requests the tracker is
following. They take at most 96 cycles of the link, which leaves 403 cycles.

The window is met for every read when the answers of the reads that time out
within any 2 us need no more than 403 cycles of the requester's link. The
count includes the posted writes that leave ahead of them and, for each piece,
one non-posted request and one local completion, which the egress queues of
that side can send between two pieces. Answers of other reads that are only
ready do not count, however many there are. For example, 160 all-ones answers
of 256 bytes at a Max Payload Size of 256 bytes fit when the link carries no
other requests. The urgent answers then keep the link busy for at most 403
cycles, whatever the order in which they are taken.

A larger burst also meets the window when its reads arrive back to back.
They get ascending tags, so the sweep and the expiring tags move toward each
other, and the sweep meets the burst within about half a round. Because the
lowest urgent tag goes first, the reads are also answered in the order in
which they arrived. The bridge takes at most one read per cycle, so 256 reads
of 256 bytes (every tag) arrive over 255 cycles. Their answers take 640 cycles
at a Max Payload Size of 256 bytes and 768 cycles at 128 bytes, so the last
read waits for 382 or 510 cycles of answers beyond its own arrival. At 128
bytes its answer leaves about 16 + 136 + 21 + 510 = 683 cycles after its
timeout. The window is missed by a burst whose answers exceed its arrival
time by more than about 627 cycles. Sixteen reads of 4 KiB at a Max Payload
Size of 128 bytes are such a burst, because the last one arrives within 15
cycles of the first and waits for 720 cycles of answers.

Tracker context errors
~~~~~~~~~~~~~~~~~~~~~~

Only the state of each tag and the few flags that every tag needs at once
are kept in flip-flops. The rest of a tag's context is kept in RAM copies,
one per read port, addressed by the tag. Every word is protected by SECDED
(72,64) with the Hsiao code of the buffers. A word wider than 64 bits is
split into 64-bit code words from bit 0 up, and the last code word is padded
with zeros that are not stored. The data sits in bits [W-1:0] of the stored
word and the check bits of code word k in bits [W+8k+7:W+8k], where W is the
data width below. A word written in the same cycle as it is read is
forwarded and not checked. The ``u_lanes`` copies are read as the completion
header enters the tracker and their corrected words are registered, so a
word written in the cycle after the read is forwarded in the same way.

The instances below sit in ``mkb_top.u_tag_a2b`` and ``mkb_top.u_tag_b2a``.
Each is an ``mkb_ram_1r1w`` of 256 words, and you can corrupt a word through
its ``inj_valid``, ``inj_addr`` and ``inj_mask`` signals. In the lane copies,
r is the half of the beat that reads the copy and w the completion lane that
writes it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - Instance
     - W
     - Content
     - Outcome of an uncorrectable word
   * - ``u_sweep.u_stamp.u_ram``
     - 18
     - Allocation stamp, read at every sweep visit
     - The entry is taken as expired. A reserved or pending tag fails by
       timeout and an orphan is quarantined.
   * - ``u_lanes.g_read[r].u_count.u_ram``
     - 17
     - Bytes lacking and address of the first lacking byte at allocation,
       read by a completion start until a completion is accepted
     - The completion is dropped without data and is not an Unexpected
       Completion. A pending sub-request fails and is answered in the
       completion mode, and its tag is quarantined, because the completer may
       still answer. An orphan is quarantined.
   * - ``u_lanes.g_read[r].g_write[w].u_lane.u_ram``
     - 33
     - Bytes lacking, first lacking address and completer ID after the last
       accepted completion, read by the next completion start
     - As for the allocation copy.
   * - ``u_emit.u_static.u_ram``
     - 66
     - Requester ID, tag, TC, attributes, address, sub-request bytes,
       remaining Byte Count and zero-length flag, read when the emitter takes
       the sub-request
     - Nothing is sent for the sub-request, because its requester is not
       known. Its slot and tag are freed as after an answer, the rest of the
       read is aborted as after a failure, and the requester's own completion
       timeout ends the read.
   * - ``u_emit.g_lane[w].u_lane.u_ram``
     - 20
     - Status, fence and fence-reached flag of the last accepted completion,
       read when the emitter takes the sub-request
     - The sub-request is answered as a failure in the completion mode,
       without a fence, and the data received for it is discarded.
   * - ``u_emit.u_link.u_ram``, ``u_emit.u_walk_link.u_ram``
     - 8
     - Next tag of the read, read at the hand-over and by the abort walk
     - The link is not followed, so that no other read is touched. The later
       sub-requests of the read are never answered and keep their tags and
       slots until a flush or ``rst_n``.

A corrected word is used as corrected and never written back, so it is
counted each time it is read for a tag in use, for example once per sweep
round for a stamp. The tracker counts in ``ECC_COR`` and ``ECC_UNCOR`` on the
side where the completions of its direction enter, at most one event of each
kind per cycle, and sets Corrected or Uncorrectable Internal Error in AER
there. The errors are not recorded in the error logs. No read is ever
answered with good data under a count or requester that failed its check.

Completion buffer
-----------------

Each direction has a completion buffer of 256 slots of 256 bytes, one slot
per tag. A slot is cut into four 64-byte granules, and granule g of slot s is
stored in column (g + s) mod 4, so reads that all start at the same offset in
their slots still spread over the four columns. Every granule is written
whole, exactly once per sub-request, because completions start on the
sub-request's first byte or on a 64-byte boundary. Once a sub-request has all
its bytes and is the head of its read, the emitter cuts it into pieces, reads
and checks every payload line of a piece, and only then releases the piece
record from which ``mkb_edit`` builds the completion header.

A column writes at most one granule per cycle, and a write has priority over a
read. A read of a slot also waits while a write to that slot is queued for or
arriving at the column, so it never returns older data. Reads of other slots
go ahead in every cycle in which the column does not write. The last piece of
a slot that is not read waits in the same way before the slot is freed, so no
write of the old sub-request can land after the tag has been handed out again.

A granule of a poisoned completion is stored with all eight check bytes
inverted, so every one of its words reads back with an all-ones syndrome. A
granule in which two or more words show that syndrome is read as poisoned,
and errors found in it are not counted, because its piece leaves poisoned in
any case. One word with that syndrome is an ordinary uncorrectable error.
Buffer errors in the granules are counted once per granule read that holds
at least one corrected or uncorrectable word.

Queues
~~~~~~

Every queue of payload width keeps its data in ``mkb_ram_1r1w`` wrappers, and
only its pointers and a few narrow fields are flip-flops. A RAM returns data
one cycle after the read, so each queue fetches its head entry ahead. An
entry written in one cycle can be fetched in the next and used in the cycle
after that. The depths follow from the loops below.

.. list-table::
   :header-rows: 1
   :widths: 20 8 20 52

   * - Queue
     - Depth
     - Storage
     - Loop that sets the depth
   * - Column write queue, one per column, one granule per entry
     - 10
     - Two RAM banks of 10 rows by 512 bits, one per half of the beat. Row,
       poison mark, bank and a valid bit per entry in flops, in arrival order.
     - Every granule write is queued, and the column writes the head when it
       has been fetched. The granule data leaves the merge stage in a
       register with its write and is stored at the next free row of its
       bank.
       Each half of a beat brings a column at most one write, so the queue
       grows by at most one entry per cycle while it writes. The receive stream is held in every cycle in which a queue
       holds 5 entries or more after that cycle's pushes and write. A beat
       accepted in cycle t reaches the columns in cycle t + 6: two cycles in
       ``mkb_rx``, three while the tracker decides on it (the data waits in a
       RAM ring and is rotated meanwhile) and one to merge it into
       granules. The last beat accepted before a hold saw at most 4 entries, and the six cycles
       until its writes arrive add at most 6, which gives 10. A column writes
       nothing in a cycle in which its head is still being fetched, which can
       happen only at a level of 2 or less and so never adds to the peak.
       Random completions at link rate rarely queue more than two writes in
       one column, so they are seldom held.
   * - Staging, four granules per entry
     - 4
     - Four RAM banks of 512 bits, one per column, and one RAM for the piece
       fields. Granules needed and returned, error and poison flags in flops.
     - A granule is written into the bank of the column that returned it.
       A piece holds an entry from the cycle its reads start until the entry
       is read into the output stage, three cycles when no column is busy
       and one more for each cycle that a column holds a read back. Four
       entries let one piece start its reads every cycle. The output stage
       sends the four banks of one line per cycle, and the line queue
       rotates them so that the line starts at bit 0 as it stores the line.
   * - Payload lines, 128 bytes each
     - 12
     - One RAM of 1024 bits. Last and discard flags in flops.
     - A piece reserves its lines when its reads start and frees them when
       ``mkb_tx`` takes them, about twelve cycles later: four to read, stage
       and send the lines, four to write the record, read it back and
       register it, and four in ``mkb_edit``, ``mkb_order`` and ``mkb_tx``.
       At link rate a 256-byte piece leaves every 3.25 cycles, so about seven
       lines are reserved at a time. Eight lines held the read throughput at 31.2 GB/s
       in ``top/read_throughput``, so twelve are kept, which also covers the
       cycles in which a column holds a read back. Admission counts the
       queue as it was one cycle before, so a line that ``mkb_tx`` takes is
       free for a new piece one cycle later.
   * - Emitter records from the tracker
     - 8
     - One RAM of 101 bits. Age and link-down mark in flops.
     - A record waits at least four cycles, so that every completion write
       that the tracker saw before it has reached its column, and the cutter
       takes one record per piece. The head is fetched while it ages.
   * - Piece record skid, after the record store
     - 2
     - Flops
     - A record read from the RAM arrives one cycle later, so one record in
       flight and one waiting to be checked keep one record per cycle. The
       checked record moves into an output register that drives ``m_cp_rec``
       and is refilled in the cycle in which ``mkb_edit`` takes it.

The record store itself is a RAM, described below, and holds at most 8
records, the number of pieces that may be reserved at once.

Piece records
~~~~~~~~~~~~~

A piece record holds every header field of one completion piece. Released
records wait for ``mkb_edit`` in a record store of two RAM wrappers, and the
records alternate between them: the n-th record written since reset is stored
in ``u_rec_even`` when n is even and in ``u_rec_odd`` when n is odd, at row
(n / 2) mod 64. The instance paths are

- ``mkb_top.u_cplbuf_a2b.u_out.u_rec_even`` and
  ``mkb_top.u_cplbuf_a2b.u_out.u_rec_odd`` for direction A2B, and
- ``mkb_top.u_cplbuf_b2a.u_out.u_rec_even`` and
  ``mkb_top.u_cplbuf_b2a.u_out.u_rec_odd`` for direction B2A.

Each is an ``mkb_ram_1rw`` of 64 words of 198 bits, and you can corrupt a word
through its ``inj_valid``, ``inj_addr`` and ``inj_mask`` signals. A word holds
two copies of the record, copy 0 in bits [98:0] and copy 1 in bits [197:99].
Each copy consists of two SECDED (72,64) code words with the Hsiao code of the
buffers.

.. list-table:: One copy of a piece record, bits relative to the copy
   :header-rows: 1

   * - Bits
     - Content
   * - [15:0]
     - Requester ID
   * - [25:16]
     - Tag (10 bits)
   * - [28:26]
     - TC
   * - [31:29]
     - Attributes {IDO, RO, NS}
   * - [34:32]
     - Completion status
   * - [46:35]
     - Byte Count
   * - [53:47]
     - Lower Address
   * - [63:54]
     - Length in DW (0 for a completion without data)
   * - [71:64]
     - Check bits of [63:0]
   * - [72]
     - Set for a completion with data
   * - [73]
     - Poisoned by the peer's EP or an uncorrectable payload error
   * - [89:74]
     - Fence
   * - [90]
     - Fence already reached
   * - [98:91]
     - Check bits of [90:72], taken as a 64-bit word with bits 63 to 19 zero

A record is checked when it is read for ``mkb_edit``. Errors are counted on
the side where the completion entered, once per record: in ``ECC_UNCOR`` when
a code word is uncorrectable, otherwise in ``ECC_COR`` when a code word was
corrected.

.. list-table:: Errors in a stored piece record
   :header-rows: 1
   :widths: 35 65

   * - Error
     - Outcome
   * - One flipped bit in a code word, in one or both copies
     - Corrected. The piece leaves unchanged and ``ECC_COR`` counts one.
   * - Two flipped bits in one code word of one copy
     - That copy is not used. The piece is built from the other copy, after
       correction of a single-bit error there, and leaves poisoned (EP set)
       with all its payload lines, so its data never arrives as good. A
       completion without data leaves unchanged, because it has no payload
       to mark. ``ECC_UNCOR`` counts one.
   * - An uncorrectable code word in both copies
     - The piece and its payload lines are discarded and ``ECC_UNCOR``
       counts one. Nothing wrong reaches the requester, and its own
       completion timeout ends the read.

In every case the slot and the tag of the sub-request are freed exactly as
without the error, and no transmit credit is charged for a discarded piece,
so nothing leaks. Records still waiting when the ingress side goes down are
discarded, and no error found in them is counted.

Doorbells, scratchpads and MSI-X
--------------------------------

Each function has 32 doorbell bits, 16 scratchpads and 32 MSI-X vectors in its
BAR0 (see `BAR0 registers`_). A write of function Y's host to ``DB_PEER_SET``
sets the written 1 bits in function X's ``DB_STATUS``, and function X's host
clears them by writing 1 to ``DB_STATUS``. Every access goes through the
register arbiter, so a set and a clear never meet in one cycle and no bit is
lost. ``PEER_SPAD`` of function Y is the same storage as ``SPAD`` of function
X.

A vector is raised for each doorbell bit that a ``DB_PEER_SET`` write sets
while its ``DB_MASK`` bit is clear, and for each bit whose ``DB_MASK`` bit is
cleared while its ``DB_STATUS`` bit is set. The vector is the one that
``VECTOR_MAP`` selects for that bit. The peer-link vector (``VECTOR_MAP[32]``)
is raised when the peer side goes down, when its link comes up and when it
becomes usable, so a hot reset raises it twice (down, then up). Becoming
usable includes a return of the peer function from D3hot to D0. The error
vector (``VECTOR_MAP[33]``) is raised when an
unmasked AER status bit of the function goes from 0 to 1. ``VECTOR_MAP``
entry i resets to i mod 32, and ``DB_MASK`` resets to 0. A ``DB_PEER_SET`` bit
that is already set in ``DB_STATUS`` raises its vector again. A QW write to
``DB_STATUS`` and ``DB_MASK`` applies the clear first, so a bit that it clears
and unmasks raises nothing.

A raised vector sends one MSI-X write to the function's own host when MSI-X
Enable is set, Function Mask is clear, the vector's Mask bit is clear, Bus
Master Enable is set and the function is in D0. If MSI-X Enable is set but
the vector cannot be sent for one of the other reasons, its pending bit is set instead, and the write is
sent and the pending bit cleared once all of them allow it. While MSI-X Enable
is clear, a raised vector is dropped and its pending bit is left unchanged.
A vector raised again before its write has left the doorbell unit is sent
once. The doorbell unit hands a write on as soon as the header editor can take
it, and the editor holds one MSI-X write per side while that write waits for
its fence (see below). A vector raised while its earlier write waits in the
editor therefore sends a second write. The write is a
one-DW MWr of the table entry's Message Data to its Message Address, 3-DW
header below 4 GiB, with the function's requester ID, TC 0 and no attributes.
The data is sent in the byte order of a BAR0 register.

An MSI-X write raised by a doorbell enters the posted queue toward its host
only after every posted write that side Y received before the
``DB_PEER_SET`` write has been retired, so the host that takes the interrupt
finds the peer's earlier writes in its memory.

The MSI-X table entries are 16 bytes: Message Address low (bits [1:0] read 0),
Message Address high, Message Data and Vector Control (bit 0 Mask, resets to
1). The PBA is read only. It shows the vectors that are raised and cannot be
sent now, so while MSI-X Enable is clear it shows every pending bit, and a
vector that waits only for the posted path reads 0. Doorbells, masks, scratchpads, the vector map, the
MSI-X table and the PBA reset when the function resets, which includes a
link-down or hot reset of its side.

Occupancy
---------

Software can read how much of each direction's state is in use on APB. At
quiescence every field is 0 except tags still in quarantine. Direction d is
0 for A2B and 1 for B2A. The counts follow the state within a few cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Address
     - Name
     - Contents
   * - 0180h + 10h * d
     - ``OCC_TAGS``
     - Read only. [8:0] tags not idle, [24:16] tags in quarantine
   * - 0184h + 10h * d
     - ``OCC_QUEUES``
     - Read only. [5:0] reads in the read queue waiting for tags, [22:16]
       posted buffer headers in use
   * - 0188h + 10h * d
     - ``OCC_PBUF``
     - Read only. [10:0] posted buffer units of 16 bytes in use

Configuration space
-------------------

Both functions have the same layout. Offsets not listed read 0 and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Offset
     - Structure
     - Contents
   * - 00h
     - Type 0 header
     - Vendor and Device ID, Revision, Class Code, Subsystem IDs from APB.
       Command: Memory Space Enable, Bus Master Enable, Parity Error
       Response, SERR# Enable and Interrupt Disable are writable. Status:
       Capabilities List set, error bits RW1C. Cache Line Size and Interrupt
       Line read-write, Interrupt Pin 0, Capabilities Pointer 40h
   * - 10h
     - BAR0
     - 32-bit memory, non-prefetchable, 16 KiB, bridge registers
   * - 14h
     - BAR1
     - 32-bit memory, prefetchable, lookup-table window of 2^n bytes, n from
       ``BAR1_SIZE`` (0 disables it, else 20 to 31)
   * - 18h, 1Ch
     - BAR2/3
     - 64-bit memory, prefetchable, direct window, size from ``BAR2_SIZE``
       (0 disables it, else 12 to 63)
   * - 20h, 24h
     - BAR4/5
     - as BAR2/3, size from ``BAR4_SIZE``
   * - 40h
     - Power Management
     - Version 3, no D1, D2 or PME. PowerState read-write for D0 and D3hot,
       other values ignored. No_Soft_Reset set. In D3hot, memory requests get
       UR and the function issues no requests: its side is not usable (see
       `Side states`_) and its MSI-X vectors are held pending
   * - 50h
     - MSI-X
     - Table Size 31 (32 vectors), Function Mask, MSI-X Enable. Table at BAR0
       2000h, PBA at BAR0 3000h
   * - 60h
     - PCI Express
     - Version 2, endpoint. Device Capabilities: MPS supported 512 bytes,
       Extended Tag, Role-Based Error Reporting, captured slot power limit.
       Device Control: error reporting enables, Enable Relaxed Ordering, MPS,
       Extended Tag, Enable No Snoop, MRRS. Link Capabilities: 32 GT/s, x8.
       Link Status: current speed and width from ``LINK_STATUS``. Device
       Capabilities 2: 10-bit Tag Completer and Requester, ID-based Ordering.
       Device Control 2: IDO Request and Completion Enable, 10-bit Tag
       Requester Enable. Link Capabilities 2: 2.5 to 32 GT/s
   * - 100h
     - AER
     - Version 2, all standard registers, header log

BAR sizing works as PCIe requires: after you write all ones to a BAR, it
reads back its size mask with the type bits. An MPS above 512 bytes is kept
as written and treated as 512.

Bus and device numbers are captured from every configuration write to the
function.

Reset values follow PCIe defaults where PCIe gives one. Device Control comes
up with Enable Relaxed Ordering, Enable No Snoop and Extended Tag set and MRRS
512 bytes. The AER Uncorrectable Internal Error, Advisory Non-Fatal and
Corrected Internal Error masks come up set, and the severity bits of Data Link Protocol, Surprise Down,
Flow Control Protocol, Receiver Overflow, Malformed TLP and Uncorrectable
Internal Error come up set. The AER masks and severities are sticky like the
status bits. An out-of-range BAR size in APB is clamped to the nearest
supported size. In Link Control only RCB, Common Clock Configuration and
Extended Synch are writable.

A completion of a local access copies TC, Relaxed Ordering and No Snoop from
the request, and copies ID-based Ordering when the function's IDO Completion
Enable is set.

BAR0 registers
--------------

Register bits [7:0] travel in the first payload byte of a BAR0 access, so a
DW of payload is the register value in little-endian byte order. BAR0
accesses must be one DW or an aligned QW. A read of another size gets
CA and a write of another size is dropped, counted and reported as a CA. Offsets not listed
read 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Name
     - Contents
   * - 0000h
     - ``BRIDGE_STATUS``
     - Read only. Bit 0 side (0 A, 1 B), bit 1 peer usable, bit 2 peer link up
   * - 0004h
     - ``WIN_CTRL``
     - Bit 0 enables the lookup-table window, bit 1 BAR2/3, bit 2 BAR4/5
   * - 0010h, 0014h
     - ``XLAT2_LO``, ``XLAT2_HI``
     - BAR2/3 translation base, takes effect on the HI write
   * - 0018h, 001Ch
     - ``XLAT4_LO``, ``XLAT4_HI``
     - BAR4/5 translation base, takes effect on the HI write
   * - 0100h-017Fh
     - ``ALLOW1[0..31]``
     - Lookup-table window allow list. Bit 31 valid, bits [15:0] requester ID
   * - 0180h-01FFh
     - ``ALLOW2[0..31]``
     - BAR2/3 allow list
   * - 0200h-027Fh
     - ``ALLOW4[0..31]``
     - BAR4/5 allow list
   * - 0400h
     - ``DB_STATUS``
     - Own doorbell bits, write 1 to clear
   * - 0404h
     - ``DB_MASK``
     - Doorbell mask
   * - 0408h
     - ``DB_PEER_SET``
     - Write only, sets bits in the peer's ``DB_STATUS``, reads 0
   * - 0500h-053Fh
     - ``SPAD[0..15]``
     - This side's scratchpads
   * - 0540h-057Fh
     - ``PEER_SPAD[0..15]``
     - The peer side's scratchpads
   * - 0600h-0687h
     - ``VECTOR_MAP[0..33]``
     - Bits [4:0] select the MSI-X vector of doorbell bits 0 to 31 (entries 0
       to 31), the peer-link event (32) and the error summary (33)
   * - 0800h-0FFFh
     - ``LUT[0..255]``
     - Lookup-table entries of 8 bytes. LO bit 0 valid, LO[31:12] and HI the
       target address bits. Takes effect on the HI write
   * - 2000h-21FFh
     - MSI-X table
     - 32 entries
   * - 3000h-3007h
     - MSI-X PBA
     - 32 pending bits

``XLAT2``, ``XLAT4`` and every ``LUT`` entry are 64-bit registers that take
effect whole on their HI write. A LO write alone never changes the live
value. It is held in a LO shadow that belongs to the writer (APB A, APB B or
the function's own host) and is tagged with the register or entry it was
written for. Each writer has one shadow, so a LO write to another register
replaces it. A HI write commits the HI bytes and, if that writer's shadow is
tagged with the same register, the shadow's LO bytes, and frees the shadow.
Otherwise the live LO is kept, so a second HI write without a new LO write
keeps the LO now in effect. An aligned QW write commits both halves at once. When a side goes
down, its host's shadow and every shadow of its ``XLAT2`` and ``XLAT4`` are
dropped. Reads return the live value.

APB registers
-------------

Each management core has its own APB4 port. Both ports see the same
registers. Registers are 32 bits wide, ``pstrb`` selects the bytes written,
and ``pprot`` is ignored. An access to an unmapped address completes with
``pslverr`` and reads 0. ``side`` is 0 for A and 1 for B.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Address
     - Name
     - Contents
   * - 0000h
     - ``BRIDGE_ID``
     - Read only, 4D4B4201h
   * - 0010h + 40h * side
     - ``VID_DID``
     - [15:0] Vendor ID, [31:16] Device ID
   * - 0014h + 40h * side
     - ``SUBSYS``
     - [15:0] Subsystem Vendor ID, [31:16] Subsystem ID
   * - 0018h + 40h * side
     - ``CLASS_REV``
     - [7:0] Revision ID, [31:8] Class Code
   * - 001Ch + 40h * side
     - ``BAR1_SIZE``
     - [7:0] log2 of the BAR1 size, 0 or 20 to 31. Bits [31:8] are ignored
       and read 0
   * - 0020h + 40h * side
     - ``BAR2_SIZE``
     - [7:0] log2 of the BAR2/3 size, 0 or 12 to 63. Bits [31:8] are
       ignored and read 0
   * - 0024h + 40h * side
     - ``BAR4_SIZE``
     - [7:0] log2 of the BAR4/5 size, 0 or 12 to 63. Bits [31:8] are
       ignored and read 0
   * - 0028h + 40h * side
     - ``LINK_STATUS``
     - [3:0] current link speed, [9:4] negotiated width
   * - 0100h
     - ``CPL_TIMEOUT``
     - Completion timeout in microseconds, 10 to 64000, other values are
       clamped. Default 50000
   * - 0104h
     - ``QUARANTINE``
     - Quarantine period in microseconds. Default 100000. A quarantined tag
       is freed between one and two periods after it entered quarantine
   * - 0108h
     - ``CPL_MODE``
     - Bit 0 all-ones mode for A2B, bit 1 for B2A. 0 selects completer abort
   * - 0200h + 100h * side
     - ``ERR_FIRST``
     - Bit 31 valid, [3:0] event of the first logged error. Writing bit 31 as
       1 clears the first and last logs
   * - 0204h-0210h + 100h * side
     - ``ERR_FIRST_HDR0..3``
     - Header of the first logged error
   * - 0214h + 100h * side
     - ``ERR_LAST``
     - Bit 31 valid, [3:0] event of the last logged error
   * - 0218h-0224h + 100h * side
     - ``ERR_LAST_HDR0..3``
     - Header of the last logged error
   * - 0280h + 100h * side + 4 * index
     - ``COUNTER[0..15]``
     - Event counters
   * - 4000h-7FFFh
     - function A BAR0
     - The BAR0 registers of function A
   * - 8000h-BFFFh
     - function B BAR0
     - The BAR0 registers of function B

Identifiers and BAR sizes must be set before the hosts enumerate the
functions. Every other APB register may be written at any time. The APB
registers are reset only by ``rst_n``.

While function X is held in reset (see `Flush of the old link`_), an APB
write through its BAR0 window to ``DB_PEER_SET`` or ``PEER_SPAD`` acts on the
live registers of function Y, writes to the lookup table and allow lists take
effect, and writes to its other BAR0 registers are ignored.

Egress queues
-------------

The posted buffer and the transmit side keep a few shallow stores in flops.
Each queue is a pointer FIFO whose depth follows from the loop it covers, and
the bound checkers assert that none of them overflows.

In ``mkb_tx`` only three beats of data are held in flops: the beat that is
still being filled, the beat on the wire and the beat after it. A beat goes
to the RAM once it is finished. The wire register takes a beat in the cycle
it is finished when the wire is waiting for it, so an idle unit adds no
cycle. A beat finished one cycle before it is needed comes from the
next-beat register, because the RAM read for it was made before the write.
Every other beat is read from the RAM one cycle ahead. The wire register also
holds the starts, ends, last-DW indexes and nullify flags of its beat, so
every transmit output leaves a flop. An uncorrectable error that poisons a
header still in the queue sets a flag of that beat, and EP is set as the beat
enters the wire register.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Store
     - Depth
     - Loop it covers
   * - Beat queue of ``mkb_tx``
     - 9 beats
     - A slot is issued only if its furthest beat is less than eight beats
       ahead of the beat on the wire. Its beats reach the queue five cycles
       after the issue, and the issue logic sees a beat leave one cycle
       later, so eight beats are in flight at full rate. The ninth covers the
       half beat by which a cut-through TLP can be moved after its issue.
       A record of any kind, also one that issues no slot, is taken only
       while a slot could be issued, so that the record ready is made from
       registered state. Only the starts, ends, last-DW indexes, nullify and
       poison flags of the nine beats are in flops. The beat data is in two
       RAM banks of 64 x 1024 bits, one for even and one for odd beats,
       because two beats can be finished in one cycle.
   * - Dispatch queue of ``mkb_tx``
     - 2 slots
     - A slot waits here for its posted buffer read or completion line, and
       the read request leaves from this register. The issue logic looks at
       the registered count only, so one entry takes the slot issued in the
       cycle in which the other one leaves, and one slot a cycle moves
       through while every read is admitted. While the queue is empty, a slot
       without a posted buffer read or completion line skips it, and so does
       a later line of a completion piece. The first line of a piece always
       waits here, so that the line ready never depends on the record on
       offer.
   * - Spill register of ``mkb_pbuf``
     - 1 line
     - A payload write goes to the RAM in its own cycle unless a line leaves
       the tail register then, as the old tail on a jump or the merged line
       on a span, and one line a cycle leaves at most. Only a jump with a
       span sends two, and it happens only after a TLP that did not fill its
       space. The receive side leaves the next cycle free of writes then,
       and the spilled line is written in it.

Every read of a posted buffer line comes from the RAM. A write that neither
leaves a line nor meets a waiting spill goes through to the RAM in its own
cycle. A read of a line that is still pending in the tail register (the rest
of a write that spans two lines) or in the spill register waits, for one
cycle in a stream of writes, because the next write or a free cycle moves the
line into the RAM. An uncorrectable error in the RAM copy of the last line of
a waiting write is therefore found as that line is read, which for a write of
more than one line is after its header left, so the write is nullified.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Target
     - Figure
     - How it is measured
   * - 256-byte posted writes in each direction at once, credits granted
       freely
     - 32 GB/s or more each
     - payload bytes delivered per second at 400 MHz over a window of at
       least 200 writes per direction, in ``make test``
   * - 64-byte posted write, empty queues
     - 16 cycles or fewer
     - from the first ingress beat to the first egress beat, in ``make test``
   * - Peer link-down with 256 reads outstanding
     - all completed on the survivor within 2,048 cycles
     - from the cycle ``link_up`` falls to the last completion
   * - Peer link up
     - traffic flows within 256 cycles
     - from Bus Master Enable set to the first forwarded TLP
   * - Timed-out read
     - completed between the timeout and the timeout plus 2 us
     - from the read's arrival to its completion's first beat
   * - 64-byte read, empty queues
     - reported, no target
     - from the first ingress beat of the read to the first egress beat of
       its sub-request, in ``make test``
   * - 512-byte reads, 128 outstanding, the peer answers after 2 us
     - link rate, about 31.5 GB/s of completion data
     - completion payload bytes delivered per second at 400 MHz, in ``make
       test``
