Protocol models
===============

The completion protocol of a direction and the tag-state pipeline of mkb_tag are
checked with two Murphi models in ``model/``. Both describe one direction (A2B):
the originator is the host on side A, the completer is the host on side B, and the
tracker, split, order and the emitter of cplbuf sit between them. The models were
written before mkb_tag and mkb_cplbuf, and the rules they forced are listed below
under "Decisions for the specification".

Running the models
------------------

You need the Debian package ``rumur``. Run ``make model`` from the top of the
repository, or ``make -C model``. Each model is translated with
``rumur --deadlock-detection stuck``, compiled with ``cc -O2 -mcx16`` into
``build/model/`` and run under ``timeout 300``. ``THREADS`` sets the number of
verifier threads (``make model THREADS=3``), and by default every hardware thread
is used. The target fails on an assertion,
an invariant, a read of an undefined value, a deadlock, or a run past five
minutes. The full verifier output is kept in ``build/model/<model>.log``, which
also holds the counterexample trace when a check fails.

Both models end their runs themselves. The originator issues a fixed number of
reads, so every path reaches a state in which nothing can happen. The only rule
enabled there is ``quiescent``, which requires every tag idle, every queue empty
and every read answered. A state with no enabled rule is therefore a deadlock or a
tag that never returned.

Completion protocol model
-------------------------

``model/completion.m`` works at message level. Each rule is one atomic step of one
unit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - part
     - what it does
   * - originator
     - Issues reads of one sub-request (2 units) or two (2 and 1 units). A unit is 128 bytes, so a sub-request of 2 units is one 256-byte step. Checks every piece it receives.
   * - split
     - Non-posted FIFO and the read being cut. A read starts at the head only while the peer is usable and takes its first tag in the same step. The later tags of its chain are taken one per step, so a peer link-down can fall inside the chain. When the peer is unusable or the head's stamp expires, the head is answered without tags.
   * - tracker
     - Tag states idle, reserved, pending, complete, failed, orphaned and quarantined, with the flags sent, left (departed or dropped), closed (error status received), flushed and resolved (answered by the emitter). An allocation is failed as flushed while the peer is down and for the rest of a chain that was open at the down, and it is cancelled when its chain has been aborted.
   * - order[B] and tx[B]
     - FIFO of sub-requests. The head is sent toward a usable peer, or dropped when its tag was cancelled or the peer is not usable, and a departure or drop report is sent to the tracker. A drop report fails a reserved tag.
   * - completer
     - Returns each request as one completion or split at the RCB, with good or poisoned data, or ends it with an error status, or loses the rest of it. Requests of different tags are answered in any order.
   * - emitter
     - Serves the chain head in completer-abort or all-ones mode and queues one piece per sub-request toward A. A slot is freed when tx[A] has read its piece.
   * - environment
     - Timeout of any reserved, pending or orphaned tag at any time, quarantine expiry, and at most one of: peer Bus Master Enable cleared and set again, peer link down and up (with Bus Master Enable set again), originator link down and up. The peer link-down flushes every tag in one step. Setting Bus Master Enable makes the peer usable only while the flush is not busy, that is, when no chain open at the down is still allocating and no flushed tag is left.

Its sizes are 2 request slots, 3 tags, chains of at most 2 sub-requests, 2 reads in
a run, one completion in flight from the completer and one piece queued toward A.
A run starts in each of the two emitter modes and each of the four environment
choices (none, or one of the three events).

The checks are:

* The originator accepts a piece only for an outstanding read, with a Byte Count
  equal to its remaining count, at the next address, no longer than what remains.
  An abort piece ends the set, and no piece may follow the last one.
* A sub-request leaves only with a reserved tag that has nothing on the link, and
  an idle tag never has a request at the completer, a completion in flight or a
  report pending.
* A completion that passes the tracker's checks must belong to the request that
  now owns the tag ("late completion delivered as data").
* The emitter reads only entries of its own chain, and no idle tag is named by a
  chain that the emitter has not yet answered.
* No sub-request of a read that had tags at the peer link-down reaches the
  completer on the next link. A run has at most one link-down, which retires
  every request at the completer, so each request held there afterwards left on
  the next link. Without the rule for an open chain this check fails in a few
  steps: the rest of the chain is allocated after the link is back, Bus Master
  Enable is set and the sub-request leaves.
* Every run ends with every tag idle and every read answered.

The model leaves out byte enables, partial first and last DWs and the zero-length
read rules (the unit is 128 bytes), Relaxed Ordering and fences, credits, the
originator's Max Payload Size below 256 bytes (each sub-request leaves as one
piece), UR and CA as separate statuses (one error status stands for both), the
data contents and ECC errors (a poisoned completion stands for both), and the
order of tags within the free-tag search. Quarantine expiry is allowed only when
no request or completion for the tag is still in flight, which stands for a
quarantine period longer than any completion can stay on the link. With 3 reads
in a run the model grows to 16.4 million states. That run passed in 165 s with 3
threads on the loaded machine of the results below, but it took 492 s of CPU time,
which leaves a 2-core machine too close to the five-minute limit.

