Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked from the requirements and the plan alone. They ran concrete cases
through it and reported the faults they could show. A second review of the
plan added findings R14 to R19, R20 was found while the posted buffer
was designed, R21 while the completion buffer was designed, and R22 while
the egress queues were checked against the tracker. R23 and R24 record two
tracker cases that the rebuild of the tracker around RAM had to keep, and
R25 was found by the random soak test. R26 was found by the random phase
of the tracker's unit testbench, R27 by reading the tracker's RAM context
against the buffer protection, and R28 and R29 by reading the containment
logic. R30 and R31 were found by reading the commit of the old link after
a down event, and R32 by reading the tracker after a one-cycle hot reset
pulse. R33 was found by reading the error path of the old link's posted
writes, R34 by the soak replays of a hot reset with reads in flight, and
R35 by the tracker proofs, R36 by a replay of the random soak test, and
R37 by reading the abort walker of the tracker against a short down of the
requester side.
R38 and R39 were found by reading the tree, R40 by the top-level
walker test, and R41 by reading the transmit side against a down of one or
two cycles. R42 to R55 were found by running concrete cases against the
tree at commit 256061c and by reading its RTL, except R47, which a new case
of the tracker replay testbench found, and R51, which the random stimulus
added to the error unit's testbench found. R56 and R57 were shown by the
top-level tests ``test_msix_requeue`` and ``test_timeout_load``.
Each finding below has its failing
case, its severity, the fix that is now in the specification, and the test
or run that covers it. A finding whose test does not exist yet says so. A
top-level test named in the last column runs in ``make test`` and so in
CI, unless the row places it in ``make regress``, and then the row also
names the tests that still cover the point in CI.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A flush read (Length 1, both byte enables 0000) is answered with Byte
       Count 1, and a one-DW read with byte enables 0110 with Byte Count 2 and
       Lower Address bits 01. A tracker that expects 0 or 4 rejects them, and
       the read times out into a Completer Abort.
     - high
     - Tag entries keep byte enables and a zero-length flag. Byte Count and
       Lower Address are checked and emitted by the PCIe rules. The first and
       last sub-requests carry the original byte enables.
     - Unit tests of mkb_split (zero-length and partial byte enables),
       mkb_tag and mkb_cplbuf; top-level ``read_byte_enables``.
   * - R2
     - A 512-byte write from a slow ingress is cut into four pieces. Three
       leave as good TLPs before the ingress end arrives nullified, so
       unchecked data reaches the peer.
     - high
     - A write cuts through only when it leaves as one TLP, with its last
       beat held for the ingress end. A write that splits waits for its end.
     - Unit tests of mkb_split and mkb_pbuf (hold reads); top-level
       ``ingress_nullify`` (a write that cuts through and one that splits).
   * - R3
     - Controller B reboots. Its function resets, the link comes up and A's
       mirror writes leave toward B as requests of a function that may not
       issue them, into memory B now owns.
     - high
     - A peer is usable only with link up, Bus Master Enable set and bus
       number captured. Otherwise writes are dropped and counted and reads
       answered locally. Queued writes toward it are discarded.
     - Unit tests of mkb_split and mkb_order (peer not usable); top-level
       ``posted_outcomes`` (peer Bus Master Enable clear), ``link_down`` and
       ``hot_reset`` (writes dropped until Bus Master Enable is set again).
   * - R4
     - A root port broadcasts PME_Turn_Off and waits for PME_TO_Ack, which
       the bridge cannot send. Set_Slot_Power_Limit on every link up is
       logged as UR.
     - medium
     - Messages are classified. PME_TO_Ack is sent, Set_Slot_Power_Limit is
       captured, Vendor_Defined Type 1 is dropped silently, and only the
       other messages get UR.
     - Unit tests of mkb_xlat and mkb_edit; top-level ``messages``.
   * - R5
     - With 1 KiB lookup-table segments, a 512-byte write at segment offset
       300h is translated by segment k alone and its last 256 bytes land past
       that segment's target.
     - medium
     - Segments are at least 4 KiB, so no TLP crosses a segment.
     - Unit test of mkb_xlat (lookup-table translation).
   * - R6
     - A read's tag times out and is freed while its sub-request still waits
       for credits. A new read gets the same tag, both sub-requests leave
       with one transaction ID, and the first completion goes to the wrong
       requester as good data.
     - high
     - Departures are reported. A tag that fails before departure is
       cancelled, its sub-request dropped at the head of its queue, and the
       tag freed only then.
     - Completion model (``make model``); unit test of mkb_tag
       (``tag_queued_timeout``); top-level ``cancelled_tag`` and
       ``fast_rearm``.
   * - R7
     - In completer-abort mode the rest of a failed chain becomes orphans
       that are freed at timeout without quarantine. Late completions that
       match are returned to new requesters as good data.
     - high
     - Every sent tag without all its bytes or an error-status completion is
       quarantined before it is freed. Only the link-down flush frees sent
       tags at once.
     - Completion model (``make model``); unit test of mkb_tag
       (``tag_orphan_timeout``, quarantine length); top-level
       ``originator_down_timeout``, ``quarantine_completion_before_end``
       and ``quarantine_tag_reuse`` in CI, and ``orphan_quarantine`` in
       ``make regress``.
   * - R8
     - A 512-byte read returns as two 256-byte pieces. The second line of the
       second slot shows a double-bit error after the header left, the piece
       is nullified, the slot is freed, and the byte counts no longer add up.
     - high
     - Completions are store-and-forward. Every line of a piece is read and
       checked before its header leaves. An uncorrectable error poisons the
       piece, and a completion is never nullified.
     - Unit test of mkb_cplbuf (single- and double-bit injection at write
       and read time); top-level ``completion_ecc``,
       ``completion_ecc_while_leaving`` and ``completion_ecc_corrected``
       (payload lines), ``piece_records_a2b`` in CI and
       ``piece_records_b2a`` in ``make regress`` (single- and double-bit
       errors in the stored piece records).
   * - R9
     - Sub-requests answered as four 64-byte completions cost six tracker
       operations each. One operation per cycle caps reads at about 17 GB/s,
       and a burst of completions delays a timeout past the 2 us bound.
     - high
     - The tracker has a completion port for two completions per cycle and a
       second port for allocate, departure, free and timeout, with a
       guaranteed share for the timeout sweep. The link-down flush acts on
       every entry at once and takes no port.
     - Pipeline model (``make model``); unit test of mkb_tag (two completions
       per cycle with the sweep running); top-level ``read_throughput``
       (32.1 GB/s) and ``read_waits_for_tags``, in which 300 reads time out
       within the 2 us window. A burst of four 64-byte completions per
       sub-request during a timeout has no test of its own.
   * - R10
     - Host A holds posted credits, the posted buffer toward A fills, and B
       gets a hot reset. B's next advertisement is PH 0, which PCIe reads as
       infinite, and B can overrun the buffer.
     - high
     - 63 PH and 992 PD are advertised with 1 PH and 32 PD in reserve, so the
       advertisement is never below the minimum. A second link-down before
       the reserve is whole holds flow-control initialization until old
       writes drain.
     - Unit test of mkb_pbuf (advertisement after link-down, second
       link-down); top-level ``init_advertisement``, ``link_down``
       (advertisement with writes held) and ``second_link_down``.
   * - R11
     - Cutting reads at 256-byte address boundaries makes a 512-byte read at
       offset 40h use three tags and 768 bytes of slots.
     - medium
     - Partly fixed. Reads are cut in 256-byte steps from the start address
       rounded down to 128 bytes, which R18 requires, so a read that starts
       on a 128-byte boundary takes ceil(length / 256) tags. A 512-byte read
       at 40h still takes three tags, because the Read Completion Boundary
       rule of R18 takes precedence over slot use.
     - Unit test of mkb_split (tags per read at every offset class);
       top-level ``read_split``.
   * - R12
     - 256 outstanding 32-byte reads return two completions per beat, but
       completions pass xlat at one per cycle, so ingress backs up without
       bound. A translation write that holds xlat also holds completions.
     - high
     - Completions bypass xlat and reach the tracker at two per cycle. Fences
       are stamped at ingress and posted writes, dropped ones included, are
       retired in ingress order.
     - Unit tests of mkb_rx (two completions per beat), mkb_tag (two per
       cycle with bypass) and mkb_order (retire counting); top-level
       ``two_completions_per_beat``.
   * - R13
     - Slot offsets equal address offsets, so every slot's first 64 bytes sit
       in one single-port column, capping 64-byte reads at 12.8 GB/s.
     - low
     - Granule g of slot s is placed in column (g + s) mod 4.
     - Unit test of mkb_cplbuf (column mapping); top-level
       ``completion_columns`` (64-byte reads at 20.4 GB/s).
   * - R14
     - A write cuts through and is charged 1 PH and 16 PD, its ingress end
       arrives nullified and the egress copy is nullified. The receiver
       returns no credit for it and nothing takes the charge back. After 64
       such events posted traffic to that side stops.
     - high
     - The transmitter reports every TLP it nullifies or discards after it
       was charged, and the ordering unit subtracts its credits from the
       consumed counts. A receiver returns no credit for a nullified TLP.
     - Unit tests of mkb_tx (take-back of the charged amount) and mkb_order
       (charge taken back); top-level ``nullify_credit_leak`` (PH limit 4, 24
       nullified writes, a shim that returns no credit for nullified TLPs).
   * - R15
     - A fence is a finite count. A requester posts one write and then only
       reads. After 2^31 more writes from others the wrapped comparison puts
       its old ID-based Ordering fence in the future, and its next read is
       held until it times out.
     - medium
     - Fences are 16-bit with a reached flag, set by a sweep over every stored
       fence long before the count advances half its range.
     - Unit tests of mkb_rx (bucket sweep) and mkb_order (count wrap with an
       old fence in the queue).
   * - R16
     - The peer hangs with its link up. 256 reads hold every tag. Read 257
       gets a tag and its time stamp only after the first reads time out and
       are quarantined, so it ends at about twice the timeout plus the
       quarantine, after the host's own timeout.
     - high
     - Reads are stamped when they enter the read queue and carry the stamp
       into their tags. A read whose time runs out before it has tags is
       answered without tags.
     - Completion model (``make model``); unit test of mkb_split (expiry
       at the threshold and across the stamp wrap); top-level
       ``read_waits_for_tags`` (300 reads to a silent peer at 10 and 20 us).
   * - R17
     - A header parity error in a queued write flips an address bit. The plan
       poisons the write and sends it to an address 1 MiB away, where the
       receiver still writes or marks the line.
     - high
     - A header parity error found before the header leaves discards the TLP
       and returns its space and credits. Poison is used for payload errors
       only.
     - Unit tests of mkb_split, mkb_edit, mkb_order and mkb_tx (parity
       errors injected); top-level ``header_parity`` (posted writes),
       ``parity_queued_read_a2b`` and ``parity_queued_read_b2a`` (a single
       bit error in the record of a read waiting for tags, corrected),
       ``uncorrectable_queued_read_a2b`` and ``uncorrectable_queued_read_b2a``
       (two bit errors in one code word of that record, discarded and
       counted), ``leak_a2b_abort``, ``leak_b2a_all_ones`` and
       ``leak_double_fault`` in CI and ``leak_a2b_all_ones`` and
       ``leak_b2a_abort`` in ``make regress`` (read sub-requests in the
       egress non-posted queue, whose tags must not leak).
   * - R18
     - A host with a 128-byte RCB reads 512 bytes at 40h. Sub-requests cut at
       256-byte steps from 40h end at 140h, so a completion piece that is not
       the last ends off the 128-byte boundary.
     - medium
     - Read steps are counted from the start address rounded down to 128
       bytes, so each sub-request still fits its 256-byte slot and every
       piece but the last ends on a 128-byte boundary.
     - Completion model (``make model``); top-level ``read_rcb``.
   * - R19
     - B is reset with 256 of its reads outstanding in healthy host A. One
       rule calls completions for orphans unexpected, another frees orphans
       that complete. Under the first, A reports 256 false errors and the
       tags stay held for the timeout and quarantine.
     - medium
     - Completions for orphans are checked and counted normally, their data
       is dropped without an error, and the tag is freed at the last byte.
       Entries complete at the reset are freed once their queued output is
       discarded.
     - Completion model (``make model``); unit test of mkb_tag
       (``tag_originator_down``); top-level ``contain_random`` and
       ``read_link_down`` in CI, and ``orphan_completions`` in ``make
       regress``.
   * - R20
     - A posted write arrives nullified after its header. The link partner
       never counted it, so its credits are free again at once, but its slot
       and ring units stay occupied until the slot is freed in arrival order.
       With the oldest slot stalled by withheld egress credits, two nullified
       writes leave the partner holding more credits than the buffer has
       room for, and a good write sent within those credits is dropped with
       ``RX_OVERFLOW``.
     - high
     - The receive side counts the partner's credits by the PCIe receiver
       rules and drops a posted TLP with ``RX_OVERFLOW`` only when it needs
       more. A posted TLP within the credits that finds no room waits at its
       header with the stream held, and a one-beat skid register keeps the
       beat taken behind it. The posted buffer also holds the stream while a
       nullified write is held and the partner's credits reach into the
       reserve, which keeps the reserve free for the next advertisement.
     - Unit tests of mkb_rx (stall, stall-long and credit phases) and
       mkb_pbuf (the receive side and posted buffer together: oldest write
       held, two nullified writes, partner at full credits); top-level
       ``overflow_after_nullify``.
   * - R21
     - A completer answers 32-byte reads whose slots all map to one column of
       the completion buffer, two completions per beat. The column takes one
       granule write per cycle, its write queue overflows after about eight
       beats, and completion data is corrupted.
     - high
     - The completion buffer holds the receive stream of the side the
       completions enter on while any column queue holds six or more
       granules. The queue is 14 deep, which covers every beat already taken
       when the hold rises.
     - Unit test of mkb_cplbuf (200 completions into one column, with and
       without receive stalls, and no hold at link rate with completions
       spread over the columns).
   * - R22
     - A header parity error hits DW1 of a read sub-request waiting in the
       non-posted queue, after its tag and completion slot were reserved.
       The queue drops the sub-request but looks up its tag only when DW1
       passes parity, so it reports nothing. The tag stays reserved, its slot
       stays in use, and the read ends only by timeout.
     - high
     - The record carries a second copy of the egress tag with its own
       parity. A read with a bad header is dropped at selection and its tag,
       from DW1 or from the copy, is reported as dropped, so the tracker
       answers the read in the completion mode and frees the tag without
       quarantine. The case of both copies bad is specified.
     - Unit test of mkb_order (reads with DW1, the copy or both bad);
       checker ``mkb_order_sva``; top-level ``leak_a2b_abort``,
       ``leak_b2a_all_ones`` and ``leak_double_fault`` in CI, and
       ``leak_a2b_all_ones`` and ``leak_b2a_abort`` in ``make regress``.
   * - R23
     - A completion for a pending sub-request arrives in the cycle in which
       the timeout sweep finds the same entry expired. Applied in either
       order without a rule, the originator gets both the data and a
       synthesized completion, or neither.
     - high
     - When both tracker ports touch one tag in one cycle, the completion is
       applied first and the sweep sees its result, so exactly one
       completion set reaches the originator.
     - Completion and pipeline models (``make model``); unit test of mkb_tag
       (completions raced against departures and expiry in the random
       phases, and the context bypass tests); top-level
       ``completion_meets_timeout`` and ``two_completions_one_beat``; proof
       ``formal/mkb_tag_race.sby``, whose earlier counterexamples were faults
       of its harness (a completion with T8 set counted as naming the tag,
       and a wrapping slot check) and which passes at depth 21 since they
       were fixed; proofs ``formal/mkb_tag_once_ones.sby`` (one record per
       allocation in all-ones mode, by induction) and
       ``formal/mkb_tag_once.sby`` (both modes, bounded at depth 18).
   * - R24
     - The peer goes down with 256 reads outstanding. With the plan's flush,
       which fails one tag per cycle, and an emitter that answers one read
       per piece, every read must still be answered on the survivor within
       2,048 cycles.
     - high
     - The flush fails every pending and reserved tag in the cycle after the
       down and frees it without quarantine once it is answered, and the
       emitter answers each failed read with one completion in the selected
       mode. A flushed tag whose sub-request leaves while the side is usable
       again keeps its quarantine (R26).
     - Unit test of mkb_tag (``directed_flush``, 256 reads in both modes);
       top-level ``read_link_down`` and ``read_link_down_all_ones`` (256
       reads answered within the bound, figures in the README); bounded
       proof ``formal/mkb_tag_flush.sby`` (every owed record within 40 cycles
       of its flush at 8 tags).
   * - R25
     - Side B takes a beat in the cycle of a ``hot_reset_b`` pulse, because
       the side is down only from the next cycle. The receive side clears
       its input register at down, so short writes that end in that beat are
       lost although the link partner has them acknowledged. Writes taken a
       few cycles earlier are lost too, because function B's BARs return to
       reset values in the first cycle of down while those writes still wait
       for the window match, so they miss every window and are dropped.
     - high
     - The receive side parses every beat already taken after down rises,
       drops only the non-posted requests among them and discards the TLP
       left open. The function reset waits until every request of the old
       link has passed the commit stage, at most 512 cycles, and the receive
       port stays closed until then.
     - Top-level ``hot_reset_pulse_beat``; unit tests of mkb_rx, mkb_xlat
       and mkb_cfg (queued configuration and BAR0 bursts at a hot reset
       pulse and a link-down).
   * - R26
     - The peer link goes down for a few cycles with a read reserved, while
       the flush visits one tag per cycle. The link comes back and the
       sub-request leaves before the flush reaches its tag. The flush then
       fails the pending tag and frees it at once, as sent on the dead link.
       The tag is handed out again about 200 cycles later, and a late
       completion of the old read on the new link would be taken as data of
       the new one.
     - high
     - Every entry is flushed in the cycle after the down, and no
       sub-request leaves toward the peer before it is usable again. A
       departure reported while the side is not usable frees a flushed tag
       at once as one of the old link, and one reported while it is usable
       gives the tag its quarantine back. The later tags of a read whose
       chain was open at the down are failed as they are allocated, so none
       of its sub-requests leaves on the next link, and the side is not
       usable before the chain has ended.
     - Unit test of mkb_tag (``tag_departure_after_rearm``, a departure
       on a usable side at nine times after a four-cycle down, each of
       which must wait out its quarantine, and the port checker
       ``a_alloc_link`` in the random storm), the mkb_tag replay testbench
       (departures reported before the side is usable) and the mkb_order
       testbench (reads toward a side that is not usable). The open chain
       is covered by the completion model (``make model``) alone and has no
       directed test yet.
   * - R27
     - One bit flips in the tracker's RAM context of a pending read, in the
       byte count or the requester ID. The next completion is checked
       against the wrong count, or the answer goes to the wrong requester or
       carries good data under a wrong Byte Count.
     - high
     - Every tracker RAM word carries SECDED. A single flip is corrected and
       counted. An uncorrectable word fails the read in the completion mode
       and quarantines a sent tag, or, when the requester fields are lost,
       frees the slot and tag without an answer. Both are counted and set
       the AER internal error bits. An uncorrectable chain link is not
       followed and holds the rest of its read (known gap).
     - Unit test of mkb_tag (``tracker RAM errors``: one and two flips in
       the stamp, count, requester and link copies).
   * - R28
     - Requests still in the receive queue of side B when it goes down wait
       there while the translation pipeline drains, and enter it afterwards
       as if they came from the next link. An old read can then be answered
       on the new link, and an old write is matched against the reset BARs.
     - high
     - The queue is drained as part of the flush of the old link. Its posted
       requests take effect under the old configuration, its non-posted
       requests are discarded, and requests of the next link are taken only
       after the function reset.
     - Unit tests of mkb_rx and mkb_xlat (requests queued at the down event);
       top-level ``hot_reset_pulse_beat`` and ``hot_reset_requests_queued``
       in CI, and ``link_down_requests_queued`` in ``make regress``.
   * - R29
     - A write of the old link that rx takes in the cycle of a one-cycle hot
       reset pulse allocates buffer space in the last cycle in which the
       posted advertisement is recomputed. The owed credits drop by the write
       but the advertisement does not, so the partner of the next link holds
       one write more than the free space less the reserve.
     - high
     - The advertisement is computed from the free space less the space
       allocated in the same cycle, and owed is set to the advertisement.
       The advertisement is recomputed in every cycle of down until
       ``init_valid`` has been high. rx loads owed in every cycle of down and
       in the cycle after, and allocates nothing in that last cycle.
     - Unit test of mkb_pbuf (old writes allocated in the first or the last
       cycle of a two-cycle down, the shortest that the posted buffer sees,
       and the credit load checked a cycle late in every cycle of down and
       the cycle after); bound check ``a_no_alloc_after_down``; top-level
       ``hot_reset_credit_advertisement``.
   * - R30
     - A posted write of side B's old link that is committed after B's hot
       reset raises an Unsupported Request. Its ERR_NONFATAL message leaves
       toward B about 24 cycles after the pulse, on the new link, before
       the function reset has cleared the reporting enables.
     - medium
     - The error is logged and counted under the old configuration, but no
       message and no error event leaves toward a side from its down event
       until two cycles after its function reset. A dropped message is
       never sent later.
     - Unit test of mkb_err (commits of several lengths after a hot reset
       and a link-down with errors in every cycle, which fails without the
       fix); bound checker ``assert_no_msg_in_commit``; top-level
       ``hot_reset_error_commit`` in CI and ``link_down_error_commit`` in
       ``make regress``.
   * - R31
     - The function reset at the end of the old link's commit went from
       ``mkb_xlat`` into ``mkb_cfg`` through logic, a path across units
       that no unit synthesis times.
     - low
     - The function reset leaves ``mkb_xlat`` from a flop, one cycle after
       the last old request passes, and the flush is held for that cycle so
       that every unit leaves it together.
     - Unit tests of mkb_xlat and mkb_cfg with the new timing; top-level
       reset tests (``test_reset_cases``, ``test_contain``).
   * - R32
     - After a one-cycle hot reset pulse of the requester side, the tracker
       marked the old link's entries one cycle late. A sub-request allocated
       in the cycle after the pulse was neither cancelled nor dropped and
       kept its tag, and a completion record taken by the emitter in that
       cycle was not marked dead, so an answer to an old read could leave
       on the new link.
     - high
     - The cycle after a down of the requester side counts as down for
       allocations, answers without a tag and emitter records.
     - Unit tests of mkb_tag (``tag_down_pulse_alloc`` and
       ``tag_down_pulse_record``, which fail without the fix); top-level
       sweeps of the pulse across sub-request allocation and the start of
       the answer (``test_hot_reset_reads``) in ``make regress``, with
       ``contain_random``, ``walk_hot_reset`` and the shorter reset tests
       in CI.
   * - R33
     - Side A goes down while a posted write that will be dropped for an
       Unsupported Request waits in the posted buffer behind writes that
       wait for B's credits. The write leaves after function A has been
       reset, sets UR Detected and the AER status of the new function, and
       its ERR_NONFATAL message leaves on the new link once the new host has
       enabled reporting.
     - medium
     - The posted buffer counts the records that wait through a function
       reset of their side and flags each as it is taken. The configuration
       unit counts and logs the UR, CA and poisoned events of a flagged
       record but keeps them from the function's status, AER and messages,
       and the error unit takes no header from its log entry.
     - Unit tests of mkb_pbuf (``old_slots_across_resets`` and function
       resets in the second random run), mkb_cfg (``test_old_write``) and
       mkb_err (old logs beside errors of their kind), which fail without
       the fix. Bound checks ``a_old_within_waiting`` and
       ``a_all_old_after_reset``. Top-level tests
       ``test_late_old_error_after_reset`` (which fails without the fix) and
       ``test_early_old_error_before_reset``.
   * - R34
     - The requester side goes down while a read's tags are being
       allocated. The splitter held allocations in every cycle after a down
       cycle, not only in the first, so the read stopped for the whole down
       period (about 2,050 cycles in the soak), blocked the read queue of
       the next link and then allocated the rest of its chain, each tag
       cancelled without an answer.
     - medium
     - The splitter discards the read being cut in the first cycle of down,
       also in mid-chain, and returns no NPH credit for it. The tracker
       never waits for the rest of an open chain.
     - Unit test of mkb_split (downs of 1 to 2,048 cycles in mid-chain,
       which fails without the fix); bound checker ``a_down_drop``; tracker
       proofs with a harness that may drop an open chain at the down;
       top-level ``contain_random`` and ``walk_hot_reset`` in CI, and the
       ``test_hot_reset_reads`` sweeps in ``make regress``.
   * - R35
     - After a one-cycle peer link-down, ``flush_busy`` was low in the first
       cycle of the flush, which then visited one tag per cycle, because its
       visit counter had already restarted while its done flags still showed
       the previous flush. A
       read started at the tracker's port in that cycle was answered as
       flushed. In the bridge the peer stays unusable until it is enumerated
       again, so only the tracker's own contract was broken.
     - low
     - ``flush_busy`` is high from the cycle after ``egress_down`` rises for
       as long as allocations are failed as flushed, for two cycles after,
       and while a flushed entry is left.
     - Unit test of mkb_tag (``tag_short_down_busy``, which starts a read in
       the first cycle in which ``flush_busy`` is low after a one-cycle
       down, expects its data and requires that cycle within 7 cycles of the
       down); tracker proofs.
   * - R36
     - After eight soak rounds on seed 8, ``PEER_DROP`` of side B read 323
       where the model predicts 328. At a link-down of A, writes from B that
       ``mkb_tx`` had already taken for A but not yet started on the link
       were thrown away uncounted, because only ``mkb_order`` counted the
       writes discarded toward a down side. Up to two TLPs per beat of the
       nine-beat queue and one per stage before it can wait there.
     - medium
     - ``mkb_tx`` keeps the number of last pieces of forwarded writes
       between issue and the link. At a link-down it counts every one whose
       first beat has not left as ``PEER_DROP`` of the side the write came
       from, one a cycle. A write whose first beat has left is nullified as
       before.
     - Unit test of mkb_tx (link down with writes queued between issue and
       the link, and a ``PEER_DROP`` check in every phase, which fails
       without the fix); top-level ``test_soak`` in CI and
       ``soak_seed_8_round_8`` in ``make regress``.
   * - R37
     - The requester side goes down for one to a few cycles while abort
       walks wait behind the walker, which can lag about 85 cycles behind
       the answers that queued them. The down cancels the reserved later
       steps of the aborted reads, they are dropped at the egress queue
       head, and their tags are handed to reads of the next link. A lagging
       walk then followed a stale chain link and cancelled or orphaned the
       tag of a new read, which the bridge never answered.
     - high
     - The tracker queues no abort walk while the requester side is down or
       in the cycle after, and clears the queued walks and the walk in
       progress in those cycles. The down already cancels, orphans or marks
       for a drop every entry that such a walk would reach, so the walk has
       nothing left to do.
     - Unit test of mkb_tag (``tag_walker_down_race``, downs of one to
       three cycles, which fails without the fix); bound checks
       ``a_walk_chain`` and ``a_walk_held``, of which ``a_walk_chain``
       stops the unit run without the fix; top-level ``walk_hot_reset`` in
       CI, and ``walk_link_down`` and ``walk_sweep`` in ``make regress``.
       None of the top-level tests reaches the fault, which only the unit
       case shows.
   * - R38
     - A function sends ERR_FATAL or ERR_NONFATAL while SERR# Enable is set,
       and its Status register's Signaled System Error stays 0, where PCIe
       requires it to be set. Software that checks the bit after a system
       error finds nothing.
     - medium
     - The error unit pulses a Signaled System Error request when it hands
       an ERR_FATAL or ERR_NONFATAL message to the posted queue while SERR#
       Enable is set, and the function sets Status bit 14 from it. The bit
       is RW1C and cleared by a function reset.
     - Unit tests of mkb_cfg (``test_system_error``) and mkb_err (the bit
       compared with the model in every cycle); top-level test of Signaled
       System Error in ``dv/tests/``.
   * - R39
     - The counter unit picked the splitter's errors of an old-link write by
       fixed numbers, event source 3 and log source 2, that had to follow
       the order of the event and log lists built in ``mkb_top``, and no
       check tied them together. The log number was already wrong: the
       receive side has two log sources, so source 2 is translation. When
       an old write's UR left in the cycle of a current UR logged by
       translation, the old write's log was not flagged old, the current
       one was, and the header log took the old write's header.
     - low
     - Every event and log source has a named index in ``mkb_defs.vh``.
       ``mkb_top`` places each source by its name, and ``mkb_cfg_count``
       picks the splitter's event and log by name. The bound checkers of
       ``mkb_cfg_count`` and ``mkb_err`` assert that an old-link event of
       the splitter reaches no status, AER bit or message, that exactly its
       log is flagged old, and that a flagged log sets nothing and never
       becomes the header log.
     - Unit test of mkb_cfg (an old write's log beside a current UR logged
       by translation, which fails without the fix); bound checks
       ``assert_old_event_hidden``, ``assert_old_log_flag`` and
       ``assert_header_not_old`` with their neighbours, which fire on
       copies with the lists reordered, the old numbers restored or the
       flag ignored.
   * - R40
     - Side A's link goes down for exactly one cycle while the Completer
       Abort answers of 64 failed reads stream out on ``m_tx_a``, 40 cycles
       after the first abort was taken on B. The transmit unit's down input
       is a register of ``link_up_a``, so it is high in the cycle in which
       the link is already up again. The beat on offer in that cycle, a CA
       completion with Byte Count 512 for requester 0208h and tag 6Ah, left
       on the new link, whose host may have reused the tag.
     - high
     - ``mkb_tx`` withholds the beat that it placed before the down was
       seen, in the first cycle in which its down input is high, and offers
       only the nullified end of an open TLP in the later cycles of down. A
       read or write held back is reported gone or counted in ``PEER_DROP``
       like the rest of its pipeline. The containment sequence in the
       specification states what the transmit stream may offer then.
     - Unit test of mkb_tx (one- and two-cycle downs with completions on
       offer, which fails without the fix); bound check
       ``a_down_offers_only_end``, replaced by ``a_down_offers_nothing``
       with R41; top-level ``walk_hot_reset`` in CI, and
       ``walk_link_down`` in ``make regress``, whose second trial fails
       without the fix.
   * - R41
     - Side B's link goes down for one cycle while a cut-through posted
       write of four beats is open on ``m_tx_b``, one beat after its header
       left. ``mkb_tx`` closes the write with a nullified beat that has no
       start and offers it in the second cycle of the next link, or in its
       first cycle after a two-cycle down. B's data link layer reset its
       framing at the down, so that beat is an end without a start, a
       framing error on the new link.
     - medium
     - ``mkb_tx`` abandons the TLP open on the wire at the down, without a
       closing beat, and offers nothing while down. The rest of the TLP
       frees its buffer space and slots as a discarded entry does, and the
       TLP is counted in ``TX_NULLIFIED``. Step 3 of the containment
       sequence in the specification states it.
     - Unit test of mkb_tx (a cut-through write and a completion of several
       beats open at downs of one, two and three cycles and at a hot reset
       pulse, at six offsets from the first beat, which fails without the
       fix); bound checks ``a_down_offers_nothing``, which replaces
       ``a_down_offers_only_end``, and ``a_beat_in_tlp``. In CI, the
       framing monitor of every top-level test, ``contain_random``, which
       abandons a posted write at a link-down, and the other link-down, hot
       reset and re-arm tests. In ``make regress``, ``tx_framing`` (downs
       of one to three cycles and hot reset pulses at every beat offset of
       an open write or completion, on both sides, which fails without the
       fix), ``tx_framing_swapped``, ``pulse_across_answer`` and
       ``contain_random_seed_10``.
   * - R42
     - Side A goes down while writes toward a stalled B drain from the
       posted buffer. The advertisement moved while ``init_valid`` was high
       and owed took the newest value, so a partner that sampled in an
       early cycle lost the difference for the life of the link. It held
       28 PH and 32 PD at quiescence instead of 63 PH and 992 PD.
     - high
     - ``mkb_pbuf_credit`` fixes the advertisement and owed from the first
       cycle in which ``init_valid`` is high after a down, until the side
       goes down again. Space freed later is returned once the link is up.
       ``mkb_xlat`` withdraws ``init_valid`` in the cycle after
       ``link_up_x`` falls or ``hot_reset_x`` pulses.
     - Unit tests of mkb_pbuf (the partner samples in a random valid cycle,
       and old writes drain after it sampled in the first, which fails
       without the fix) and mkb_xlat (withdrawal at every down); bound
       checks ``a_adv_fixed``, ``a_init_fall`` and ``a_init_steady``;
       top-level ``credit_init_first_cycle``, ``credit_init_last_cycle``
       and ``credit_init_second_down_first_cycle`` in CI and
       ``credit_init_later_cycle`` and
       ``credit_init_second_down_later_cycle`` in ``make regress``, each
       of which fails without the fix, and ``second_link_down`` and
       ``hot_reset``, which expect the advertisement fixed from the rise of
       ``init_valid``.
   * - R43
     - Side B gets a one-cycle hot reset while split reads from A are queued
       toward it. The splitter kept issuing sub-requests on tags reserved
       before the down, and once the short flush was over one left on
       ``m_tx_b`` from the reset function, with requester ID 0000h and Bus
       Master Enable clear. ``mkb_order`` discarded a non-posted head only
       during its own flush or when its tag was cancelled.
     - high
     - ``mkb_order`` discards every non-posted head and every queued MSI-X
       write toward a side that is not usable (an MSI-X write is handed back
       to its function, see R56), and reports the dropped head to the
       tracker, which fails the tag and answers the read in the
       completion mode. ``mkb_edit`` holds an MSI-X write that is not yet
       queued until its side is usable.
     - Unit tests of mkb_order (reads and an MSI-X write toward a side that
       is up but not usable) and mkb_edit (an MSI-X write held while the
       side is not usable), both of which fail without the fix; bound check
       ``a_no_request_unusable``; top-level ``hot_reset_queued_reads`` (fails without the fix),
       run with the ``UsableMonitor`` of ``dv/tb/contain.py``.
   * - R44
     - Side B goes down in the cycle after a sub-request's last beat and
       comes up at once. The departure report reached the tracker in the
       cycle after the egress down fell and was taken as one of a live
       link, so the flush made the tag an orphan instead of freeing it. ``OCC_TAGS`` of A2B stayed at 1 until the 50 ms completion
       timeout.
     - medium
     - A departure counts as sent on a live link only when the egress side
       was usable in the cycle of its report. ``mkb_tag`` takes the side's
       usable flag on its ``egress_usable`` input for this.
     - The mkb_tag replay testbench (a second departure reported in the
       first cycle after a three-cycle down, in both completion modes and
       eight phases, which fails without the fix); tracker proof invariant
       ``inv_dep_usable``; top-level ``departure_after_down`` (fails without the fix).
   * - R45
     - Side B gets a hot reset pulse a few cycles after the beat of a read
       from B, in the cycle in which the read enters the read queue.
       ``m_rxfc_b_init_valid`` rose, fell and rose again, and
       ``a_init_drain`` fired, because the read count of
       ``mkb_split_read`` lagged the queue by a cycle.
     - medium
     - The read count is the queue level and the setup register of the
       current cycle.
     - Unit test of mkb_split (the count around a one-cycle down after a
       read entered, which fails without the fix); top-level
       ``hot_reset_init_valid`` (fails without the fix, pulses 2 to 8 cycles after the read's
       beat).
   * - R46
     - 256 reads of 256 bytes to a silent peer time out together in
       all-ones mode. The last of them were answered 4,804 cycles after
       arrival with a 10 us timeout, where the window ends at 4,800. Three
       delays added up. Ticks of 128 cycles let a read fail up to 224
       cycles late, the upward sweep trailed the ascending tags of the burst
       by up to a round, and ``mkb_tag_search`` masked the chosen block
       after every choice. With one record taken every third cycle, every
       pick landed on the same block, and the two blocks below it waited
       until every higher block had drained.
     - medium
     - Stamps count ticks of 16 cycles in 21 bits, and the timeout is
       exactly ``CPL_TIMEOUT`` * 25 ticks. The sweep steps down through the
       tags. The search masks a block only after a pick from it. The
       specification states the load of answers under which the window
       holds.
     - Unit test of mkb_tag (``directed_timeout_burst``, 256- and 128-byte
       pieces from four sweep positions, which fails without the fix);
       top-level ``timeout_window_all_ones`` (fails without the fix) and
       ``read_waits_for_tags`` in CI, and ``timeout_window_abort`` in
       ``make regress``, which cannot show the fault, because its answers
       are one short completion each.
   * - R47
     - In completer-abort mode with the record queue stalled, the second
       step of a four-step read gets a CA completion. The tracker frees the
       completed third step, whose tag goes to a new read before the CA
       record is offered. The port checker walked the chain from the failed
       tag, stopped at the reused tag and left the fourth step owed, so
       ``a_record_due`` fired although every read was answered correctly.
     - low
     - The checker gives every read a chain number at its first allocation,
       which its later tags inherit, and the CA record exempts every owed
       tag of its chain.
     - The mkb_tag replay testbench (an abort record stalled while a freed
       step goes to a new read, which fails without the fix); top-level
       ``read_errors`` and ``port_ready_patterns`` in CI, and
       ``abort_under_backpressure`` in ``make regress``, which did not
       reach the fault on the old tree.
   * - R48
     - ``a_rd_slot_live`` fired on every poisoned write that cut through.
       ``mkb_split`` leaves the slot of such a write unpopped until its
       ingress end is known, while ``mkb_tx`` already reads its lines, and
       the checker counted only popped slots as live. Data and counters
       were right.
     - low
     - The checker counts the offered slot as live while its end is pending
       and in the cycle in which it is popped.
     - Unit test of mkb_pbuf (slot reads before the pop, which fails
       without the fix); top-level ``poisoned_cut_through`` (fails without the fix).
   * - R49
     - A one-DW write with TD set and a digest misses every BAR. Its header
       was logged in ``ERR_LAST_HDR`` and the AER header log with DW0
       40000001h instead of 40008001h, because ``mkb_rx_dec`` cleared TD in
       the record header.
     - low
     - The receive record keeps the header as received. Forwarded TLPs still
       leave with TD clear, because ``mkb_edit`` builds every egress DW0
       from its fields.
     - Unit test of mkb_rx (a directed write with a digest and TD in every
       record); top-level ``logged_digest`` (fails without the fix).
   * - R50
     - The host of side A puts its function in D3hot. Forwarded writes from
       B and MSI-X writes still left on ``m_tx_a``, and ``BRIDGE_STATUS`` of
       B showed A usable.
     - medium
     - Usable and the MSI-X send condition also require the function in
       D0. Writes toward a function in D3hot are dropped and counted in
       ``PEER_DROP``, reads are answered on the requester side, and its
       vectors stay pending until it is back in D0.
     - Unit tests of mkb_err and mkb_db (the power state driven at random,
       and directed cases into D3hot and back); top-level ``d3hot_peer`` (fails without the fix).
   * - R51
     - ``hot_reset_x`` arrives in the first cycle after ``link_up_x`` rises.
       The function reset of the previous down was still high in the cycle
       in which the new down started, so ``mkb_err`` took it as the new
       down's reset and ended its silence two cycles later. An error
       message could then leave while the old link's requests were still
       committed.
     - medium
     - ``mkb_err`` does not count a function reset in the cycle in which a
       down starts as the reset of that down.
     - Unit test of mkb_err (``test_down_after_up``); bound check
       ``assert_no_msg_in_commit``.
   * - R52
     - Reads from A wait while B is down, and B comes back with an MRRS of
       128 bytes. A 300-byte read at offset 6Ch was forwarded with a first
       sub-request of 37 DW, cut with the 256-byte step of the reset
       function's MRRS. The cut was made when the read left the queue,
       while the choice to forward it is made at launch.
     - medium
     - The cuts of both steps are prepared when the read leaves the queue,
       and the one of the MRRS in force is taken at launch.
     - Unit test of mkb_split (the MRRS changed while a read waits to
       launch, which fails without the fix); bound check ``a_cut_step``;
       top-level ``cut_after_peer_returns`` (fails without the fix).
   * - R53
     - A malformed MWr of Length 10 led by a TLP prefix returned 1 PH and no
       PD, because the prefix DW was decoded as the header. The partner
       lost the write's data credits for the life of the link.
     - medium
     - ``mkb_rx_dec`` takes the credit class and count from the first DW
       after the prefixes in the half where the TLP starts. A TLP whose
       prefixes fill that half is charged as a non-posted request without
       data.
     - Unit test of mkb_rx (prefixed TLPs of every class at random, and
       directed ones in both halves, across the half boundary and past the
       first half); top-level ``prefix_credits`` (fails without the fix).
   * - R54
     - Every unit port had 500 ps of input and output delay, so a path from
       a register of one unit to a register of the next could spend
       2,000 ps in each unit against the 2,500 ps clock.
     - medium
     - Ports fall into a forward and a handshake class whose budgets add
       up to the clock period across a connection (see
       ``doc/synthesis.rst``). ``make synth-top`` reports the worst path
       between registers of different units.
     - ``make synth`` and ``make synth-top``, whose results are in
       ``doc/synthesis.rst``.
   * - R55
     - ``make synth`` passed a unit whose worst slack printed as -0.0, with
       one violating endpoint.
     - low
     - Slack is printed to three decimals, and the gate fails on a
       negative worst slack or TNS, on any violating endpoint and on a
       report line it cannot read.
     - ``make synth``.
   * - R56
     - Host B rings ten doorbells of function A while A's partner offers 8
       posted header credits, so the MSI-X write of vector 8 waits in the
       posted queue toward A. Host A then clears Bus Master Enable or moves
       A to D3hot. ``mkb_order`` discards the write at the queue head, as
       R43 requires, and nothing sets the pending bit again, so only 9 of
       the 10 writes reach A once it is usable. A write that ``mkb_edit``
       takes in the first cycle in which A is not usable is lost the same
       way.
     - medium
     - ``mkb_db`` sends the vector with each write, and the vector and the
       fenced flag travel in the upper inline DW of the queue record.
       ``mkb_order`` hands a write that it discards outside a flush back to
       ``mkb_db`` of the same function, which raises the vector again (as a
       doorbell raise when fenced) under the MSI-X Enable rule of a raise.
       The write is then sent once the function is usable. A down resets
       the MSI-X state, so a flush hands nothing back.
     - Unit tests of mkb_order (two writes handed back with their vector
       and fenced flag, none handed back from a flush, and hand-backs under
       random traffic), mkb_db (hand-backs while not usable, on a usable
       function, with MSI-X Enable clear and during a down) and mkb_edit
       (the record fields); top-level ``msix_requeue_bus_master`` and
       ``msix_requeue_d3hot``, which fail without the fix, and
       ``msix_requeue_sweep``.
   * - R57
     - 250 reads of 256 bytes from A, which B answers after 3 us, hold most
       of the A2B tags, and a read that B never answers gets one of the
       last free tags. For the next 20 us A keeps 240 reads open that B
       answers within 60 cycles, so A's link is full of completions. The
       emitter took the lowest ready tag and allocation hands out the
       lowest idle tags, so the timed-out read waited as long as fresh
       reads kept completing in the low blocks. Its answer left 8,918
       cycles after the read's first ingress beat, where the window ends at
       4,800.
     - medium
     - Reads failed by a timeout, a flush or a drop, reads of a requester
       that went down and reads that a sweep visit found past their timeout
       form an urgent class, which is answered ahead of data that is only
       ready. The next step of the read just answered still follows at
       once. Within a class the lowest tag goes first, but a tag answered in
       the current round waits until every other ready tag of the class has
       had its turn. The specification states the recomputed budget and the
       load under which the window holds.
     - Unit test of mkb_tag (``directed_starved_answer`` in four
       variants), whose first variant stops at the bound check
       ``a_record_order`` without the fix; top-level
       ``timeout_load_abort`` and ``timeout_load_all_ones`` (first answer
       beat 4,214 cycles after the read's first ingress beat in both
       modes, window 4,000 to 4,800), which fail without the fix.