Tag-state pipeline model
------------------------

``model/pipeline.m`` is cycle by cycle. The rule ``clock`` advances every stage
at once, and its parameters choose how many completions the completion port takes
(0 to 2) and which operation the second port takes (none, allocate, departure or
drop report, release, timeout sweep). A peer link-down flushes every tag in the
next cycle without taking a port. The originator, order[B], the completer and the
emitter run as separate rules between clock edges.

The tracker pipeline has three stages and three lanes per stage.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - stage
     - action
   * - lookup
     - Reads the state table. The value written by commit in the same cycle is bypassed in.
   * - check
     - Takes the value written by commit in the same cycle for its tag, then the result of an earlier lane of its own stage for the same tag, and computes the next state. Lane 0 and lane 1 are the completion port, lane 2 the second port, so a completion is applied before a second-port operation on the same tag. The flush comes after every lane.
   * - commit
     - Writes the state table (lane 2 last, then the flush), records the owner on allocation, queues the sub-request, and puts a tag on the ready list when its state changed into idle.

The flush passes the three stages like an operation that names every tag. It reads
every tag in lookup, takes the same bypasses in check and writes every tag in
commit, and an operation one stage behind it takes its result through the commit
bypass.

The tables are the dynamic state of each tag, the owner (the static copy), the
ready list of free tags, the pending reports and release requests of the second
port, and the egress queue. The emitter and the egress queue head
read the committed state table and nothing else. No stall is modeled. The second
port takes any enabled operation in any cycle, which covers every arbitration.

A ghost copy of the state table (``atomic``) is stepped with the same next-state
function at the moment an operation enters the pipeline, in lane order, and the
flush after them. The check stage asserts that the value it uses equals the ghost
value seen at entry, for the flush on every tag, and an
invariant requires the committed table to equal the ghost table for every tag with
no operation in flight. The model also checks double allocation, double free,
reports and releases against the wrong state, late completions accepted as data or
as error status, that an idle tag has nothing on the link, and that every run ends
quiescent.

Its sizes are 2 tags, 2 request slots, 2 reads in a run, sub-requests of 2 units
returned as one completion or two, and 2 completions in flight, so both completion
lanes can carry the same tag in one cycle. One start state has a peer link-down,
which empties the return path and flushes every tag in the next cycle. An
allocation taken while the peer is not usable is failed as flushed. It stands for
an allocation in the cycle of the flush and for the later steps of a chain that
was open at the down. The peer becomes usable again once the flush has been
written, no failed allocation is in flight, no flushed tag is left and the egress
queue is empty.

The pipeline model leaves out chains (every read is one sub-request, so orphans,
chain aborts and a chain open at a peer link-down are covered by the completion
model only), the all-ones mode, poison,
lost completions, the originator link-down, the latency of the free-tag search
(a freed tag is ready in the cycle after commit) and the timeout wheel's stamps
(a sweep may pick any reserved, pending or expirable quarantined tag).

Results
-------

These figures were observed with ``make model THREADS=3`` on an 8-core machine
that was running other builds at the same time, at a load of 6 to 10 (two runs
each). The state counts do not depend on the machine or the thread count. On an
idle machine the runs are shorter, and on a 2-core machine you should expect them
to take about twice as long.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - model
     - states
     - rules fired
     - state size
     - time
   * - completion
     - 3,606,235
     - 19,082,742
     - 31 bytes
     - 33-62 s
   * - pipeline
     - 4,431,413
     - 27,688,400
     - 87 bytes
     - 79-118 s

Both models pass with the decisions below. During development the models found
five faults in the rules as first written, each listed under "Directed cases for
the tracker" (cases 1 to 5). Cases 6 and 7 reproduce the faults behind the fixes
for a timed-out queued sub-request and for orphans without quarantine. They were
confirmed by breaking the completion model on purpose, and the model fails on
each of them.

Decisions for the specification
-------------------------------

1. A sub-request is answered from its tag entry, so a failed tag stays allocated
   until the emitter has answered it. A tag failed by the peer link-down flush is
   freed without quarantine as soon as the emitter has answered it and its queued
   sub-request (if any) has been discarded. It is not returned to the free list
   before that.
2. When the originator's link goes down (Containment, step 4, seen from this
   tracker), pending tags become orphans. They are freed at their last byte or
   at an error-status completion, and quarantined if they time out. They are not
   freed at once, because the completer's link is still up and its completions
   will still arrive. Reserved tags are cancelled, complete tags are freed with
   their queued output, and failed tags are freed or quarantined by the usual rule
   without being answered.
3. The peer becomes usable again only after the flush has committed for every tag,
   every flushed tag has been freed, the rest of a chain open at the down has been
   allocated and failed, and order[B] has discarded every queued sub-request.
4. A tag that is cancelled while its sub-request is already leaving is treated as
   sent. The departure report sets it sent, and once the emitter has answered it,
   it is quarantined. A cancelled tag is freed only after its drop or departure
   report has been applied.
5. The departure report of a sub-request must reach the tracker's second port
   before any completion for it can arrive. Its latency must stay well below the
   shortest round trip on the egress link. A completion that overtook it would
   find the tag reserved and be dropped as unexpected.
6. The quarantine period must be longer than the longest time a completion can
   stay in flight after its request's timeout.
7. A completion that finds its tag complete is an Unexpected Completion, like one
   that finds it idle, reserved, failed or quarantined. A completion for a pending
   or orphaned tag that fails the Byte Count, Lower Address or length check is
   dropped and logged, and the entry is left unchanged, so it ends by timeout.
8. An error-status completion (UR or CA) fails its sub-request even after partial
   data. Data already received for that sub-request is discarded. In
   completer-abort mode the emitter sends the completer's status with the Byte
   Count remaining at the start of the sub-request. In all-ones mode the whole
   sub-request is returned as all ones. The tag is freed without quarantine once
   answered, because the completer has ended the request. A timed-out or flushed
   sub-request gets status CA.
9. An error-status completion for an orphan frees the orphan.
10. When a chain is aborted, its later reserved tags are cancelled and freed at
    their drop report, pending tags become orphans, complete tags are freed at
    once with their data discarded, and failed tags are freed or quarantined by
    the usual rule.
11. The timeout sweep fails reserved and pending tags, quarantines orphans and
    expires quarantined tags. It leaves complete and failed tags alone.
12. A read answered without tags gets, in completer-abort mode, one Cpl with
    status CA and its full Byte Count, and in all-ones mode all-ones data cut at
    every multiple of min(requester's MPS, 256 bytes).
13. The tracker pipeline is lookup, check and commit. The value written by commit
    is bypassed into lookup and into check. Within one cycle, completion lane 0,
    completion lane 1 and the second port are chained in that order in the check
    stage when they name the same tag, and commit writes the last value.
14. A tag enters the free list only on a committed change of state into idle,
    never on an operation that finds it already idle.
15. The head of order[B] and the emitter read the committed state table. The head
    is dropped with a drop report when its tag is failed or the peer is not
    usable, and sent with a departure report when its tag is reserved and the
    peer is usable.
16. The peer link-down flushes every tag at once, in the cycle after the down and
    after every other operation of that cycle. Every allocation is failed as
    flushed while the peer is down, and so is every later allocation of a read
    whose chain was open at the down, up to its last sub-request. An allocation
    of an aborted chain is cancelled instead.

Directed cases for the tracker
------------------------------

Each case gives the stimulus and the expected outcome at the ports of mkb_tag and
mkb_cplbuf.

1. Originator link-down with a read pending. A 256-byte read from A takes a tag,
   and its sub-request has left on B. Side A's link goes down. Side B then returns
   the completion, A's link comes up and A issues a new read. Expected: the tag
   becomes an orphan at the link-down, the completion frees it and its data is
   dropped without an error, and the new read gets that tag only afterwards. If
   the completion is withheld, the orphan times out and is quarantined.
2. Peer link-down with an answer blocked. A two-step read has its first
   sub-request complete and waiting behind a full completion queue toward A, and
   its second sub-request pending. B's link goes down, comes up and B sets Bus
   Master Enable. Expected: the second tag is not handed out again before the
   emitter has sent the first piece and the CA (or all-ones) answer for the
   second sub-request.
3. Two operations on one tag in consecutive cycles. (a) Two completions for one
   tag, each half of its sub-request, arrive one cycle apart. (b) A completion
   finishes a sub-request and the timeout sweep visits the same tag in the next
   cycle. (c) The sweep visits a reserved tag in two consecutive cycles.
   Expected: (a) the tag is complete after the second, (b) it stays complete and
   is not failed, (c) the second visit finds it failed and changes nothing. Each
   needs the bypass from commit into check.
4. Operation on an idle tag while it is allocated. A sweep request for an idle
   tag is taken on the second port, and the same tag is handed to a new read
   while that request is still in the pipeline. Expected: the tag stays
   reserved by the new read, appears in the free list once only and is not handed
   out again.
5. Fast re-arm after a peer link-down. A read has reserved its tag and is queued
   in order[B] when B's link goes down, and B's link comes up with Bus Master
   Enable set before the flush has finished. Expected: the bridge does not serve
   reads toward B until the flush has committed and order[B] is empty, the queued
   sub-request never leaves on B, and the read is answered with CA (or all ones).
6. Timeout of a queued sub-request. B withholds non-posted credits, a read's tag
   times out while its sub-request waits in order[B], and a new read arrives.
   Expected: the new read does not get that tag until the queued sub-request has
   been dropped at the head of order[B]. The variant in which the sub-request
   leaves in the cycle it is cancelled must end with the tag quarantined.
7. Orphan that times out. A two-step read's first tag times out in
   completer-abort mode, so the second becomes an orphan, which also times out.
   B then answers the second sub-request after a new read was issued. Expected:
   the orphan is quarantined, the new read gets a different tag, and the late
   completion is dropped as an Unexpected Completion.
