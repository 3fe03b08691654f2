Top-level verification
======================

The top-level testbench drives ``mkb_top`` from two cocotbext-pcie root
complexes, one per side, and checks everything that leaves the bridge against
one Python transaction-level model written from the interface specification.
It runs under Verilator with assertions and the bound checkers enabled, from
random initial state, on fixed seeds.

Running the tests
-----------------

``make test-top`` creates a virtual environment from ``dv/requirements.txt``
and runs the suite. To run it by hand from the repository root::

   python3 -m venv build/venv
   build/venv/bin/pip install -r dv/requirements.txt
   build/venv/bin/python dv/run_top.py --build build/top

The runner collects the cocotb tests of every ``dv/tests/test_*.py`` module
(``test_top``, ``test_reads``, ``test_read_cases``, ``test_posted_cases``,
``test_contain``, ``test_aer``, ``test_aer_gaps``, ``test_db``,
``test_leak``, ``test_piece_records``, ``test_reset_cases``,
``test_tracker_cases``, ``test_soak``, ``test_soak_cases``,
``test_hot_reset_reads``, ``test_down_commit``, ``test_old_link_errors``,
``test_walk_race``, ``test_status_bits``, ``test_tx_framing``,
``test_credit_init``, ``test_rx_fields``, ``test_egress_usable``,
``test_d3hot``, ``test_timeout_window``, ``test_abort_backpressure``,
``test_port_stress``, ``test_coverage_bins``, ``test_regress``,
``test_msix_requeue``, ``test_timeout_load``, ``test_peer_return``,
``test_error_paths``, ``test_reset_link_up``, ``test_rearm_flush``,
``test_rx_reset`` and ``test_reset_traffic``)
into one suite, and ``make test-top`` first runs the plain Python checks of
the read cutting functions (``dv/tests/test_readmodel_unit.py``). It builds
``mkb_top`` from ``rtl/mkb.f`` and ``rtl/sva.f`` with
``--assert --x-initial unique --x-assign unique``, runs every test in its own
simulator process with ``+verilator+rand+reset+2`` and prints one line per
test, named ``top/<name>`` (``top/link_down`` for ``test_link_down``).

Only the ports of ``mkb_top`` and the signals of the RAM models
(``mkb_ram_1r1w`` and ``mkb_ram_1rw``, whose error injection, write port and
storage the error tests use) are visible to the tests through VPI. The runner
writes them into ``public.vlt`` in the build folder and leaves out cocotb's
own ``--public-flat-rw``. That option makes every signal writable from VPI,
so Verilator evaluates most of the design again at every input change, and
with it the tests took 1.6 to 1.9 times the CPU time. The tests behave the
same either way: the same cycles, cover points, functional bins and
warnings. A test that reaches another signal must add its module and name
to ``PUBLIC_SIGNALS`` in ``dv/run_top.py``, or it fails when it looks the
signal up.

A test that still fails for a known reason is listed in
``dv/known_failures.txt``, one line per test with its name and the open item
that makes it fail::

   top/example  the open item that makes it fail

The list names each test with the fault that makes it fail, whether the
fault lies in the design or in the testbench. On this tree it is empty.

``make test-top`` leaves out the tests listed in ``dv/regress_only.txt``,
so that CI stays within its time on a 2-core machine, and prints each one
with its reason. ``make regress`` runs the unit testbenches and every
top-level test, those included. CI runs ``make lint``, ``make test``,
``make coverage-report``, ``make elab``, ``make prove-ci`` and
``make mutants`` (see `Continuous integration`_).

A listed test that fails is reported as a known failure and does not fail the
run. A listed test that passes is reported as an unexpected pass, so that you
can take it off the list. Every test stays in the suite either way. The run
ends with two lines::

   89 passed, 0 failed
   0 known failures, 0 unexpected passes

The second number of the first line counts only failures that are not listed.
The runner exits non-zero when that number is not zero, when a test could not
run (a simulator that stopped without results), when the build fails or when
a file list is missing, whether or not the test is listed.

.. list-table:: Runner options
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Effect
   * - ``TEST ...``
     - Run only the named tests, given as ``test_x`` or ``top/x``
   * - ``--seed N``
     - Seed for Verilator's random initial state and for the stimulus (default 1)
   * - ``--jobs N``
     - Tests run at once (default: the number of cores)
   * - ``--build DIR``
     - Build folder (default ``build/verif/top``)
   * - ``--known-failures F``
     - Known-failure list (default ``dv/known_failures.txt``)
   * - ``--file-list F``
     - Use other Verilator file lists, given once per list
   * - ``--keep-going``
     - Log every mismatch of a test instead of stopping at the first. The test still fails
   * - ``--coverage``
     - Build with line and branch coverage, with the C++ compiled at ``-O1``.
       Each test also writes ``coverage.dat``, and a passing test without it
       counts as failed. ``make test`` sets it unless ``COVERAGE=0`` is given
   * - ``--list``
     - Print the tests that the run would take, one per line, and stop

Each test writes ``sim.log`` and ``results.xml`` into ``run/<test>`` below the
build folder. In a two-core run of `Continuous integration`_ with 136 tests in CI, the
counting build took 409 s and the tests 2,018 s of CPU time.

Python packages
---------------

cocotbext-pcie 0.2.16 declares ``cocotb>=1.6.0``. It imports and runs under
cocotb 2.1.0 with Verilator 5.052 (one deprecation warning from its memory
region code), so cocotb 2.1.0 is used. ``dv/requirements.txt`` pins every
package the testbench imports and their dependencies.

Testbench
---------

Shim
~~~~

Each side has a shim between its root complex model and the DUT ports
(``dv/tb/shim.py``, ``dv/tb/stream.py``).

- A ``SimPort`` subclass is connected to the root complex's root port, so the
  root complex's enumeration, configuration and memory APIs, its data link
  layer and its flow control work unchanged. TLPs it receives are queued for the
  DUT, and completions from the DUT are delivered back to it.
- The receive driver packs queued TLPs into beats, two starts per beat where
  they fit, each TLP starting at a half boundary. It sends a TLP only within
  the credits that the DUT advertised, can insert idle cycles, can space the
  beats of a TLP a fixed number of cycles apart and can hold a TLP's last
  beat for a number of cycles (cut-through tests).
- The transmit collector rebuilds TLPs from beats, checks the start and end
  framing and the Length against the DW count, and meters the ``s_fc_x_*``
  limits. Each type can be granted freely (returned as soon as the TLP is
  seen), starved (returns held until released) or infinite. A TLP sent beyond
  its limit fails the test. A nullified TLP consumes and returns nothing.
- While a side's link is down the shim samples ``m_rxfc_x_init_*`` and raises
  ``link_up_x`` only once ``m_rxfc_x_init_valid`` is high. ``Side.link_up()``
  takes the first cycle in which it sees ``init_valid`` high. Right after a
  link-down it still holds the old link's values, because ``init_valid`` is
  high in the first cycle of down, so a test that raises the link again at
  once must first wait for ``init_valid`` to fall.
  ``Side.link_up_after()`` skips that cycle, samples a given number of cycles
  after ``init_valid`` rises and raises ``link_up_x`` a given number of
  cycles later. The shim then advertises the sampled values to the root
  complex and forwards every ``m_rxfc_x_*_ret`` return. A return that would
  let the partner hold more than the type's maximum (63 PH, 992 PD, 32 NPH,
  64 NPD) fails the test, and so does a TLP from the root complex that
  exceeds what the DUT has advertised and returned. The maximum is used rather than the advertisement,
  because after a link-down the advertisement can be smaller and the held
  credits are returned later.
- ``Side.watch_advertisement()`` records a fault whenever
  ``m_rxfc_x_init_*`` changes or ``m_rxfc_x_init_valid`` falls while
  ``link_up_x`` is low, from the first cycle in which ``init_valid`` is
  high after the first cycle of down. A ``hot_reset_x`` pulse starts a new
  down. The test checks at its end that no fault was recorded.
- A link-down drops ``link_up_x`` and abandons the TLP in mid-reception, the
  unsent stimulus and the root complex model. A hot reset drives a one-cycle
  ``hot_reset_x`` pulse and drops ``link_up_x`` in the next cycle, as the data
  link layer does after a hot reset. The beats of the last cycle before the
  side is down (the cycle in which the link-down is requested, or the pulse
  cycle of a hot reset) were driven on a live link, so the shim samples them
  as usual, and only then abandons the stimulus and tells the model. Beats
  sent on the transmit stream of a down side are counted and ignored, and
  so is a beat in any cycle in which ``link_up_x`` is driven low, also when
  the bench raises the link again for the next cycle. At the next link up a
  new root complex model is connected, and a hook can queue APB accesses
  that start in the cycle ``link_up_x`` rises.
- Raw TLPs (malformed, nullified, messages, arbitrary requester IDs and
  formats) can be injected past the root complex. Their credits are charged
  in the shim and kept out of the root complex's own accounting.
- The APB driver issues APB4 transfers on either management port.
- ``Side.egress_filter`` hands a TLP that leaves the bridge on that side to
  the test instead of the root complex (the scoreboard still sees it), so a
  test can answer sub-requests itself. ``dv/tb/peer.py`` holds such a
  scripted peer, which answers with chosen splits, statuses (UR, CA, CRS,
  reserved), poison, stray or dropped completions.
- ``Side.cpl_delay`` delays each completion from the root complex by a random
  number of cycles, so completions of different tags arrive out of order,
  and ``Side.cpl_split_rcb`` cuts them at every 64- or 128-byte boundary,
  because the root complex model cuts only at its MPS. The shim also sets
  Lower Address bits [1:0] to 00 for a zero-length read, which the root
  complex model answers with 11.
- The receive driver lets posted TLPs and completions pass requests that
  wait for non-posted credits, as a PCIe transmitter may.
- ``TxCollector.pattern`` takes a ``ReadyPattern`` (``dv/tb/stream.py``)
  that drives transmit ready every other cycle, one cycle in three, as a
  single-cycle pulse after a stall of 20 to 120 cycles, in bursts of 2 to 9
  or at random.
- ``Side.watch_ports()``, or ``MKB_PORT_MONITOR=1`` in the environment for
  every test, turns on two checkers. ``TxHandshake`` fails a test when a
  transmit beat offered without ready changes its valid or any bit of a TLP
  before it is taken, when a beat is offered in the cycle after one with
  ``link_up_x`` low or ``hot_reset_x`` high, or when valid drops inside a
  TLP other than a posted write whose payload is still arriving (64 cycles
  of grace after the ingress end or a link-down, a testbench choice).
  ``CreditWatch`` fails a test when the receive credit returns of a type
  over one link exceed what the partner spent on it plus the room between
  the advertisement and the type's maximum. Returns while ``link_up_x`` is
  low are counted and not forwarded.

One cycle loop drives all inputs at the falling edge and samples all outputs in
the read-only phase before the rising edge. Every test has a cycle watchdog
that fails it.

Reference model and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tb/model.py`` sees every TLP when its last beat is accepted, every APB
access when it completes, and every link event. It holds both functions'
configuration spaces, BAR0 registers, windows, translation bases, allow lists,
lookup table, the APB register file, the 16 counters per side and the first
and last error logs. For each TLP it predicts the outcome (forward, local,
UR, CA, dropped, malformed, nullified, message) and the exact egress TLPs:
translated address, 3-DW or 4-DW format, requester ID, attributes, splitting
at the egress MPS on MPS-aligned boundaries with the byte-enable rules, and
the local completions with Byte Count and Lower Address. Every local
completion, UR and CA included, carries the Byte Count and Lower Address
that PCIe gives its request. A memory read, locked or not, gets those of its
Length and byte enables, an AtomicOp gets its operand size (half its payload
for CAS) with Lower Address 0, and every other request gets Byte Count 4
with Lower Address 0.

``dv/tb/scoreboard.py`` compares every egress TLP with the prediction.
Forwarded writes must leave in ingress order on each egress side, as the
specification requires, and must match DW for DW. Completions are matched by
requester ID and tag, so their order is free. A nullified egress write is
accepted only where the specification allows one (a write that cuts through
and whose ingress end is nullified or malformed, or a write with an
uncorrectable error after its header left). Every APB read is compared with
the model, so counters and logs are checked whenever a test reads them. At
the end of each test the bench waits for quiescence, reads all counters and
logs, and checks that the partner of each side again holds the maximum of
every receive credit type.

Reads are modelled in ``dv/tb/reads.py`` with the cutting functions of
``dv/tb/readmodel.py``: sub-requests through every window with their
address, format, requester ID, attributes, Length and byte enables, the
tracker's acceptance rules with ``CPL_UNEXP`` and the error log, UR, CA and
CRS from the peer in both completion modes, orphans, poisoned completions,
and the completion pieces toward the requester (cut, Byte Count, Lower
Address, EP, attributes, completer ID, and data on the enabled bytes). The
tag values the bridge chooses are free, so sub-requests are matched by header
with the tag masked, and tags are checked to be unique while outstanding.
Sub-requests leave in address order within a read and never pass earlier
posted writes, and completions with Relaxed Ordering clear never pass earlier
writes either. The model does not check the fence of ID-based Ordering
completions, and it matches two outstanding sub-requests with identical
headers first come first served. A cancelled sub-request stays in the
scoreboard's request queue, because it may still leave if it was cancelled
while leaving. The egress queue is FIFO, so once a later sub-request has
left, the scoreboard drops every cancelled one queued ahead of it. Without
that, a cancelled sub-request of an aborted read took the departure of a new
read's sub-request with the same header, and the new read's completions were
predicted as unexpected.

A completion that finishes its sub-request from 64 cycles before the read's
programmed timeout onward may meet the timeout sweep, so the model lets the
answer on the requester's side decide whether it won. A completion that
entered more than 64 cycles before the earliest cycle at which the read can
fail (``failure_cycles`` in ``dv/tb/readmodel.py``, counted from the read's
arrival) has won in any case. When another sub-request of its read times
out in completer-abort mode, the abort frees its complete tag at once and
no ``CPL_UNEXP`` is counted.

The model keeps a window of cycles for each logged error. The first log may
hold any entry that no other entry was certainly logged before, and the last
log any entry that no other entry was certainly logged after, so errors of
one cycle are accepted in either order. A posted write dropped for UR or CA
is logged when ``mkb_split`` takes it from the posted buffer, which can be
before the writes ahead of it have left. Its window runs from its arrival
until 64 cycles after the last write that was queued ahead of it has left on
the other side. A log register read that matches one of the possible entries
narrows the later reads of that log to the entries that match it.

When a side goes down, the model resets that side's function (keeping the
allow lists, the lookup table and the sticky AER status), discards the
writes predicted toward it and counts each as ``PEER_DROP`` on the other
side, and expects the abandoned partial TLP nullified on the other side if it
could have cut through. The specification does not say whether a queued
write discarded at a link-down is logged, so the model leaves that side's log
unpredicted until the log is cleared over APB. Nor does it say how a queued
write is counted that has started to leave on the side that goes down, or
starts in the cycles before the transmit path sees the side down. At each
link-down the model lets ``PEER_DROP`` of the other side read up to two less
(at most the number of writes discarded) and ``TX_NULLIFIED`` up to two more
than predicted, and adopts the value it reads within that range. A read
answered without tags in all-ones mode has no sub-requests, so the model cuts
it only at every multiple of min(requester MPS, 256 bytes). A read that is
flushed before any of its sub-requests left may have had no tags yet, so the
scoreboard accepts its all-ones pieces either as predicted or joined into
pieces that end on the predicted boundaries at the requester's MPS. The same
holds for a read that times out in all-ones mode before any of its
sub-requests left, because it may have timed out while it still waited for
tags, and is then answered at once and cut only at the requester's MPS. The
model fails the tags of a timed-out read one by one, as the sweep visits
them, so an all-ones piece of such a read can reach past the sub-requests
that the model has failed so far. The scoreboard then fails the
sub-requests that the piece covers and joins their pieces. The model keeps the AER
Uncorrectable and Correctable Error Status bits of each event, but not the
header log, the First Error Pointer or the error bits of Device Status, which
the scoreboard masks in configuration reads of Device Control.

The cycle in which the containment of a side ends after a down is internal,
and the specification only bounds it, because every flushed read must be
completed within 2,048 cycles. After a down, and after ``rst_n``, the model
therefore holds a side whose host has set Bus Master Enable, and which is
otherwise usable, as possibly still contained until a port shows the side
usable or 2,048 cycles have passed since the down. In that time:

- A write toward the side may be dropped or forwarded, so it may count once
  in ``PEER_DROP`` and may be logged. The first of these writes that
  arrives on the side shows that the ones queued ahead of it were dropped
  and that the ones behind it are forwarded. A write still open at the next
  down of the side counts as dropped.
- A read toward the side is predicted answered without tags in the
  direction's completion mode, and is forwarded instead when its
  sub-requests appear, as for a read that waits in the read queue while its
  peer becomes usable.
- The peer usable bit of ``BRIDGE_STATUS`` in the other function, and the
  pending bit of that function's peer-link vector, may read either way.

A forwarded write, a read sub-request or an MSI-X write that leaves on the
side, the peer-link vector that arrives at the other host, and a
``BRIDGE_STATUS`` or PBA read that shows the open bit set each end that
time. The raw hosts of ``dv/tb/rawhost.py`` poll ``BRIDGE_STATUS`` over APB
and check every read against the model, so their first read that shows the
side usable ends it.

When a function stops being usable without a down (Bus Master Enable
cleared, or D3hot), an MSI-X write already in the posted queue toward its
host is discarded and its vector raised again, which sets its pending bit,
while a write that has not been queued yet waits. The ports do not show
whether a write had been queued, so the model leaves the pending bit of
every MSI-X write that it still expects open. A PBA read that shows the bit
set tells that the write was discarded, and the model then holds the vector
pending and expects its write once the function is usable again. The
arrival of the write, or the function becoming able to send the vector,
closes the bit.

The plain Python checks of ``dv/tests/test_readmodel_unit.py`` build the
Byte Count rule, a timed-out read answered without tags, the open end of a
containment and a discarded MSI-X write against the model and scoreboard
alone.

``UsableMonitor`` (``dv/tb/contain.py``) fails the test on a request that
starts on a transmit port while the model holds that side not usable. It
covers forwarded reads and writes, MSI-X writes and every other TLP except
completions and messages. It reads the ports directly, because the shim
ignores the beats of a side that it counts as down. A side is judged from
its first cycle of down, and from 64 cycles after a Command or PowerState
write that makes it not usable, because a request that passed the gate
before the write took effect may still leave.

A read of a side that goes down may already have failed by timeout, its
answer then being discarded with the side, and the bridge counts it in
``CPL_TIMEOUT``. No port shows whether it did, so for every open read of the
down side whose stamp can have run out (``failure_cycles``), the model lets
``CPL_TIMEOUT`` on the other side read one more.

The Status register is predicted whole. Every poisoned TLP that the model
counts in ``RX_POISONED`` sets Detected Parity Error of the function of its
side. A poisoned completion dropped as unexpected and a poisoned malformed
TLP leave the bit open, because the specification does not say whether they
count as received, and the next Status read settles it. With the reset masks
and severities the model predicts every ERR_FATAL and ERR_NONFATAL that the
Device Control enables, Unsupported Request Reporting Enable and SERR#
Enable send, and the scoreboard matches each one on the egress side. These
messages do not hold up quiescence, because several tests take the messages
off the stream before the scoreboard. Signaled System Error is set by a
message that leaves while the SERR# Enable values under which it may have
been handed to the transmit path were all 1. A message is handed over
within a few cycles of its error when the transmit path of its side is
free, and otherwise when the message ahead of it enters the posted queue.
The model therefore takes SERR# Enable at the error, and also the value
before any change in the 32 cycles before it and every value in the 32
cycles after it, unless an earlier message of the function certainly still
waits for room in the posted queue. While an earlier message, or a later
one of higher priority, has not left on the link, the model also takes
SERR# Enable in every cycle that lies within 32 cycles of one in which the
posted queue toward the side may take a message, and goes on for 32 cycles
after that message has left. The posted queue is taken as certainly full
when no posted credit is left and at least 16 writes toward the side that
were taken 64 or more cycles earlier still wait (the queue holds 8). When
the values differ, or the bit was cleared while the message waited, the bit
stays open until a Status read shows it. A change of SERR# Enable within 32
cycles of the error, or while an earlier message may still enter the
posted queue, therefore leaves the bit open, and the model checks it only
where SERR# Enable stays put in those windows. A waiting message that may
have been handed over under SERR# Enable also leaves the bit open for a
read. A message that leaves while the posted queue toward its side has been
certainly full since its error is a failure.

The model keeps one LO shadow per writer of each function (APB A, APB B and
the function's own host), each tagged with its register, as the
specification's LO shadow rule requires. It applies accesses in the order it
sees them complete, which need not be the order of the register arbiter. When
several writers hit one register at once, ``test_same_register`` therefore
reads the result, accepts it only if it is exactly one writer's value, and then
replays that writer's access in the model.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``test_init_advertisement``
     - After reset, ``init_valid`` rises on both sides within 160 cycles,
       the advertisement is 63 PH, 992 PD, 32 NPH, 64 NPD and infinite
       completion credits, it is held stable, and no credit is returned
       while idle
   * - ``test_enumeration``
     - Both root complexes enumerate both functions. Every configuration DW
       of the header, PM, MSI-X, PCI Express and AER structures, BAR sizing
       with all ones and restore, the capability walk, and the writable fields
       of Cache Line Size, Interrupt Line, Device Control, Device Control 2 and
       PMCSR (D1 ignored)
   * - ``test_register_programming``
     - Window control, translation bases (HI write takes effect), allow
       lists and lookup-table entries written and read through BAR0 and
       through the APB views of both functions, APB identifiers, the
       completion timeout clamp, ``CPL_MODE``, and ``pslverr`` on unmapped
       APB addresses
   * - ``test_tables_while_down``
     - Allow lists and lookup table written over APB before either link is
       up survive link up and read back through BAR0
   * - ``test_scratchpads``
     - Own and peer scratchpads through BAR0 and APB
   * - ``test_posted_random``
     - 150 writes each way at once, then 150 more with transmit backpressure
       and ingress gaps. Random sizes 1 to 512 bytes and alignments, four
       requester IDs, TC and attributes, 3-DW and 4-DW on ingress and
       egress, A at MPS 512 and B at MPS 128, so A2B writes split
   * - ``test_posted_via_root_complex``
     - Writes sent by the root complex models, metered by their own flow
       control against the DUT's advertisement and returns
   * - ``test_posted_outcomes``
     - Allow-list hit and miss (CA), window miss, disabled window and invalid
       lookup-table entry (UR), Memory Space Enable clear (UR), peer Bus
       Master Enable clear (``PEER_DROP``), a 3-DW BAR0 write
       (``BAR0_DROP``), an aligned QW BAR0 read, a misaligned one (CA), reads
       through both windows (forwarded and answered by B's root complex) and
       a read that misses (UR). Counters and
       logs after each
   * - ``test_good_then_unsupported``
     - One beat carries a good write in half 0 and a posted write with AT 01
       in half 1. The write is forwarded and the other is counted and logged
       as UR
   * - ``test_messages``
     - PME_Turn_Off answered by PME_TO_Ack, Set_Slot_Power_Limit captured in
       Device Capabilities, Vendor_Defined Type 1 counted as ``MSG_DROPPED``
       and not logged, Vendor_Defined Type 0 counted and logged as UR
   * - ``test_ingress_nullify``
     - A 128-byte write that cuts through and a 512-byte write that splits,
       both with their last beat held 40 cycles and then nullified. Only the
       first may appear on egress, and only nullified. Good writes follow
   * - ``test_malformed``
     - Writes with a payload above the MPS, a 4 KiB crossing, Last BE 0000
       with Length above 1, and two DWs fewer than their Length. Reads with
       a configuration Length of 2, a Last BE with Length 1, and two DWs too
       many. All are dropped and logged, and their posted and non-posted
       credits must return within 64 cycles of the last end
   * - ``test_error_log``
     - A Vendor_Defined Type 1 message, a nullified write and a poisoned
       write are counted and not logged. A malformed write, a window miss,
       an allow-list miss, a 3-DW BAR0 write and a write to a peer without
       Bus Master Enable are logged, the first one staying first and the last
       moving. Clearing ``ERR_FIRST`` empties both logs, and the next UR is
       logged as the first
   * - ``test_ecc_errors``
     - Single-bit errors in every ring word while a write waits for credits
       (corrected, counted, data intact) and double-bit errors before the
       header left (EP set, counted)
   * - ``test_ecc_late_error``
     - Side B grants 1 PH and 32 PD of headroom. A 512-byte write toward B
       is fully received while B grants no posted header credit, so it
       waits in the ring as one TLP. Two bits are flipped in the latest of
       its payload DWs that is stored in the ring, and then one header
       credit is granted. The egress TLP must end nullified with its header
       unpoisoned, ``ECC_UNCOR`` and ``TX_NULLIFIED`` count once on A, no
       good copy may arrive and A's credits return. Twelve writes must then
       pass toward B, which they can only do if the egress charge of the
       nullified TLP was taken back
   * - ``test_ecc_cut_through_error``
     - A 512-byte write toward A leaves as one TLP with its last beat held
       60 cycles. Its second ring line gets a double-bit error as it is
       written. If that line is read from the ring after the header left,
       the egress TLP must be nullified and ``TX_NULLIFIED`` counted on B,
       otherwise it must be poisoned. ``ECC_UNCOR`` counts once on B, no good
       copy may arrive and B's credits return
   * - ``test_header_parity``
     - Twelve writes wait toward B, then two writes have one bit of header
       DW0 flipped as their descriptors are written into the slot RAM. Each
       must be discarded, never forwarded, counted in ``HDR_PARITY`` on A,
       and its credits must return. The corrupted descriptors must have been
       read after they were written (review finding R17)
   * - ``test_nullify_credit_leak``
     - Side B grants only 4 PH. Twenty-four writes cut through toward B and
       are each nullified after the header left, and the shim returns no
       credit for them. More than four must appear nullified and forty good
       writes must still pass (review finding R14)
   * - ``test_credit_starvation``
     - PH and PD starved in turn on side B with writes queued, then
       released. CPLH starved on side A with twelve BAR0 reads pending while
       thirty writes flow toward A. The writes pass and exactly four
       completions wait
   * - ``test_link_down``
     - Writes queue both ways while both transmit sides hold posted credits,
       a write from B is half received, and B's link goes down. The queued
       writes toward B are discarded and counted in ``PEER_DROP``, later ones
       are dropped and logged, B's function is back at reset values with its
       sticky AER bit kept, and B's next advertisement equals
       clamp(64 - held slots - 1, 1, 63) PH and clamp(1024 - held units - 32,
       32, 992) PD. The writes from B are then delivered to A. After B's host
       enumerates the function again, a write from A is dropped until Bus
       Master Enable is set, and the bench measures from that configuration
       write to the first forwarded write (target 256 cycles)
   * - ``test_hot_reset``
     - The same sequence for side A with a hot reset, with B's transmit side
       free, so the half-received write from A cuts through toward B and
       must be nullified there. The advertisement must be whole
   * - ``test_second_link_down``
     - Sixty writes wait toward B, leaving 4 slots and 33 units free in
       A's posted buffer. A goes down and comes back advertising 3 PH and
       32 PD, its host enumerates it again and spends the three header
       credits on BAR0 writes, which wait behind the held writes. A then
       goes down again with 30 units free, and B drains one write at a
       time. ``m_rxfc_a_init_valid`` must stay low until both the free
       slots and units reach the minimum (after the second drained write).
       It must then rise with clamp(free - reserve, minimum, maximum) of
       that moment (2 PH, 32 PD) and keep these values through three more
       drained writes. From the second cycle of down on, a valid
       advertisement must lie between the minimum and the free space, and
       the advertisement watcher must record nothing. 64 cycles after
       ``link_up_a`` rises the partner must hold min(free - reserve,
       maximum) (5 PH, 63 PD), and 63 PH and 992 PD at quiescence
   * - ``test_first_cycle_after_down``
     - Link-down and hot reset of each side in turn. In the cycle
       ``link_up_x`` rises, four configuration reads enter on that side, a
       write enters on the other side, and both APB ports start a read. All
       must be accepted in that cycle and answered with reset values
   * - ``test_reset_mid_traffic``
     - ``rst_n`` asserted with writes in flight both ways. Receive ready, APB
       ready and transmit valid stay low during reset. In the first cycle
       after it both receive streams are ready and APB accesses on both ports
       start and see reset values, ``init_valid`` rises within 160 cycles and
       the advertisement is whole again
   * - ``test_latency``
     - 64-byte writes on empty queues, first ingress beat to first egress
       beat, both directions. Target 16 cycles or fewer
   * - ``test_throughput``
     - 240 writes of 256 bytes each way at once, credits granted freely, MPS
       256. Target 32 GB/s or more each way at 400 MHz
   * - ``test_same_register``
     - APB A, APB B and side A's host write different values to ALLOW2[3] of
       function A in one round, to ``WIN_CTRL`` in the next, and to
       ``XLAT2_LO`` then ``XLAT2_HI`` from each writer in the last. The host's
       BAR0 write is swept from 4 cycles before to 24 cycles after both APB
       writes start. The register must end with the value of exactly one
       writer, and ``XLAT2`` with one writer's LO and HI together. Both APB
       ports must read it back in the same cycle with equal values, the host
       must read the same, and a write through BAR2 after each ``XLAT2``
       round must use the whole new base

Read tests
~~~~~~~~~~

``test_reads`` drives the root complexes and random traffic against the
model. ``test_read_cases`` answers sub-requests with the scripted peer and
checks every sub-request and piece against ``readmodel`` on top of the
scoreboard.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_read_random``
     - Reads and writes from several requester IDs on both sides at once
       through all three windows, reads of 1 byte to 4 KiB at random
       alignment and byte enables, completions delayed and split at 64 bytes,
       in three phases of requester MPS and egress MRRS, also read end to end
       by the root complexes
   * - ``test_read_credit_weather``
     - PH, NPH and CPLH starved and released on random sides under mixed
       traffic
   * - ``test_read_starvation``
     - Writes pass reads held by NPH and completions held by CPLH
   * - ``test_read_errors``
     - UR, CA, CRS, poisoned and stray completions in both completion modes
   * - ``test_read_latency``
     - 64-byte read, first ingress beat to the first beat of its sub-request
   * - ``test_read_throughput``
     - 512-byte reads with 128 outstanding and a peer that answers after
       800 cycles (2 us)
   * - ``test_write_throughput_with_reads``
     - 240 writes of 256 bytes each way at once, credits granted freely, with
       a 64-byte read from each side after every eighth write. Target 32 GB/s
       or more each way for the writes
   * - ``test_read_byte_enables`` (R1)
     - A flush read, a one-DW read with First BE 0110 and a 3-DW read with
       partial byte enables get Byte Count 1, Byte Count 2 with Lower Address
       bits 01, and Byte Count 8
   * - ``test_read_split`` (R11), ``test_read_b2a``
     - 512-byte reads at offsets 0h, 80h and 40h take two, two and three
       sub-requests, in both directions
   * - ``test_read_rcb`` (R18), ``test_read_mps128``, ``test_read_mrrs128``
     - RCB 128 with MPS 256 on a 512-byte read at 40h, requester MPS 128
       against 256-byte and 4 KiB reads, egress MRRS 128
   * - ``test_completion_columns`` (R13)
     - 256 back-to-back 64-byte reads. Granule g of slot s is written in
       column (g + s) mod 4, found through the RAM models, and read data
       reaches A at more than 12.8 GB/s
   * - ``test_two_completions_per_beat`` (R12)
     - 64 beats on B each carry two completions, and B's receive stream does
       not stall
   * - ``test_completion_ecc``, ``test_completion_ecc_while_leaving`` (R8),
       ``test_completion_ecc_corrected``
     - A double-bit error in a stored completion, also while the first piece
       of the read is leaving, poisons the piece without nullify, keeps the
       byte counts whole and counts ``ECC_UNCOR`` on B, where the completion
       entered. A single-bit error is corrected and counted in ``ECC_COR``
   * - ``test_unexpected_*`` (eight tests)
     - A completion with no entry, a wrong requester ID, a wrong completer ID
       on a second completion, a wrong Byte Count, a wrong Lower Address, too
       many bytes, a non-final end off a 64-byte boundary, and a duplicate
       after the last byte. Each is dropped, counted in ``CPL_UNEXP`` on B and
       logged with its header, and the read then completes
   * - ``test_peer_status_abort_mode``, ``test_peer_status_all_ones``
     - UR and CA from the peer, CA after later steps completed, in the middle
       of a four-step read and after partial data, and a reserved status
       handled as CA. Orphans are not counted as unexpected and every tag is
       free afterwards
   * - ``test_poisoned_completion``
     - EP is set on exactly the pieces that overlap poisoned data, and
       ``RX_POISONED`` counts the poisoned completions on B
   * - ``test_read_nph_starved``, ``test_read_cplh_starved``
     - Posted writes pass a read whose NPH credits are starved on B and
       completions whose CPLH credits are starved on A
   * - ``test_read_via_root_complex``
     - A's root complex reads B's root complex memory with delayed
       completions split at 64 bytes, including a flush read and a 4 KiB read

Receiver overflow tests
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_overflow_after_nullify`` (R20)
     - B withholds posted credits so the oldest write waits. A sends
       nullified writes of 512 and 8 bytes ending in one beat and of other
       sizes, mixed with good writes, and then good writes up to exactly its
       data credits, and in a second phase up to its header credits. Every
       good write arrives once and in order, ``RX_OVERFLOW`` stays 0 and the
       partner holds 63 PH and 992 PD again after each phase
   * - ``test_overflow_beyond_credits``
     - One write beyond the header credits and one beyond the data credits
       are dropped and counted in ``RX_OVERFLOW``. The type that was not
       overrun returns at once, the overrun one as space frees, and the writes
       before and after arrive

ECC errors are injected through the ring RAM model of ``u_pbuf_a2b`` and
``u_pbuf_b2a`` (``u_ring.u_ram``, 128 lines of 1,152 bits), and header bits
are flipped in the slot descriptor RAM (``u_slots.u_desc``, 64 words of 256
bits), both found by handle discovery at run time. The bench finds the
header in a descriptor by looking for the TLP's DW0 in the written word. The bench deposits ``inj_addr``, ``inj_mask`` and
``inj_valid``, and the model flips the stored word at the next clock edge and
clears ``inj_valid`` itself. For an error in a line that is not written yet,
the bench watches the ring's write port and requests the injection in the
cycle that writes the line, so the model stores ``wdata ^ inj_mask``. If the
stored word afterwards is not the corrupted one, the bench flips it directly
through ``mem`` and logs a warning. Two bits among the first 64 of a line are
flipped, so that a double error lands in one code word for any placement of
the check bits. For a write that already waits in the ring, the bench finds
its payload DWs in the traced ring writes and flips two bits of one stored
DW. Note that the tail of a TLP that does not fill a line is not in the
RAM while the write waits, so the latest stored payload DW is used. The
bench cannot see when the decoder flags an error. In ``test_ecc_late_error``
the corrupted line is read from the RAM three cycles before the header beat
leaves, and the outcome is checked through the unpoisoned header and the
nullify, not through the read order.

Receive credit and field tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``test_credit_init`` side B holds its transmit ready low while A sends
writes of 512 bytes toward it until the partner's credits stop them. A then
goes down, and B takes beats again 2 cycles later (500 cycles after a second
down), so that old writes drain while the partner initializes. The partner
raises ``link_up_a`` 400 cycles after ``init_valid`` rises. In every case the
advertisement watcher must record nothing and the partner must hold 63 PH
and 992 PD at quiescence.

The credit tests of ``test_peer_return`` fill A's buffers in the same way,
with eight 512-byte reads and 80 writes of 16 to 512 bytes toward B, until
the partner's credits stop them, and a completer on B answers the reads.
Both port checkers run on A. The partner samples the advertisement 0 to 160
cycles after ``init_valid`` rises, the first and the last of these cycles
included, and raises ``link_up_a`` 160 cycles after the rise. After every
trial the partner must hold the whole advertisement at quiescence and the
occupancy registers must read 0, and at the end the advertisement watcher
must have recorded nothing.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_credit_init_first_cycle``, ``test_credit_init_later_cycle``,
       ``test_credit_init_last_cycle``
     - One down of A. The partner samples in the first cycle ``init_valid``
       is high, 3 to 40 cycles after it rises, or in the last cycle before
       ``link_up_a``
   * - ``test_credit_init_second_down_first_cycle``,
       ``test_credit_init_second_down_later_cycle``
     - A first goes down and up with its buffer still full, and its host
       spends the partner's credits on scratchpad writes that wait behind
       the held writes. The second down finds the free space below the
       minimum. The partner samples in the first cycle ``init_valid`` is
       high or 3 to 40 cycles after it rises
   * - ``test_reset_link_up_credits``, ``test_reset_link_up_one_down``
     - ``rst_n`` is held low for 1 to 5 cycles while ``link_up_a`` and
       ``link_up_b`` stay high, or while one of them stays high and the other
       link goes down with ``rst_n`` and initializes flow control as usual.
       A configuration read is offered in the first cycle after ``rst_n``
       on every side whose link stayed up and must be answered with reset
       values. The testbench adds every credit return to what the partner
       already holds and fails if the partner would hold more than 63 PH,
       992 PD, 32 NPH or 64 NPD. It watches until 600 cycles after
       ``m_rxfc_x_init_valid`` rises, and at quiescence the partner must
       hold exactly those values. After the functions are enumerated again,
       each partner spends exactly 63 PH and 992 PD through the windows
       while posted transmit credits are withheld on both sides. Every write
       must be taken with no posted return and no ``RX_OVERFLOW``, and
       forwarded once the credits are released. Specification: Receive
       credits, Resets
   * - ``test_reset_link_up_early_writes``
     - As above, and 63 posted writes of up to 128 bytes that hit no BAR are
       offered from the first cycle after ``rst_n`` on a side whose link
       stayed up, while the posted buffer is still being cleared. Each must
       wait or be taken and end as UR, with no ``RX_OVERFLOW``
   * - ``test_rx_reset_at_results``
     - A sends a good write, a nullified write and a write beyond Max
       Payload Size, and B a read whose Length disagrees with its size and a
       completion for no request. ``rst_n`` is asserted 1 to 7 cycles after
       the last of them is taken, one round per offset, so it falls while
       the receive units still report their ends, drops, logs, events and
       completions. After every round the advertisement must be whole and
       every counter and both error logs must read as the model predicts
       after reset. Traffic must then flow both ways. Specification: Resets
   * - ``test_reset_write_mid_packet``, ``test_reset_reads_in_flight``,
       ``test_reset_error_edge``, ``test_reset_error_sweep``,
       ``test_reset_doorbell_in_flight``, ``test_reset_doorbell_sweep``
     - ``rst_n`` is held low for 2 or 6 cycles while writes are mid-packet on
       both sides, while completions enter, wait and leave, in the cycle
       before or of the end of a malformed, unsupported or poisoned TLP and
       in the cycle its answer would leave, and at every cycle from a
       doorbell write to its MSI-X write. After reset every counter, status,
       AER and log register must read its reset value over APB, the
       advertisement must be whole within 160 cycles, and fresh traffic must
       be forwarded as the model predicts. No beat may be taken on a
       transmit stream after the first reset cycle. Specification: Resets
   * - ``test_reset_one_cycle_writes``, ``test_reset_one_cycle_reads``,
       ``test_reset_one_cycle_errors``, ``test_reset_one_cycle_doorbell``
     - The same cases with ``rst_n`` low for exactly one cycle, with the
       links down and kept up. They found the verdict accept register of
       ``mkb_tag`` left set by a one-cycle reset. Specification: Resets
   * - ``test_reset_transmit_idle``
     - ``rst_n`` falls in the cycle a forwarded write, a completion or an
       MSI-X write would leave, with the data link layer ready. No beat may
       be offered while ``rst_n`` is low. It found the beat that ``mkb_tx``
       still offered in the first cycle with ``rst_n`` low. Specification:
       Resets
   * - ``test_reset_idle_backpressure``, ``test_reset_idle_random``
     - A 4- or 5-beat write is held on ``m_tx_b`` after one to three beats,
       and ``rst_n`` falls one to three cycles later for 1 to 4 cycles with
       ready high again. In the random test, writes and reads run both ways
       under random ready patterns, and ``rst_n`` falls for 1 to 8 cycles
       after a beat is offered or stalled on either side. In every reset
       cycle both transmit valids, both receive readies and both ``pready``
       outputs must be low and no beat may be taken, and fresh traffic must
       then be forwarded as the model predicts. Specification: Resets
   * - ``test_hot_reset_init_valid``
     - ``hot_reset_b`` is pulsed 2 to 8 cycles after the beat of a 64-byte
       read from B, around the cycle in which the read enters the read
       queue. From the second cycle after the pulse ``m_rxfc_b_init_valid``
       must rise once and not fall again within 300 cycles of the pulse
   * - ``test_credit_hot_reset_drain``
     - Six trials in which a hot reset of A is followed by a link-down one
       cycle, 2 to 12 cycles or 40 to 160 cycles after the pulse (two
       trials each), while the held writes drain toward B. B takes beats
       again 0 to 150 cycles after the link-down, and the partner samples
       in the first cycle, the last cycle or a cycle in between.
       Specification: Receive credits, Flush of the old link
   * - ``test_credit_down_again``
     - Six trials of two downs of A in a row. After the first, the partner
       samples and raises ``link_up_a``, and A's host spends up to four of
       the new header credits on 16-byte writes that the reset function
       refuses and that wait behind the held writes. One to six cycles after
       link up, A goes down again by a link-down or by a hot reset with a
       link-down. B takes beats again 2 cycles after the first down, at the
       first link up or 2 cycles after the second down, and the partner
       samples the two advertisements at different offsets. Specification:
       Receive credits
   * - ``test_credit_pulse_while_down``
     - Four trials. A goes down with writes held toward B, and B takes beats
       again 0 to 60 cycles later. Once ``m_rxfc_a_init_valid`` has risen,
       with the link still down, ``hot_reset_a`` is pulsed 0, 1, 2 to 8 or
       20 to 120 cycles later, and the partner samples after
       ``init_valid`` rises again. Specification: Receive credits
   * - ``test_credit_local_reads_at_down``
     - Three trials. A holds its transmit ready low while its host sends 24
       BAR0 and configuration reads, whose completions wait on A's port.
       A then goes down by a link-down, a hot reset with a link-down, or a
       hot reset pulse followed by a link-down 60 cycles later. The next
       advertisement must hold 32 NPH and 64 NPD. Specification: Receive
       credits, Flush of the old link
   * - ``test_pulse_around_requests``
     - B sends a 64-byte write and a 1 KiB read toward A, a BAR0 read and a
       configuration read of its own function, and a 256-byte write toward
       A, and
       ``hot_reset_b`` is pulsed 0 to 13 cycles after the first beat of
       that burst, with the link kept up or taken down after the pulse (28
       trials). ``m_rxfc_b_init_valid`` must be low in the first cycle of
       down after the pulse, rise within the next 120 cycles and not fall
       again in them. The advertisement watcher must record nothing and
       the occupancy registers must read 0 at the end. Specification:
       Receive credits, Containment sequence
   * - ``test_poisoned_cut_through``
     - 64 poisoned writes of 1 to 512 bytes each way at MPS 512, with a gap
       of 1 to 8 cycles after every payload beat and the last beat of some
       held up to 40 cycles. The scoreboard matches each as the model
       predicts
   * - ``test_poisoned_every_length``
     - At MPS 512, one poisoned write of every length from 1 to 128 DWs
       each way, in random order, each at a random offset within one MPS
       block, about a quarter of them with a digest and about half with the
       last beat held 10 to 60 cycles. Every payload beat is followed by a
       gap of 2 to 20 cycles, and transmit ready is high in 80 % of the
       cycles. Every write must leave poisoned with TD clear and match the
       model, at least half of the multi-beat writes must cut through,
       ``RX_POISONED`` must count 128 on each side, and the Status and AER
       Uncorrectable Error Status of both functions are compared with the
       model. Then B sends twelve poisoned writes that end nullified and
       twelve that end two DWs short of their Length, with the last beat
       held. They must count in ``RX_NULLIFIED`` or ``RX_MALFORMED`` and not
       in ``RX_POISONED``, at least one of each kind must cut through and
       be nullified on A, and Detected Parity Error and Poisoned TLP
       Received must stay clear. Specification: Poison and nullify,
       Malformed TLPs
   * - ``test_logged_digest``
     - A write and a read that miss every BAR and a write from a requester
       that is not allowed, each with TD set and a digest. Both error logs,
       and the AER header log for the writes, must hold DW0 with TD set. A
       forwarded write with a digest must leave on B with TD clear and
       without the digest
   * - ``test_error_log_headers``
     - Each of 19 errors that log a header, sent alone on a random side,
       plain and with TD set and a digest: five malformed TLPs (a payload
       above the MPS, a 4 KiB crossing, a 1-DW read with a Last BE, a
       configuration read with TC 3, an undefined type), eight URs (a write
       and a read that miss every BAR, a write with AT 01, a Vendor_Defined
       Type 0 message, an IO write, a locked read of 2 DW with random byte
       enables, a configuration write of type 1, a configuration read of
       function 3), three CAs (a write and a read from a requester off the
       allow list, a BAR0 read of 3 DW), a BAR0 write of 3 DW, and a
       completion with data and a UR completion for no tag. Both APB logs
       must hold the code and the first four DWs as received (DW3 zero
       behind a 3-DW header), and AER the header and the First Error
       Pointer, except for an advisory error, which must leave both
       unchanged. On both sides, a write and a read with TD set and no
       digest are malformed and logged with TD. Specification: Counters,
       Malformed TLPs, Unsupported requests and completer aborts
   * - ``test_atomic_ur_completions``
     - FetchAdd and Swap of 4 and 8 bytes and CAS of 8, 16 and 32 bytes, in
       3-DW or 4-DW format, toward a window of each side. Each is logged with
       code UR in both APB logs and leaves the AER header log and pointer
       unchanged, and the scoreboard expects its UR completion with the
       operand size as Byte Count (4, 8 or 16 bytes) and Lower Address 0.
       Specification: Requests, Unsupported requests and completer aborts
   * - ``test_error_log_order_and_poison``
     - On both sides, two errors in one beat: two malformed reads, a write
       that misses every BAR followed by a malformed read, and a malformed
       read followed by a read that misses. The first log must hold the
       malformed read (the earlier one when both are) and the last log the
       other TLP. A forwarded poisoned write must not be logged, and AER
       must keep its header log with the First Error Pointer at Poisoned
       TLP Received. For a read whose sub-request the peer holds, a
       completion with a wrong Byte Count, Lower Address, requester ID or
       length, with and without a digest, must be logged as an unexpected
       completion in both logs and in AER, and the good completions then
       finish the read. Poisoned TLPs that fail another check (a write that
       misses, a write from a requester off the allow list, a configuration
       write, a completion for no tag, a write above the MPS) must be
       logged with the code of that check, plain and with a digest, and
       ``RX_POISONED`` must count one for the configuration write and none
       for the malformed write. Specification: Counters, Completion
       tracking, Poison and nullify
   * - ``test_prefix_credits``
     - A 40-byte write and a 64-byte read led by an End-End prefix, a Local
       prefix or both are malformed. Within 64 cycles A must return 1 PH
       and 3 PD for the write and 1 NPH for the read
   * - ``test_prefix_returns``
     - On both sides, a TLP of every class (writes, reads, a locked read,
       messages, configuration and IO requests, AtomicOps, completions,
       undefined and reserved types) behind 1 to 4 prefixes. Each must be
       counted once in ``RX_MALFORMED``, logged from its first prefix (DW3
       as received or zero), and must return within 64 cycles exactly the
       credits of the header behind its prefixes, which the test works out
       from the specification's rule. The same holds for undefined types
       without prefixes, for 15 prefixes (header in the last DW of the
       start half), and for 16 and 20 prefixes, which must return one NPH.
       Further cases: two prefixed TLPs in one beat, a prefixed TLP that
       starts in half 1, a nullified prefixed TLP (nothing returned, not
       counted as malformed and not logged), a prefixed write sharing a
       beat with a good write in either order (only the good one
       forwarded), prefixed writes that must return their credits while 58
       writes wait toward B, good requests led by a prefix (nothing
       forwarded, served or answered), and a prefixed completion for a
       pending tag, which is dropped before the real one finishes the read. Specification: Receive credits, Malformed TLPs

Posted buffer checks
~~~~~~~~~~~~~~~~~~~~

The posted buffer admits a read of a write that is still arriving from the
free head rather than from the slot start. Every live slot lies in the
4,096 DWs after the head, so the DW that a read needs is written once it
lies between the head and the write position. The bound check
``a_rd_written`` of ``mkb_pbuf_sva`` works the rule out from the slot start
on every request and requires the same answer, and ``a_offer_lookup``
compares the registered slot offer (``m_slot_valid``, ``m_slot_unit`` and
``m_slot_end``) with the records at the take pointer in every cycle. The
unit case ``reads_as_written`` runs six batches of writes cut at line ends
with a reader that follows closely, and checks in every cycle that a read
on offer is taken exactly when its last DW has passed the three write
stages. The release of the first write of each batch is held, so the
written window grows from a fixed head. At least three batches must cross
the end of the ring, and the batches must use more than 128 slots.

The receive side loads the owed credits from ``m_fc_load_ph`` and
``m_fc_load_pd`` in every cycle of down and in the cycle after. The unit
testbench checks each load one cycle late, against the free space less the
reserve and that cycle's allocations, clamped, or against the advertisement
once the partner may have taken it. It pulses down for two cycles and
allocates old-link writes in the first or the last of them. Two cycles is
the shortest down that the posted buffer sees, because ``mkb_xlat`` holds
the flush over the cycle of the function reset. ``a_no_alloc_after_down``
asserts that nothing is allocated in the cycle after down.

Port stress tests
~~~~~~~~~~~~~~~~~

``test_port_stress`` runs with both port checkers on. The traffic mixes
posted writes of 1 to 512 bytes (some cut through, with their last beat
held back), reads through the direct windows, configuration and BAR0 reads
of both hosts, and doorbell MSI-X writes. The model and scoreboard check
every TLP, counter and log, every read must end in one completion set, and
every test ends at quiescence with all receive credits back. Each test also
requires a minimum count of what it checked (TLPs, completion sets, stalled
cycles, cut-through gaps), so that it cannot pass with nothing seen.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_port_ready_patterns``
     - Every ready pattern on both transmit ports in turn. Each side is then
       granted exactly the transmit credits of six writes and three reads,
       which can all leave only if no earlier credit was lost or charged
       twice
   * - ``test_port_down_in_stall``
     - Four downs (link-down and hot reset of the peer and of the
       requester) while the transmit port holds a beat of a chosen kind,
       mid-TLP where asked. The held beat must be withdrawn, and
       ``TX_NULLIFIED`` and ``PEER_DROP`` must match the model
   * - ``test_port_receive_hold``
     - BAR0 read floods, two starts to a beat, and nullified writes toward a
       side whose posted credits are withheld make the bridge hold
       ``s_rx_a_ready``. No beat may be lost or reordered
   * - ``test_port_ready_patterns_long``, ``test_port_down_in_stall_long``
     - Four times the traffic per pattern in random order, and sixteen
       downs of a random side and kind (``make regress`` only)

Containment and timeout tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Unless a test says otherwise, ``CPL_TIMEOUT`` is 10 us and ``QUARANTINE``
20 us to keep the runs short. The read model (``dv/tb/readmodel.py``)
predicts the answer of every failed read in both completion modes and the
window in which it must arrive, from the tick arithmetic of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_read_link_down``, ``test_read_link_down_all_ones``
     - 256 reads outstanding on B, then B's link goes down. Every read is
       answered on A in the selected mode within 2,048 cycles, and credits
       and occupancy are back at quiescence
   * - ``test_rearm``
     - After the flush, B comes back without Bus Master Enable (writes are
       dropped and reads answered on A), and then the first forwarded write
       and read leave within 256 cycles of Bus Master Enable
   * - ``test_rearm_at_link_up``
     - A link-down of B that ends as soon as the partner can take the
       advertisement, at least two cycles after it starts, and then a hot
       reset with such a link-down. B's host sets Memory Space and Bus Master Enable in the
       first configuration write of the new link, and A sends 64-byte
       writes toward B every two cycles behind it until one reaches B. The
       writes before that one are dropped, and it must leave on B within 256
       cycles of ``link_up_b`` rising.
       Specification: Containment sequence
   * - ``test_rearm_after_flush_link_down``
     - Reads of assorted sizes toward B are held unanswered by B's host, 6
       per trial or 40, the larger set at MRRS 128 outrunning the 256 tags
       so that reads wait in the read queue. B then drops its link for four
       or five cycles. Every read must be answered on A in the selected
       completion mode within 2,048 cycles of the down, every A2B tag must
       be free with none in quarantine, and no sub-request of the old reads
       may leave on ``m_tx_b`` afterwards. Once B's host sets Bus Master
       Enable, the first 64-byte write from A must leave on B within 256
       cycles of the Command write, and new reads must be answered with data
   * - ``test_rearm_after_flush_pulse``
     - The same sequence with a single ``hot_reset_b`` pulse while
       ``link_up_b`` stays high
   * - ``test_rearm_mid_cut``
     - A 4 KiB read cut at MRRS 128 into 32 sub-requests meets a hot reset
       pulse or the shortest link-down of B, at 13 cycle offsets from before
       the first sub-request to after the last, and B's host sets Bus Master
       Enable in the first configuration write of the new link. None of the
       read's sub-requests may leave on B's next link, the read must be
       answered on A as failed within 2,048 cycles, writes must flow within
       256 cycles of the later of the Command write and the read's answer,
       and a new read must be answered with data. Specification:
       Containment sequence
   * - ``test_rearm_first_config_write``
     - With nothing outstanding, B takes a one-cycle hot reset with
       ``link_up_b`` high, a pulse with the shortest link-down, or the
       shortest link-down alone, and its host writes Command = 0006h as the
       first configuration write of the new link. The 64-byte write stream
       from A starts with the Command write or at the down. The first
       forwarded write must leave on ``m_tx_b`` within 256 cycles of the
       Command write
   * - ``test_requests_during_containment``
     - The same two downs of B, after each of which B's host sets Memory
       Space and Bus Master Enable at once. A then sends 120 writes of 64
       bytes toward B, four cycles apart, with a 256-byte read at every
       tenth write and an APB read of ``BRIDGE_STATUS`` at every twentieth.
       The requests must span the end of B's containment, so that some
       writes are dropped and some forwarded and some reads are forwarded
       and some answered on A. The model settles where the end fell from
       what the ports show (see `Reference model and scoreboard`_) and
       checks every write, answer, count, log and ``BRIDGE_STATUS`` read,
       and every read must end in one completion set. Specification: Side
       states, Containment sequence
   * - ``test_fast_rearm`` (tracker case 5)
     - Reads wait toward B with its NPH credits withheld, and B goes down and
       straight back up with Bus Master Enable. No queued sub-request leaves
       on B and each read gets its answer
   * - ``test_contain_random``
     - Three link-downs and three hot resets of either side under random
       mixed traffic from several requester IDs. At quiescence every
       accepted read ended in exactly one completion set in address order
       with whole byte counts, no write was lost except those counted as
       dropped toward a dead peer, and ``OCC_TAGS``, ``OCC_QUEUES`` and
       ``OCC_PBUF`` read 0
   * - ``test_read_waits_for_tags`` (R16)
     - B answers nothing and A issues 300 reads of 256 bytes, more than there
       are tags, at 10 us and at 20 us. Every read is answered between its
       timeout and its timeout plus 2 us, counted from its first ingress
       beat, and ``CPL_TIMEOUT`` and AER Completion Timeout are set on B
   * - ``test_timeout_window_all_ones``, ``test_timeout_window_abort``
     - With infinite credits and the requester at its reset MPS of 128
       bytes, A sends 300 reads of 256 bytes back to back to a silent B
       (``QUARANTINE`` 1 us). The first answer beat of every read must
       leave between its timeout and its timeout plus 2 us after its first
       ingress beat, ``CPL_TIMEOUT`` of B must count 300 and every tag must
       be free after the quarantine
   * - ``test_timeout_load_abort``, ``test_timeout_load_all_ones``
     - 250 reads of 256 bytes that B answers 3 us after they leave take
       most of the tags. A then sends one read that B never answers and,
       for the next 20 us, keeps 240 reads open that B answers within 60
       cycles, so A's link is full of completions and the new reads keep
       taking the low tags. The first answer beat of the unanswered read
       must leave between its timeout and its timeout plus 2 us after its
       first ingress beat, as a completer abort or as all-ones data, every
       other read must end in one completion set, and every tag and credit
       must be back after the quarantine
   * - ``test_timeout_settings_abort``, ``test_timeout_settings_all_ones``
     - Reads of 1 byte to 4 KiB through both direct windows from three
       requester IDs, in two phases, each with its own ``CPL_TIMEOUT``,
       requester MPS and egress MRRS (128 to 512 bytes), and a
       ``QUARANTINE`` of 1 us. The first test sends from A in
       completer-abort mode with ``CPL_TIMEOUT`` written as 3 (clamped to
       10 us) and then 12, the second from B in all-ones mode with 11 and
       then 13, its second phase a burst of 4 KiB reads that are never
       answered, with writes from A every 40 cycles. A scripted peer holds
       the first, a middle, the last or every sub-request of each read
       chosen to time out, or sends part of its data up to a 64-byte
       boundary, and answers the others after 20 to 1,600 cycles. Except in
       the burst, the requester's transmit ready is held low for 4 to 60
       cycles at a time, at most 120 cycles in any 2 us. The reads chosen
       to time out are limited so that their answers fit the 403 cycles of
       the requester's link that the answer window leaves. Every other read
       must get its data without a failure, and every timed-out read must
       get the answer that ``readmodel`` works out, with its first failure
       beat leaving between its timeout and its timeout plus 2 us after its
       arrival.
       ``CPL_TIMEOUT`` must count each timed-out read once, and every tag
       must be free after the quarantine. Specification: Completion
       tracking, Answers to timed-out reads
   * - ``test_timeout_behind_held_credits``
     - Two phases of 28 reads of 1 byte to 4 KiB from A whose sub-requests
       B never answers, with ``QUARANTINE`` at 1 us. In the first, in
       completer-abort mode at 10 us, B withholds its NPH credits. In the
       second, in all-ones mode at 14 us, B withholds its posted header
       credits and six 256-byte writes toward B wait ahead of the reads.
       Every read must be answered between its timeout and its timeout plus
       2 us, in completer-abort mode with the answer that ``readmodel``
       works out and in all-ones mode with all-ones data only, and
       ``CPL_TIMEOUT`` of B must count 28 per phase. Once the credits
       return, the writes leave, no sub-request of a timed-out read may
       leave on B, and the occupancy registers must read 0. Eight reads
       then complete. Specification: Completion tracking, Answers to
       timed-out reads
   * - ``test_completion_meets_timeout``
     - 45 completions aimed from 3,873 to 4,401 cycles after their reads, so
       some meet the timeout sweep. Each read ends in exactly one completion
       set. A completion sent more than 4,341 cycles after its read (the
       latest expiry, 261 cycles until the answer is handed over, and the
       model's 64-cycle margin) must lose
   * - ``test_abort_under_backpressure``
     - 160 reads in bursts of 20, eight long ones first, toward a responder
       on B that answers 6% of sub-requests with CA, UR or CRS, while A
       holds its transmit ready low for up to 300 cycles at a time. Every
       read ends in one completion set, and every tag and credit comes back
   * - ``test_completer_errors_stalled_abort``,
       ``test_completer_errors_stalled_all_ones``
     - Forty reads of 1 byte to 4 KiB from each side at once, in bursts of
       ten, through both direct windows, with MPS 256 and MRRS 128 on A and
       MPS 128 and MRRS 256 on B. ``CPL_TIMEOUT`` and ``QUARANTINE`` are
       60 us. In about 80 % of the reads a scripted peer answers a middle
       sub-request, and sometimes a later one too, with UR, CA, CRS or a
       reserved status, alone or after data up to a 64-byte boundary, while
       both requester ports hold their transmit ready low for 100 to 400
       cycles at a time. Every read must end in one completion set with the
       answer that ``readmodel`` works out, with UR passed on as UR and
       every other status as CA (in all-ones mode the failed sub-requests
       read as all ones and the read goes on), and at quiescence every tag,
       credit and buffer must be back. Specification: Completion tracking
   * - ``test_hot_reset_split_read``
     - A hot reset of B with 8 of the 16 completions of a 4 KiB read back, in
       both modes
   * - ``test_orphan_completions`` (R19)
     - B issues 256 reads toward A and goes down before A answers. A's late
       completions are dropped without error (``CPL_UNEXP`` 0, AER clear),
       and 256 new reads from B are answered well before their timeout
   * - ``test_originator_down_timeout`` (tracker case 1)
     - An orphan that is never answered is quarantined, and its late answer
       is counted as unexpected
   * - ``test_cancelled_tag`` (R6, tracker case 6)
     - A read times out while its sub-request waits for credits. It is
       answered, and the sub-request never leaves
   * - ``test_orphan_quarantine`` (R7, tracker case 7)
     - A two-step read times out, a new read gets another tag, and the late
       answer to the old read, sent 261 cycles after the new read's answer so
       that the sweep has visited both old tags, is an Unexpected Completion

The mkb_tag unit testbench runs the directed tracker cases of the protocol
models with cycle control (``tag_originator_down``, ``tag_blocked_answer``,
``tag_back_to_back``, ``tag_idle_reuse``, ``tag_fast_rearm``,
``tag_queued_timeout``, ``tag_orphan_timeout``), timeouts of pending,
reserved and orphaned tags, the quarantine length, a flush of 256 pending
tags, and a random storm of link-downs of both sides with lost completions
and UR answers. In ``tag_walker_down_race`` every tag is in use, four reads
of sixteen steps are aborted at their first step so that three abort walks
wait behind the walker, and the originator goes down for one, two and then
three cycles. The cancelled steps are dropped, their 60 tags go to reads of
the next link, and each of these must be accepted and answered with data,
with none of its tags cancelled (review finding R37). The bound tracker
checker numbers each read at allocation and asserts that an abort walk
reaches only entries of the read that queued it (``a_walk_chain``) and never
an idle entry (``a_walk_held``).

On seed 1 the unanswered read of ``test_timeout_load`` gets its first
answer beat 4,214 cycles after its first ingress beat in both modes, where
the window runs from 4,000 to 4,800 cycles
(``dv/run_top.py top/timeout_load_abort top/timeout_load_all_ones``). On
the tree at commit ``ee2c0a7``, whose tracker answered the lowest ready tag
first, it left 8,918 cycles after that beat in both modes.

The tracker answers the reads failed by a timeout, a flush or a drop, those
of a requester that went down and those that a sweep visit found past their
timeout ahead of data that is only ready. Within each class it answers no
tag twice before every other ready tag has had its turn. The mkb_tag unit
case ``directed_starved_answer`` checks this. Reads that the completer
answers later hold 250 tags, the read under test gets a tag in the last two
blocks, and up to 32 fresh reads keep completing in the low blocks while the
emitter takes one record every third cycle. The case runs four times: a read
that times out, a two-step read whose first step completes 100 cycles before
the timeout and whose second step times out (in both completion modes), and
a read that completes once the load has settled and never times out. A
timed-out read must be answered with its failure within 279 cycles of its
expiry (one sweep round, 8 cycles of pipeline and five turns of the
emitter), 282 cycles for the second step, and the complete read must be
answered before any other tag is answered twice. The port checker asserts
the same order at the full size (see `Port checker`_). On seeds 1 to 3 the
read that times out was answered 211 to 213 cycles after its expiry, behind
484 or 485 answers of the load, the second step of the two-step read 52 to
58 cycles after its expiry, and the complete read 67 or 68 cycles after it
completed (``scripts/run_units.sh build/unit "1 2 3" mkb_tag``). With the
search that took the lowest ready tag, the first variant stops at
``a_record_order``.

The mkb_split testbench checks the read-queue timeout at its
threshold and across the wrap of the 21-bit stamp. It also takes the
ingress side down for 1 to 2,048 cycles while a 1 KiB read is in mid-chain,
and expects no allocation after the down cycle, no NPH credit for that
read, and the first allocation of the next read within four cycles of its
arrival.

Requests toward a side that is not usable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run the usable monitor throughout. The tests of
``test_peer_return`` run it in a form that passes a beat offered in a cycle
in which ``link_up_x`` is low, because the data link layer drops such a
beat, so it never reaches the peer.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_hot_reset_queued_reads``
     - Eight 4 KiB reads toward B, and ``hot_reset_b`` is pulsed once 12
       sub-requests have left. Every read is answered on A within 2,048
       cycles, and the bench watches B for 1,500 more cycles. After B is
       enumerated again, new reads leave on B and are answered
   * - ``test_departure_after_down``
     - B goes down in the cycle after a sub-request's last beat and comes
       up again at once. Every read is answered, and ``OCC_TAGS`` of A2B
       shows no tag in use or in quarantine 2,048 cycles after the down
   * - ``test_cut_after_peer_returns``
     - While B is down and A's transmit port is held, four 4 KiB reads and
       eight 300-byte reads at offset 6Ch wait. B comes back with an MRRS
       of 128 bytes set before Bus Master Enable. Every sub-request on B
       asks for 128 bytes or less, and the first one of a short read ends at
       the 128-byte boundary
   * - ``test_cut_after_return``
     - Three phases, in which B comes back with an MRRS of 256, 4,096 and
       128 bytes. While B is down and A's transmit port is held, four 4 KiB
       reads and twelve reads of 0 bytes to 4 KiB at random offsets wait in
       all-ones mode. B comes up, its host sets the MRRS before Bus Master
       Enable, and A's port is released. Every read must end in one
       completion set, at least one must be forwarded, and every forwarded
       read must leave cut at min(256 bytes, MRRS) on the boundaries that
       the specification gives. Specification: Reads, Side states
   * - ``test_cut_mrrs_change``
     - 64 reads of 1 KiB that the peer holds take every A2B tag, and four
       reads of 0 bytes to 4 KiB then wait for tags, which the occupancy
       registers must show. B's MRRS changes from 256 to 128 bytes, and
       once the peer answers, the waiting reads must leave cut at 128
       bytes. B then withholds its NPH credits, three 200-byte reads reserve
       their tags, and B's MRRS changes to 512 bytes. Those reads must still
       leave cut at 128 bytes. Every read must end in one completion set.
       Specification: Reads
   * - ``test_down_across_split_reads``,
       ``test_hot_reset_across_split_reads``
     - Sixteen trials each, with B taken down 0 to 15 cycles after the first
       sub-request of the trial leaves on B: by a link-down in the first test,
       and in the second by a hot reset pulse alone or with a link-down, in
       turn. Each link-down lasts one to three cycles and then until the
       partner can take the advertisement. Each trial
       sends a 4 KiB read, three reads of 0 bytes to 4 KiB at random offsets
       and two writes from A, in a random completion mode, while B's MRRS
       goes through values from 128 to 4,096 bytes and a completer on B
       answers after 80 to 240 cycles until the down. In half the trials B
       offers two NPH and no posted credits, so that later sub-requests and
       the writes wait in the queue toward B. Two more writes and a doorbell
       toward B follow the down. Every read must be answered within 2,048
       cycles in one completion set, and the sub-requests that left must be
       cut as the specification places them. After B's host sets it up again
       with the next MRRS, two new reads must leave cut at that MRRS and
       complete, and the occupancy registers must read 0. Specification:
       Side states, Containment sequence, Reads
   * - ``test_unusable_with_requests_queued``
     - Four trials, Bus Master Enable clear and D3hot of B, each in
       completer-abort and all-ones mode. B withholds its posted and
       non-posted credits while six writes and four reads from A and a
       doorbell that A's host rings in B wait toward B, and B then stops
       being usable without a down. The credits return 100 cycles later.
       The queued writes must be discarded and counted in ``PEER_DROP`` of
       A, every read must be answered on A within 2,048 cycles, and no MSI-X
       write may reach host B. Once B is usable again, the doorbell vector
       must reach host B once and the peer-link vector host A once, a new
       read and write must flow, and the occupancy registers must read 0.
       Specification: Side states, Doorbells, scratchpads and MSI-X
   * - ``test_d3hot_peer``
     - Function A is put in D3hot. ``BRIDGE_STATUS`` of B shows A's link up
       and A not usable, four writes from B count in ``PEER_DROP``, a
       doorbell toward A stays pending in A's PBA, and reads toward A are
       answered on B with CA or all-ones data by ``CPL_MODE``. When A is
       back in D0, the pending vector goes to A, the peer-link vector to B,
       and writes flow again
   * - ``test_d3hot_return``
     - Function A enters D3hot while five writes, three reads and a doorbell
       from B wait toward it behind withheld credits. The reads must be
       answered on B in all-ones mode, no MSI-X write may reach host A,
       ``BRIDGE_STATUS`` of B must show A's link up and A not usable, A's
       own BAR0 read must get UR and its PMCSR must read D3hot. B then goes
       down and comes back, and host A still gets no MSI-X write. Back in
       D0, host A must get the peer-link, error and doorbell vectors once
       each, host B the peer-link vector once, and A's PBA must read 0. Two
       more trips to D3hot, the second with Bus Master Enable set only
       after D0, must each send the peer-link vector to B once, the second
       only at Bus Master Enable. A down of A in D3hot with a doorbell
       pending in its PBA must leave A in D0 with its PBA clear and send no
       MSI-X write, and reads and writes from B then flow again.
       Specification: Side states, Doorbells, scratchpads and MSI-X,
       Configuration space

Reset and tracker edge tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_reset_cases`` takes side B down while requests of its old link still
wait in the receive queue. Both APB ports are kept busy with reads, so the
register arbiter serves B's requests more slowly than they arrive, and the
side goes down once B's receive stream has been held for one to six cycles.
After each round B is enumerated again. Its configuration registers and
scratchpads are then read before anything else writes them, and its windows
are programmed over APB, so that no posted TLP of the new link is needed.

``test_tracker_cases`` answers sub-requests with the scripted peer on B and
also corrupts reads that wait in the read queue of ``mkb_split``.
``CPL_TIMEOUT`` is 10 us and ``QUARANTINE`` 4 us. The bench takes the
earliest cycle at which a timed-out tag may leave quarantine as the read's
last ingress beat plus the earliest expiry of ``failure_cycles`` plus one
period, because the specification frees a quarantined tag between one and
two periods after it entered. Every sub-request that leaves on B is checked
against that bound for the tag's previous sub-request.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_hot_reset_requests_queued``, ``test_link_down_requests_queued``
     - Three rounds of 48 requests from B: configuration writes (Command,
       Cache Line Size, Interrupt Line, Device Control, MSI-X Function Mask),
       configuration reads, BAR0 writes to ``SPAD`` and ``PEER_SPAD``, BAR0
       reads and short writes through both windows toward A, then a hot
       reset pulse or a link-down of 3 to 6 us. Every window write taken
       before the side went down reaches A, ``UR`` of B does not count any
       of them, no completion of an old-link request leaves on the new link,
       and after enumeration the old configuration writes have not taken
       effect, B's scratchpads read 0 and A's scratchpads hold the
       ``PEER_SPAD`` writes
   * - ``test_hot_reset_credit_advertisement``
     - A withholds posted credits and B streams 62 writes of 16 to 112
       bytes toward it, mostly two per beat. A hot reset of B is pulsed after
       48 to 58 of them were taken. The advertisement sampled for the new link must equal
       clamp(64 - held writes - 1, 1, 63) PH and clamp(1024 - held units -
       32, 32, 992) PD, counting a write taken in the pulse cycle as held,
       and stay within the free space that ``OCC_QUEUES`` and ``OCC_PBUF``
       show less the reserve. B then offers exactly the advertised credits
       in writes, ``RX_OVERFLOW`` stays 0, A releases its credits, every
       write arrives and B's partner holds the maximum of every type again.
       Four rounds, of which at least one must end a write in the pulse
       cycle
   * - ``test_quarantine_completion_before_end``
     - In each completion mode, a 256-byte read whose sub-request the peer
       holds times out and gets exactly its synthesized answer. The peer's
       completion arrives 60 cycles before the earliest end of the
       quarantine, is counted once in ``CPL_UNEXP`` on B and adds nothing on
       A, and a later read completes
   * - ``test_quarantine_tag_reuse``
     - In each completion mode, a 256-byte read times out on one tag, and
       256 reads of 64 bytes that the peer holds then take every tag, the
       timed-out one as soon as it is free, which must not be before its
       quarantine can have ended. The stale 256-byte completion for the old
       sub-request is an Unexpected Completion, and the read on the reused
       tag gets its own data
   * - ``test_two_completions_one_beat``
     - Sixteen 32-byte reads are each answered, 4 to 19 cycles after the
       first beat of the sub-request leaves, by a completion and a copy with
       the same header and inverted data, starting in the two halves of one
       beat. The
       data must be that of the first, and the copy counts once in
       ``CPL_UNEXP``. Sixteen 48-byte reads at offset 30h are each answered
       by two completions split at the 64-byte boundary in one beat, with the
       same gaps, both applied, with no unexpected completion
   * - ``test_read_queue_bit_errors``
     - Every A2B tag is held by a one-DW read, and eleven reads then wait in
       the read queue. Nine of them have one bit flipped as their record is
       written (stamp, fence, translated address, header parity, DW0, tag and
       requester ID in DW1, address in DW2, a check bit). Each is corrected
       and gets one whole completion set, and ``ECC_COR`` of A counts one per
       read. One read has two bits of code word 1 flipped. It is discarded
       without any completion, also past its timeout, ``ECC_UNCOR`` of A
       counts one and ``HDR_PARITY`` nothing. The bench finds a record by its
       header DW1 and DW2 at the specified position and checks that the
       stored word is the corrupted one and was read afterwards
   * - ``test_tracker_context_errors``
     - Two outstanding A2B reads get one bit flipped in their tag's row of
       the emitter copy (``u_emit.u_static.u_ram``) and of the stamp
       (``u_sweep.u_stamp.u_ram``) and are answered 600 cycles later. Both
       complete with their data and ``ECC_COR`` of B counts at least two.
       Then, in each completion mode, a read gets two bits flipped in both
       allocation count copies (``u_lanes.g_read[r].u_count.u_ram``) before
       its completion arrives. The completion is dropped without
       ``CPL_UNEXP``, the read gets exactly the failure answer of its mode,
       ``ECC_UNCOR`` of B counts one, and the tag is quarantined and free
       two periods later

The tracker tests simulate 17,900 (``test_quarantine_completion_before_end``),
21,800 (``test_quarantine_tag_reuse``), 6,300 (``test_two_completions_one_beat``),
8,800 (``test_read_queue_bit_errors``) and 7,500
(``test_tracker_context_errors``) cycles on seed 1, and took 27 s to 188 s of
wall-clock time each on a heavily loaded 8-core machine. The three reset
tests failed on the tree before the old link's requests were committed
ahead of the function reset, and pass since.
``test_link_down_requests_queued`` adds 3 to 6 us of link-down per round.

Requester resets with reads in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_hot_reset_reads`` takes side A down while its own reads toward B are
in flight, once at every cycle offset of a window. Each trial sends three
reads of 1,024 bytes at offset 0h, 768 bytes at offset 40h and 600 bytes at
offset 20h, which B's MRRS of 256 bytes cuts into 11 sub-requests, and then
two 64-byte writes toward B while B withholds posted credits, so that the
writes still wait in the posted buffer when A goes down. A scripted completer
on B holds every sub-request and answers it in full. ``CPL_TIMEOUT`` is
10 us and ``QUARANTINE`` 20 us.

A calibration burst without a down event first measures two windows. The
issue window runs from the end of the burst on A until two cycles after the
third sub-request of the last read leaves on B, so it covers the allocation
and issue of the second and third sub-requests of every read. The answer window starts
24 cycles before the first completion piece leaves on A, counted from the
cycle in which B starts to answer, and ends three cycles after it. In the
issue window B answers 100 cycles after the down event, in the answer window
before it.

Three kinds of down event are placed at every offset. The hot reset pulse
keeps ``link_up_a`` high, so A is down in exactly one cycle and the next
cycle belongs to the new link. The shortest link-down holds ``link_up_a`` low
until ``m_rxfc_a_init_valid`` has fallen and risen again after the flush of
the old link. The hot reset with a link-down is a pulse followed by 2,048
cycles of link-down, as in the soak. Every down event is followed by a
link-down, a new enumeration and new windows of A before the next trial,
because a pulse alone does not initialize the link partner's credits again.
Note that ``m_rxfc_a_init_valid`` is still high in the first cycle of down
with the old link's advertisement, so the bench waits for it to fall before
it raises the link again.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Down event and window
   * - ``test_pulse_across_sub_requests``
     - Hot reset pulse, issue window (24 offsets)
   * - ``test_pulse_across_answer``
     - Hot reset pulse, answer window (28 offsets)
   * - ``test_link_down_across_sub_requests``
     - Shortest link-down, issue window
   * - ``test_link_down_across_answer``
     - Shortest link-down, answer window
   * - ``test_hot_reset_across_sub_requests``
     - Hot reset and link-down, issue window
   * - ``test_hot_reset_across_answer``
     - Hot reset and link-down, answer window

After every trial the bench checks the following:

- No completion for a read of the old link leaves on A from the first cycle
  of the new link on.
- Every write that ended on A before the down event leaves on B once B
  grants posted credits.
- ``OCC_TAGS`` of A2B shows no tag in use once B has answered. A tag still
  in use is read again after the timeout, its 2 us of slack, two quarantine
  periods and a sweep round, and the test fails if it is still in use then.

The last trial leaves its sub-requests unanswered, so that its tags time
out and pass through quarantine. After that quarantine the bench sends 256
one-DW reads that B holds, and all 256 sub-requests must leave with 256
distinct tags before B answers them. The scoreboard checks every TLP against
the model throughout, and the test ends with the usual counter, credit and
log checks.

All six sweeps pass on this tree. The table gives the wall-clock time of
each on seed 1, three at a time on the shared 8-core machine under a load
average near 10.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Test
     - Result
     - Time (s)
   * - ``test_pulse_across_sub_requests``
     - passed
     - 124
   * - ``test_pulse_across_answer``
     - passed
     - 169
   * - ``test_link_down_across_sub_requests``
     - passed
     - 125
   * - ``test_link_down_across_answer``
     - passed
     - 201
   * - ``test_hot_reset_across_sub_requests``
     - passed
     - 214
   * - ``test_hot_reset_across_answer``
     - passed
     - 253

None of them reaches the two windows that reading the tracker had
suggested, a later sub-request allocated in the cycle after the pulse that
keeps its tag, and an emitter record taken in that cycle whose answer leaves
on the new link. A leaked tag would show in ``OCC_TAGS`` after the trial and
in the final 256 reads, and an old answer on the new link in the per-trial
check and in the scoreboard.

Abort walks across a requester down
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a read fails, its later tags are cancelled, orphaned or freed one after
the other, and a burst of failures can keep that work going for a few
hundred cycles. ``test_walk_race`` takes side A down for one to a few cycles
while that work is still going, brings it up at once and reads again, so
that the new reads take tags that the failed reads held. Each trial sends 64
reads of 512 bytes from A through BAR2, which B's MRRS of 128 bytes cuts
into four sub-requests each, so that the reads hold all 256 A2B tags. A
scripted completer on B holds every sub-request. The reads are then failed in
one of two ways:

- abort: B answers the first sub-request of every read with CA, 64
  completions two a beat, and the down event is placed a number of cycles
  after the first of them is taken;
- timeout: the first sub-request stays unanswered in completer-abort mode,
  and the down event is placed after the first timeout answer leaves on A.

The later sub-requests of each read are either complete before the read
fails, still pending until B answers them right after the down event, or
answered right behind the CA of their read. In a fourth state, 61 reads
keep their later sub-requests pending, and one read of 1,536 bytes, cut into
12 sub-requests, gets only its first one out, because B then holds its NPH
credits. The tracker then holds all 256 tags, and 11 of them wait reserved
in the egress queue toward B. (A read of 16 sub-requests gets only 12 tags
at first, because the tracker stops allocating while that queue is full.)
The CA of the long read comes last, so its walk waits behind 61 others, and
its reserved tags are cancelled by the down event and freed once B grants
NPH credits again, right after the relink, while the pending tags are freed
only as B answers them. This is the case of review finding R37. The down
event is a link-down of
one to three cycles, or a hot reset pulse followed by one cycle of
link-down. The bench raises ``link_up_a`` again at once, because no write
waits in the posted buffer and the advertisement is therefore whole. A then
gets four raw configuration writes (Command, BAR0, BAR2 low and high), and
once they have completed a QW write of ``XLAT2`` and a write of ``WIN_CTRL``
through BAR0, followed in the same stream by 32 new reads of 512 bytes that B
answers at once. The first new read is taken about 45 cycles after the down
event. ``CPL_TIMEOUT`` is 10 us and ``QUARANTINE`` 20 us.

A calibration round without a down event first polls ``OCC_TAGS`` over APB
B. After 64 aborts, taken in 32 cycles, the last tag is free about 180
cycles after the last abort, so the tracker frees about one tag per cycle
after aborts.

After every trial the bench checks the following:

- Every new read ends in exactly one completion set, as the model predicts
  it (the scoreboard), with the pieces that ``readmodel`` gives at the reset
  MPS of 128 bytes, within 4,000 cycles.
- No answer to a read of the old link leaves on A after the down event.
- ``CPL_UNEXP`` of B equals the model.
- ``OCC_TAGS`` of A2B shows no tag in use 512 cycles after quiescence. After
  timeouts the tags may be quarantined, and they must be free after the
  timeout, its slack and two quarantine periods.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Trials
   * - ``test_walk_link_down``
     - Link-down of one and three cycles, 2, 40, 80, 120 and 160 cycles after
       the first abort, in each of the four states of the later sub-requests
       (40 trials). It runs in ``make regress`` only
   * - ``test_walk_hot_reset``
     - Hot reset with one cycle of link-down at the same offsets (20 trials)
   * - ``test_walk_sweep``
     - Link-down of one, two and three cycles and the hot reset at every
       sixth cycle from 2 to 218 after the first abort, in the four states
       of the later sub-requests, and both down events 2, 60 and 120 cycles
       after the first timeout answer. It runs in ``make regress`` only
   * - ``test_walk_timeout``
     - Trials 577 and 593 of ``test_walk_sweep``, numbered as in the sweep
       so that their reads sit at the same addresses: the hot reset 128
       cycles after the first abort with the long read's tags reserved, and
       5,200 idle cycles later the link-down 2 cycles after the first
       timeout answer. It runs in ``make regress`` only

``test_walk_hot_reset`` passes, with all four states in 38 s of wall-clock
time for about 34,400 cycles. ``test_walk_link_down`` failed in its second
trial, before and after the tracker change that clears the abort walks while
the originator is down (review finding R37). A link-down of A in cycle 5,675
only, 40 cycles after the first of the 64 aborts was taken on B and after
the last, is followed in cycle 5,676 by a CA answer with Byte Count 512 for
one of the old reads (requester 0208h, tag 6Ah), in the first cycle of the
new link. Runs with ``--keep-going`` over the offsets of the sweep, on the
tree before that change, found the same fault after link-downs of one cycle
with the later sub-requests complete (from 40 cycles on) or pending (from 32
cycles on), and of two cycles with them answered behind the abort (at 44,
74, 104, 134, 164 and 230 cycles). The hot reset never showed it in 34
offsets with the later sub-requests pending and 39 with them answered
behind. No new read was left unanswered in any of these runs. Those runs
read ``OCC_TAGS`` as soon as quiescence was reached, and after down events
within 40 cycles of the first abort 44 to 60 tags were still in use then,
all of them free when read again later. In ``test_walk_hot_reset``, which
waits the 512 cycles, every tag was free.

The second trial passes since ``mkb_tx`` withholds the beat that it placed
before it saw the down (review finding R40), and so do two-cycle link-downs at
44, 74, 104, 134, 164 and 230 cycles with the later sub-requests answered
behind the abort. ``test_walk_link_down`` then failed in its third trial, 80
cycles after the first abort, on a beat that the bridge offered in the cycle
in which ``link_up_a`` was low. That was a fault of the shim. The bench
raises the link again from its test coroutine, which runs after the inputs
of the cycle are driven, and the shim judged the beat of that cycle by its
link flag, which was already set for the next cycle. The shim now judges
each transmit beat by the ``link_up_x`` level driven in its cycle, so such a
beat counts as sent while the side is down. With that change, all 40 trials
of ``test_walk_link_down`` pass in 84 s and the 20 of ``test_walk_hot_reset``
pass, and both are off the known-failure list. ``test_walk_sweep`` passes
all 592 of its trials after aborts and fails in the first trial after
timeouts (a one-cycle link-down of A 2 cycles after the first timeout
answer), after 1,487 s of wall-clock time and about 927,000 cycles.
``CPL_UNEXP`` of B then reads 0 where the model counts 9, while every new
read gets its whole answer.

That was a fault of the scoreboard, not of the design. The number of a
trial places its reads, so trial 593 reads the addresses of trial 577,
whose long read left 11 cancelled sub-requests in the scoreboard's request
queue. Reads 61 to 63 of trial 593 are cut into sub-requests with the same
headers, and the scoreboard matched nine of their departures to the
cancelled entries. The completions of those nine then met entries of a read
whose timeout had long passed and were predicted as unexpected, while the
new reads, which all failed at their first sub-request, got the same CA
either way. The scoreboard now drops a cancelled sub-request once a later
one has left (see `Reference model and scoreboard`_), and the model check
in ``test_readmodel_unit.py`` that builds the case fails without that
change. ``test_walk_timeout`` replays the two trials. Without the change it
fails in trial 593 with ``CPL_UNEXP`` 0 against 9, and with it it passes in
29 s of wall-clock time for about 24,600 cycles. Trial 593 alone does not
show the fault, and neither do the two trials without the idle cycles
between them, because the cancelled entries then still belong to a read
that has not timed out and take the completions as an orphan's.

An earlier form of ``test_walk_timeout``, which replayed trials 556 to 598
with ``--keep-going``, also showed ``CPL_TIMEOUT`` of B reading 109
at the end where the model counted 79. Reads of A whose stamp had run out
when A went down can have failed by timeout before the down, and the
bridge counts them although their answers are discarded with A. The model
now leaves one count open for every such read (see `Reference model and
scoreboard`_).

With both changes ``test_walk_sweep`` passes all 598 trials in 2,305 s of
wall-clock time for about 1,016,600 cycles, with ``CPL_TIMEOUT`` of B
reading 118 where 92 were certain, and it is off the known-failure list.

The tests do not reach the fault of review finding R37. On a copy of the
tree before its fix (commit ``3d56b09``), ``test_walk_hot_reset`` passed
with all four states, and ``test_walk_link_down`` with ``--keep-going``
showed only the old answers on the new link, in trials 2, 5, 12, 15, 32 and
35 (40 and 160 cycles after the first abort), and left no new read
unanswered. The unit case ``tag_walker_down_race`` of ``mkb_tag`` covers
that fault.

Transmit framing across short downs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link-down or hot reset resets the framing of the data link layer, so a
transmit stream must start afresh on every link. The shim holds a framing
monitor for ``m_tx_a`` and ``m_tx_b`` (``TxFraming`` in
``dv/tb/stream.py``), which is on in every top-level test. It judges each
cycle by the ``link_up_x`` and ``hot_reset_x`` values that the bench drives.
A cycle with ``link_up_x`` low, and the cycle after a ``hot_reset_x`` pulse,
is down, and its beats are not judged. Every down starts a new link. The
monitor judges every offered beat, per half, and moves on only when ready
is high. A test fails on any of these:

- an end without a start on the current link,
- a start inside a TLP that is open on the current link,
- a first beat of a new link that continues or ends the TLP left open on
  the earlier link, or that carries neither a start nor an empty half 0
  ahead of a start in half 1,
- a beat that carries no start while no TLP is open.

The transmit collector keeps its own start and end check on the beats it
takes, and a beat that the monitor rejects is not passed to it. Note that
the collector ignores the transmit port from a hot reset pulse until the
next link up, while the monitor judges the link that follows the pulse.

``dv/tests/test_tx_framing.py`` opens a multi-beat TLP on the transmit port
of one side and takes that side down while the TLP has a chosen number of
beats out. Both functions run at an MPS and MRRS of 512 bytes, so a
512-byte write leaves as one TLP of 132 DWs over five beats, and a 512-byte
read is answered toward its requester in two completions of 256 bytes,
three beats each. The bridge cuts completions at min(MPS, 256 bytes), so no
completion on the transmit port carries more. Each trial uses one of these
kinds:

- write: three 512-byte writes from the other side. They either cut
  through, with the last ingress beat of the first one held 40 cycles, so
  its egress waits with ``valid`` low, or wait while the side's posted
  credits are held and then leave back to back.
- completion: three 512-byte reads from the side and one write toward it.

Two reads from the other side into the side's memory run alongside, and
``ready`` of the side is high in 75 % of the cycles until the cut. Once the
TLP has the chosen number of beats out, ``ready`` is held low until the side
is down, so the TLP stays open at that beat. The down is ``link_up_x`` low
for one, two or three cycles, or a ``hot_reset_x`` pulse with the link kept
up for 32 cycles and then dropped for six cycles for the relink. The host
then enumerates the function again, sets Memory Space and Bus Master
Enable, the MPS and MRRS, places BAR2 and opens it through ``XLAT2`` and
``WIN_CTRL``. The allow lists are not written again, because they survive a
down.

After every trial the bench checks the following:

- ``link_up_x`` and ``hot_reset_x`` were driven in exactly the planned
  cycles, and the down cut the planned TLP after the planned number of
  beats.
- ``PEER_DROP`` of the other side rose by the writes that were not
  delivered, less the one cut on the wire. A write whose first beat was
  taken while the side was down may be counted or not, because the
  specification leaves it open.
- At quiescence the scoreboard has seen every predicted TLP and nothing
  else, so no TLP and no answer of the old link left on the new one, and
  the reads of the other side toward the down side were answered.
- One write and one read each way are delivered and answered with data on
  the new link.

At the end the bench reads every counter and log and checks that every
receive credit has returned.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Trials
   * - ``test_tx_framing``
     - Every down at every beat offset of an open completion (1 and 2) and
       write (1 to 4), on A and on B. Writes cut through or are held in a
       checkerboard over down and offset (48 trials)
   * - ``test_tx_framing_swapped``
     - The 32 write trials with the other choice of cut-through or held
       credits. It runs in ``make regress`` only

Together the two tests cover all 80 trials, and both run in ``make regress``
only.

On the tree before review finding R41 both tests failed. Each of the 80
trials was also run as a test of its own with ``--keep-going``, and two
faults showed:

- After a link-down of one or two cycles, or a hot reset pulse, the bridge
  offered the end of the TLP left open at the down, with ``nullify`` set, in
  the second cycle after ``link_up_x`` fell or ``hot_reset_x`` was pulsed,
  which is a cycle of the new link. For example, a completion of 64 DWs
  started on ``m_tx_a`` in cycle 2,797 with one beat taken, ``ready`` was
  low in cycle 2,798, ``link_up_a`` was low in cycle 2,799 only, and in
  cycle 2,801 ``m_tx_a`` offered a beat with ``eop`` and ``nullify`` in
  half 0 and no start. This is review finding R41, and ``mkb_tx`` now
  abandons the open TLP at the down.
- When the TLP open at the down was a write that cut through, at one to
  three beats out, the bound check ``a_rd_stable`` of the posted buffer
  toward that side failed in the second down cycle, because ``mkb_tx``
  withdraws its waiting read request at its own down. The posted buffer
  keeps no state for a request that was not taken, so the withdrawal is
  allowed. ``a_rd_stable`` of ``mkb_pbuf`` now checks only a request that
  stays, and ``a_rd_stable`` of ``mkb_tx`` checks that a request is
  withdrawn only at a down.

The monitor also made ``test_pulse_across_answer`` fail before R41. In its
trial 26 a hot reset pulse of A met a completion on ``m_tx_a``, and its
nullified end was offered in the first cycle of the new link.

With both changes, ``test_tx_framing`` (190 s), ``test_tx_framing_swapped``
and ``test_pulse_across_answer`` (208 s) pass on this tree on seed 1,
three at a time with ``dv/run_top.py``.

Header parity tests of reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read record is corrupted through the injection port of the RAM model that
holds it: the read queue of ``mkb_split`` (``u_split_a2b.u_read.u_queue``
and ``u_split_b2a.u_read.u_queue``) for a read that waits for tags, and the
non-posted queue of ``mkb_order`` (``u_order_a.u_np.u_ram`` and
``u_order_b.u_np.u_ram``) for a sub-request that already holds its tag. The
bench watches the write port and requests the flip for the write that carries
the record, so the stored word is the corrupted one, and it checks that the
word was read after the flip. It finds the record by its header at the
position that the specification gives for each queue word.

To hold a read in the read queue, 256 one-DW reads that the peer leaves
unanswered first take every tag. A good read is queued ahead of the corrupted
one, because a read alone in an empty queue can bypass the RAM. To hold
sub-requests in the non-posted queue RAM, the NPH credits of the egress side
are withheld and two one-DW reads fill the register stage ahead of them. The bench then grants exactly
one NPH credit per sub-request that must leave, so a discarded sub-request
that was charged would keep the last one waiting. In completer-abort mode a
later step of an aborted read may still leave (a tag cancelled while its
sub-request leaves is treated as sent), so one more credit is granted for each
such step and the check is exact only for the other cases.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_parity_queued_read_a2b``, ``test_parity_queued_read_b2a``
     - Every tag is held, and a 256-byte read waits in the read queue between
       two good reads. From A one bit of the original tag in header DW1 is
       flipped (code word 2), and from B one bit of the translated address
       and one check bit of code word 3 (two code words). The read leaves
       with the right sub-request and completes with the right data like its
       neighbours, ``ECC_COR`` counts once on its ingress side with
       ``ECC_UNCOR`` and ``HDR_PARITY`` at 0, AER Corrected Internal Error is
       set there, and the occupancy registers read 0 and the credits are back
   * - ``test_uncorrectable_queued_read_a2b``,
       ``test_uncorrectable_queued_read_b2a``
     - As above with two bits flipped in one code word: two tag bits of DW1
       (code word 2) from A, and a bit of header DW3 and a check bit of the
       short code word 3 from B. No sub-request of the read leaves and it gets
       no completion until at least 3 us past its timeout, while its
       neighbours complete. ``ECC_UNCOR`` counts once on its ingress side with
       ``ECC_COR`` and ``HDR_PARITY`` at 0, AER Uncorrectable Internal Error
       is set there, the error logs stay empty, and the occupancy registers
       read 0 and every credit, NPH included, is back
   * - ``test_leak_a2b_abort``, ``test_leak_a2b_all_ones``,
       ``test_leak_b2a_abort``, ``test_leak_b2a_all_ones``
     - Eight one-DW reads are held on the link. Then, in the non-posted
       queue of the egress side: a tag bit of DW1 of a one-step read,
       chosen so that the wrong tag is that of a read on the link; an address
       bit of DW2 of the first step of a two-step read; and a tag bit of the
       second step of a two-step read. No corrupted sub-request leaves, no
       NPH credit is charged for it, each read gets exactly one completion
       set in the direction's mode before its timeout could have ended it,
       the reads on the link and those queued around the corrupted ones
       complete normally, ``HDR_PARITY`` counts once per discard on the
       ingress side with a valid ``ERR_LAST`` entry, and at quiescence the
       occupancy registers read 0, 256 reads take 256 distinct tags and the
       credits are back
   * - ``test_leak_double_fault``
     - DW1 and the tag copy of a one-step read both fail parity. The read is
       answered in completer-abort mode by its timeout, ``OCC_TAGS`` of A2B
       then shows one tag in use and nothing else, and ``rst_n`` clears it

Completion piece record tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Piece records are corrupted through the injection ports of the record store
(``u_cplbuf_a2b.u_out.u_rec_even`` and ``u_rec_odd``, and the same below
``u_cplbuf_b2a``). The bench watches the write ports of both RAMs, finds the
record of the chosen piece by its requester ID, tag, Byte Count and Lower
Address in copy 0, and requests the flip for the edge that writes it. It then
checks that the stored word is the corrupted one and that it was read after
the flip.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_piece_records_a2b``, ``test_piece_records_b2a``
     - 512-byte reads leave as two 256-byte pieces, and the record of the
       second piece gets: one bit in code word 1 of copy 0, one bit in each
       copy, one check bit of code word 2 of copy 1 (each corrected, piece
       unchanged, ``ECC_COR`` once); two bits in code word 1 of copy 0, and
       two bits in code word 2 of copy 1 with one bit in copy 0 (piece
       poisoned, ``ECC_UNCOR`` once); two bits in code word 1 of both copies
       (piece discarded, only the first piece arrives, ``ECC_UNCOR`` once).
       A read answered with UR by the peer has two bits flipped in copy 1 of
       its record and leaves as one unpoisoned UR. Errors are counted on the
       side where the completions entered. At quiescence the occupancy
       registers read 0, 256 reads take 256 distinct tags and the credits are
       back

AER tests
~~~~~~~~~

The bridge model takes the AER masks and severities at their reset values, so
a UR or CA of a non-posted request sets only Advisory Non-Fatal Error status
there. The AER tests keep their own model of every AER register and of the
error bits of Device Status.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_aer_status``
     - Malformed TLP, UR, CA, poisoned TLP, unexpected completion, receiver
       overflow and completion timeout each set their status bit, the First
       Error Pointer and the header log, and send no message by default
   * - ``test_aer_messages``
     - ERR_COR, ERR_NONFATAL and ERR_FATAL under each reporting enable,
       Unsupported Request Reporting Enable and SERR# Enable, with severity
       and mask changes
   * - ``test_aer_internal_errors``
     - Corrected and uncorrectable buffer errors, masked, unmasked and with
       SERR# Enable only
   * - ``test_aer_ur_ca_reporting``
     - A read that misses every window (advisory UR), a read from a
       requester off the allow list (advisory CA) and a BAR0 write of 3 DW
       (CA of a posted request), with the Advisory Non-Fatal mask set and
       clear, with and without Unsupported Request Reporting Enable, and with
       SERR# Enable alone. Device Status and Signaled Target Abort are checked
       against the rules directly. A UR made fatal is not advisory
   * - ``test_aer_sticky``
     - Status, masks, severity, pointer and header log keep their values
       across a link-down and a hot reset and are cleared by ``rst_n``
   * - ``test_aer_advisory``
     - On each side, a memory read that misses (UR), a read off the allow
       list (CA), a configuration read of function 1 (UR) and a BAR0 read of
       3 DW (CA) under the reset masks, with Advisory Non-Fatal unmasked and
       Correctable Error Reporting Enable with and without Unsupported Request
       Reporting Enable, with UR and CA masked, with SERR# Enable and the
       uncorrectable enables only, and with fatal severity. Posted UR and CA
       with the same settings are never advisory
   * - ``test_aer_ur_reporting``
     - Unsupported Request Reporting Enable resets to 0 and holds a 1. On
       each side, a posted UR under each combination of Non-Fatal Reporting
       Enable, Unsupported Request Reporting Enable and SERR# Enable, a posted
       CA, a fatal UR, and an advisory UR with Correctable Error Reporting
       Enable. Unsupported Request Detected stays set until it is written
       with 1
   * - ``test_aer_bar0_write_size``
     - On each side, BAR0 writes of 3 DW and of a misaligned QW are counted
       in ``BAR0_DROP`` and not in ``CA``, logged with code ``BAR0_DROP``,
       and set Completer Abort, the pointer and header log, Signaled Target
       Abort and Non-Fatal Error Detected. They are never advisory, send
       ERR_NONFATAL under Non-Fatal Reporting Enable or SERR# Enable, nothing
       when Completer Abort is masked and ERR_FATAL with fatal severity, and
       leave the scratchpads unchanged
   * - ``test_signaled_system_error``
     - On each side, ERR_FATAL and ERR_NONFATAL with SERR# Enable set and
       clear and the reporting enables set and clear, an ERR_COR, and a
       masked error. Signaled System Error is set only by the first two
       under SERR# Enable, is RW1C, and a write of 0 leaves it set

The tests of ``test_aer_gaps`` run their own AER model, which adds to that of
``test_aer`` the advisory rule, Unsupported Request Reporting Enable, the
error bits of Device Status and Signaled Target Abort. Every test reads the
AER registers, Device Status and the Status register after each request and
compares them with it, and counts the error messages of each kind. The MSI-X
error vector of an advisory error is not checked.

Signaled System Error (Status bit 14) follows the PCIe rule: a function sets
it when it sends ERR_FATAL or ERR_NONFATAL while SERR# Enable (Command bit
8) is set. The AER models set it whenever they raise one of those messages
under SERR# Enable, which is right only while SERR# Enable does not change
between the error and the message's handover to the transmit path, as in
these tests. The bridge model takes SERR# Enable when the message can be
handed over (see `Reference model and scoreboard`_), and
``test_status_bits`` checks that rule.
``test_signaled_system_error`` checks the bit on both sides:

- a posted CA (ERR_NONFATAL), a malformed write above the MPS (ERR_FATAL)
  and an advisory UR with Advisory Non-Fatal unmasked (ERR_COR under
  Correctable Error Reporting Enable), each with SERR# Enable clear and set
  and with every reporting enable clear and set. The bit must be set after
  the first two with SERR# Enable set, also without a reporting enable, and
  clear in every other case;
- a posted CA with Completer Abort masked and SERR# Enable set, which sends
  nothing and leaves the bit clear;
- writes of the Status register with 0 in both error bits, with 1 in
  Signaled Target Abort only, and with 1 in Signaled System Error, of which
  only the last clears the bit.

Before the bridge set the bit, the test failed at the first Status read
after a posted CA under SERR# Enable, and so did ``test_aer_ur_reporting``
and ``test_aer_bar0_write_size``, which read the Status register after such
messages. On this tree all three pass, in 39 s, 33 s and 23 s of wall-clock
time with two jobs on the loaded machine.

Errors of old-link writes
~~~~~~~~~~~~~~~~~~~~~~~~~

The error of a posted write that is dropped for UR or CA, or forwarded with
EP set, is raised when ``mkb_split`` takes the write from the posted buffer.
``test_old_link_errors`` holds the write there while side A goes down. B
withholds its posted header credits, and A sends sixteen 32-byte writes
toward B, which fill the posted queue of B, then a 256-byte write, a
poisoned 64-byte write, a 16-byte write from a requester off the allow list
(CA), a 16-byte write that misses every BAR (UR) and a good 16-byte write.
Note that a write is taken as it moves on toward the posted queue of B, not
when it leaves on the link. Without the writes ahead, the errors were
raised about 20 cycles after the writes arrived, while B still withheld its
credits. The old host has every reporting enable and SERR# Enable set, so an
error raised before the down event would send a message. Each test runs two
rounds, one with a hot reset pulse of A followed 200 cycles later by a
link-down, and one with a link-down of 2,048 cycles. A is then enumerated
again, and its new host sets every reporting enable, SERR# Enable, clears
both AER mask registers, sets Bus Master Enable and enables the MSI-X error
vector.

The tests read the AER registers, Device Status and the Status register of
function A with raw configuration reads whose answers go to the test, not to
the scoreboard, and compare them with the AER model of ``test_aer_gaps``. The
tests add to that model the function reset of Device Status and Signaled
Target Abort. Error messages are taken off A's stream, also while the shim
decodes nothing there, and so are the writes to the error vector's address.
The counters ``UR``, ``CA`` and ``RX_POISONED`` of A must each rise by one,
and the APB error logs of A must hold the CA write as first and the UR write
as last entry. Every forwarded write must reach B, the poisoned one with EP
set. Each round ends with an unexpected completion on A's new link, which
must send ERR_NONFATAL and the error-vector write, so that the reporting
paths of the new link are known to work.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_late_old_error_after_reset``
     - B grants its credits only after the new host's setup, so the three
       errors are raised after function A was reset. They are counted and
       logged, but the AER status, First Error Pointer, header log, Device
       Status and Status of function A keep their values, and no error
       message and no error-vector write leave on A
   * - ``test_early_old_error_before_reset``
     - Twelve lookup-table HI writes queued behind the old writes and APB
       reads on both ports keep the flush of A's old link going, and B grants
       its credits in the second cycle in which A is down. APB reads of
       ``WIN_CTRL`` of A must show the old link's value in an access that
       starts at least 8 cycles after the last old write left on B, so the
       errors were raised before the function reset. The sticky AER status,
       pointer and header log then hold the three errors under the old masks,
       Device Status and Status are clear after the function reset, and no
       error message or error-vector write leaves on A from the first old
       write on

Both tests simulate about 10,700 cycles on seed 1 and took 58 s to 92 s of
wall-clock time each on a loaded 8-core machine. On this tree
``test_early_old_error_before_reset`` passes, with ``WIN_CTRL`` still read
as open 45 and 51 cycles after the last old write left. The flush ended
about 85 cycles after the down event. ``test_late_old_error_after_reset``
passes since the posted buffer flags the records that wait through a
function reset. Before that change, after the late writes had left, function
A read Uncorrectable Error Status 00109000h (Poisoned TLP, Completer Abort
and Unsupported Request), First Error Pointer 12, Device Status 0Ah
(Non-Fatal Error and Unsupported Request Detected) and Status 8810h
(Detected Parity Error and Signaled Target Abort), and A sent two
ERR_NONFATAL messages and two error-vector writes on its new link in each
round, while the counters and error logs matched.

Status register tests
~~~~~~~~~~~~~~~~~~~~~

``test_status_bits`` reads the Status register through the root complexes,
so the scoreboard compares every bit with the bridge model, and each case
also checks that the model gives the bit that the specification's rule
gives.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_detected_parity_error``
     - On side A, a poisoned write through BAR2, a poisoned BAR0 write and a
       poisoned configuration write each set Detected Parity Error, and a
       write of 1 clears it. A nullified poisoned write and a good write
       leave it clear. A read from A answered by B with a poisoned
       completion sets the bit of function B and not that of A, which gets
       the poisoned piece
   * - ``test_system_error_sampling``
     - On each side, 24 writes from the other side wait behind withheld
       posted credits, so that the posted queue toward the side is full.
       An unexpected completion then raises ERR_NONFATAL, which is handed
       to the transmit path at once and waits there, and SERR# Enable is
       changed 100 cycles later, before the credits are released. Signaled
       System Error must follow SERR# Enable as it read at the error: clear
       when ERR_NONFATAL was raised under Non-Fatal Reporting Enable with
       SERR# Enable clear and SERR# Enable was then set, and set when it
       was raised under SERR# Enable alone and SERR# Enable was then
       cleared. A third round keeps SERR# Enable set. In a fourth round,
       with both reporting enables set and SERR# Enable clear, an
       unexpected completion raises ERR_NONFATAL and, 100 cycles later, a
       write of twice the MPS raises ERR_FATAL, which waits behind it.
       SERR# Enable is set while both wait, so ERR_FATAL, which is handed
       over when ERR_NONFATAL enters the posted queue, must set the bit.
       Exactly one message of each kind raised must leave in each round

Both tests pass on this tree, ``test_detected_parity_error`` in 7 s and
``test_system_error_sampling`` in 14 s of wall-clock time with two jobs
(``dv/run_top.py --jobs 2`` with both named). In each round the model must
also give the value that the rule gives. The fourth round tells the rule
apart from sampling at each message's own error, but not from sampling
when each message enters the posted queue, which the first two rounds
rule out. A change of SERR# Enable after ERR_NONFATAL has entered the
posted queue and before ERR_FATAL does is not checked, because the model
cannot tell when ERR_NONFATAL entered. With this model the top-level suite
without the tests of ``dv/regress_only.txt`` (``dv/run_top.py --skip-list
dv/regress_only.txt --jobs 2``, without counting) passes all 126 tests in
18 minutes of wall-clock time.

Before the bridge kept poisoned BAR0 writes out of the error logs,
``test_detected_parity_error`` showed the bit as the model predicts it in
every case, but failed at the end, when the bench reads the error logs:
side A's first log held the poisoned BAR0 write with code ``RX_POISONED``
(0000000Eh), where the model expects the UR of the poisoned configuration
write. ``test_system_error_sampling`` was first written to an earlier
statement of the rule, under which SERR# Enable was taken when the message
entered the posted queue, and failed its first two rounds on both sides.
In each, the ERR_NONFATAL left about 20 cycles after the credits were
released, 220 cycles after the error, and Signaled System Error read as
SERR# Enable was at the error. The specification now states the rule that
the bridge follows, and the model and the test were changed to it.

On the tree before those two changes, the top-level suite without the
tests of ``dv/regress_only.txt`` (``dv/run_top.py --skip-list
dv/regress_only.txt --jobs 1``, without counting) passed 124 tests and
failed only the two Status register tests, then listed as known failures.
``make soak SOAK_SEEDS="1 2 3" BUILD=build`` then passed on all three
seeds, ``test_soak`` in 183 s, 194 s and 243 s of wall-clock time for
102,079, 110,989 and 114,094 cycles and ``test_contain_random`` in 63 s,
58 s and 91 s, with 31 of 31 functional bins hit.

Doorbell, MSI-X and lookup-table tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model keeps doorbells, masks, scratchpads, the vector map, the MSI-X
table and the PBA of each function, and the scoreboard checks every MSI-X
write at the receiving side's transmit stream (address, data, requester ID,
format, TC and attributes) and that no earlier posted write of the ringing
side arrives after it.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it checks
   * - ``test_scratchpads``
     - Own and peer scratchpads through BAR0 and APB, partial strobes, and
       both hosts writing one scratchpad
   * - ``test_doorbell_msix``
     - A ring from each side, remapped bits, two bits on one vector and a
       ring over APB, each with its MSI-X write
   * - ``test_masked_vector``
     - A masked vector sets its pending bit and sends one write on unmask,
       and clearing ``DB_MASK`` with the status bit set raises the vector
   * - ``test_function_mask_and_enable``
     - Function Mask holds vectors pending, and MSI-X Enable clear drops a
       raised vector and keeps the PBA
   * - ``test_bus_master_enable``
     - Bus Master Enable clear leaves a vector pending, and setting it sends
       the write
   * - ``test_msix_before_bus_master``
     - B comes back from a link-down with Memory Space Enable and MSI-X
       enabled but Bus Master Enable clear. A doorbell from A and a hot
       reset of A raise vectors of B. For 300 cycles after A is set up
       again no MSI-X write may reach host B, and B's PBA must show the
       peer-link and doorbell vectors. Setting Bus Master Enable must send
       each of them once to host B and the peer-link vector once to host A.
       The usable monitor runs throughout.
       Specification: Doorbells, scratchpads and MSI-X, Side states
   * - ``test_doorbell_race``
     - A set and a clear meet on one ``DB_STATUS`` from host and APB pairs on
       both sides, both orders are seen and no bit is lost
   * - ``test_msix_after_posted``
     - The MSI-X write of a doorbell arrives after 40 held writes and after
       writes under backpressure
   * - ``test_vector_raised_twice``
     - A vector raised while its write waits in the editor sends a second
       write, and a third raise merges into that second write
   * - ``test_peer_link_vector``, ``test_error_vector``
     - The peer-link vector on link-down, hot reset, link up and Bus Master
       Enable, and the error vector on a UR, once per status bit
   * - ``test_msix_reset_on_link_down``
     - Doorbells, scratchpads, the vector map, the table and the PBA reset on
       a link-down and a hot reset of their side
   * - ``test_msix_table_qw``
     - QW writes and reads of the table and the PBA, and writes sent from
       QW-written values with 3-DW and 4-DW addresses
   * - ``test_msix_requeue_bus_master``, ``test_msix_requeue_d3hot``
     - Host B rings doorbell bits 0 to 9 of function A, 40 cycles apart,
       while A's partner offers 8 posted header credits, so the writes of
       vectors 8 and 9 wait. 200 cycles after the last doorbell, A's host
       clears Bus Master Enable or moves the function to D3hot, and 100
       cycles later makes it usable again. Vectors 0 to 7 must arrive
       before the credits return, all ten after, the two that waited only
       once A is usable again, and A's PBA must read 0 over BAR0 and APB at
       the end. While A is out of use its PBA is read and checked against
       the model, and it may show only the vectors of waiting writes
   * - ``test_msix_requeue_sweep``
     - Seven such trials, Bus Master Enable and D3hot in turn, with the stop
       drawn in each 50-cycle span from 0 to 350 cycles after the doorbell
       of bit 8 was taken
   * - ``test_lut_rewrite``
     - A lookup-table entry rewritten LO then HI and by an aligned QW from the
       same host while writes hit it (strictly old, then new), and over APB
       during a stream (old before new, never a mix)

``test_posted_random`` also forwards writes and reads through the
lookup-table window. The three tests of ``test_msix_requeue`` run the
usable monitor throughout and pass on seed 1. On the tree at commit
``ee2c0a7``, before discarded MSI-X writes were handed back,
``test_msix_requeue_bus_master`` and ``test_msix_requeue_d3hot`` failed
with 9 of the 10 writes at host A and the write of vector 8 lost.

An MSI-X write that ``mkb_order`` discards at the posted head toward a side
that is up but not usable is handed back to ``mkb_db`` of that function
(``m_msi_return_valid``, ``m_msi_return_vector`` and
``m_msi_return_fenced``), which raises the vector again. The vector and the
fenced flag travel in the upper inline DW of the queue record
(``MKB_Q_MSI_VECTOR`` and ``MKB_Q_MSI_FENCED``). The unit testbenches check
each step:

- ``mkb_edit`` checks the vector and fenced flag of every MSI-X queue
  record against the values it was given.
- ``mkb_order`` queues two MSI-X writes while the side is not usable, one
  for vector 21 fenced and one for vector 6 unfenced, and expects both
  handed back in order with their fields. In a second phase the side goes
  down while two MSI-X writes wait for posted credits, and neither may
  leave or be handed back. Under random traffic each hand-back must be the
  next queued MSI-X write with a good header, discarded outside a flush
  toward a side that is not usable, and the run must see more than ten.
- ``mkb_db`` hands writes back while Bus Master Enable is clear, in D3hot,
  on a function that can send at once, with MSI-X Enable clear and during a
  down, and checks the PBA and every MSI-X write against its model. The
  random phases hand back writes at random, and the run must see more than
  50 hand-backs, more than 20 of them held and more than 5 dropped while
  MSI-X is disabled.

Soak test
~~~~~~~~~

``test_soak`` (``dv/tests/test_soak.py``, steps in ``dv/tb/soak.py``) runs
everything at once on both sides, in rounds. Both functions map 40 random
lookup-table segments over APB and leave the rest invalid, enable
ID-based Ordering for requests and completions, and program four MSI-X
vectors. Side A runs at MPS 512 and MRRS 256, side B at MPS 256 and MRRS 512,
``CPL_TIMEOUT`` and ``QUARANTINE`` are 10 us, and every transmit credit type
is finite with a small window (16 PH, 256 PD, 8 NPH, 16 CPLH and 128 CPLD).
Each round does the following:

- picks a random ``CPL_MODE``;
- sends a slow 256-byte write that cuts through, with its last beat held
  60 cycles, and a double-bit error written into its second ring line each
  time that line is written;
- floods one side for 400 cycles: 70 writes toward a peer that withholds PH
  returns (256 bytes in odd rounds, so that PD runs out, and 16 bytes in even
  rounds, so that PH runs out), 40 BAR0 reads and four 1 KiB reads whose
  completions wait for CPLH and CPLD, and reads from the peer with Relaxed
  Ordering or ID-based Ordering whose completions may pass the held writes;
- sends reads of 1 byte to 4 KiB (zero-length and partial byte enables
  included) and writes of 0 bytes to the MPS through all three windows from
  three requester IDs on both sides, with random TC, Relaxed Ordering, No
  Snoop and ID-based Ordering, a few writes to unmapped segments (some
  sharing a beat with a short good write), a few reads from a requester on no
  allow list, and doorbells;
- lets the root complexes answer the sub-requests with completions delayed by
  up to 300 cycles, reordered across tags and cut at 64 bytes (A) and
  128 bytes (B), and lets a fault peer take 8 % of them and answer with UR,
  CA, CRS, poisoned data, a stray completion ahead of the data, nothing
  (so the read times out), or data aimed at the read's timeout;
- injects four errors drawn from single- and double-bit errors in the posted
  buffer ring and the completion buffer columns of both directions, each
  into the next word written in that RAM, once it is stored;
- flips one or two bits of one code word of the next piece record written
  in either direction (``u_cplbuf_a2b.u_out.u_rec_even`` and ``u_rec_odd``,
  and the same below ``u_cplbuf_b2a``), sometimes with one more bit in the
  other copy, at the edge that writes it;
- withholds the returns of one transmit credit type on one side at a time
  (the limit is never lowered) and rewrites two lookup-table entries over APB
  while writes hit their segments;
- takes a random side down (link-down or hot reset) under traffic, relinks
  it after 2,048 cycles and restores its windows, IDO and MSI-X state.

A double-bit error may reach every write queued in that buffer direction and
every read open in that completion buffer direction during the next 16
cycles. The scoreboard accepts each of them either exactly as predicted, or
poisoned (header and size compared), or, for writes, nullified. It never
accepts wrong data without EP. At the end, a direction whose marked writes
arrived poisoned or nullified must have counted ``ECC_UNCOR`` on its ingress
side, and one whose pieces arrived poisoned on the completer side.
``ECC_COR`` and ``ECC_UNCOR`` are counted once per line read, so their exact
values are open. A side may count them only after errors were injected into
a buffer whose errors it counts, and the model then takes the values read.
A piece of a split write that a buffer error nullifies ends only that
piece, because every piece is a TLP with its own header, so the later pieces
of the write are still expected and compared.

A piece record holds the requester ID, tag, Byte Count and Lower Address of
its piece, so the bench knows which piece an injected record error reaches
and the scoreboard expects that piece as the specification gives it under
Piece records. After a single-bit error the piece arrives unchanged and
``ECC_COR`` counts one. After a double-bit error in one copy the piece
arrives poisoned when it has data, and unchanged when it has none, and
``ECC_UNCOR`` counts one. Both are counted on the side where the completion
entered, as the piece arrives, and a piece whose requester side went down
before it left is counted nowhere. Record errors draw from a random
generator of their own, so the rest of a seed's stimulus is the same as
without them.

A lookup-table rewrite over APB is ordered against the TLPs of a side only
by the register arbiter. The model numbers the values of each entry by
generation and lets a write that arrives within 64 cycles of a rewrite use
the value before or after it. The writes of one side must use
non-decreasing generations in ingress order, and all pieces of a write must
use the same one.

At quiescence the test checks that every read ended in exactly one
completion set with whole byte counts in address order (unless its own side
went down), every write arrived in order or was counted as dropped, every
counter and log matches the model within the open ranges described here and
under `Reference model and scoreboard`_, both partners hold the maximum of every
receive credit type again, and ``OCC_TAGS``, ``OCC_QUEUES`` and ``OCC_PBUF``
read 0 once quarantined tags have had two periods to free.

The error vector is parked on a masked vector in the soak, because the model
predicts a completion timeout only when its answer window closes, while the
bridge raises the vector when the read fails. Errors go only into RAM models
whose width is a multiple of the 72-bit SECDED word, and into the piece
record store, whose words hold two copies of two code words each. The
soak injects no error into the tracker's context RAMs, which
``test_tracker_context_errors`` covers.

The soak runs two rounds on stimulus seed 1 in CI (``test_soak``).
``make regress`` also runs it on seed 2 (``test_soak_seed_2``, where a ring
error in the first round nullifies the first piece of a split write), and
``test_contain_random`` on stimulus seed 10 (``test_contain_random_seed_10``).
``make soak`` runs ``test_soak`` with eight rounds and
``test_contain_random``, which always takes the sides down six times, on
seeds 1 to 12 (``SOAK_SEEDS`` and ``SOAK_ROUNDS`` override them). It runs
them without the known-failure list, so that every failure counts, keeps
each seed's run folders in ``build/soak/seed<N>`` and ends with the merged
functional coverage.

``test_soak_cases`` holds directed cases taken from the soak. The replays
run in ``make regress`` only.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it checks
   * - ``test_requester_down_after_reads_complete``
     - A's link goes down while the completions of three-step reads from A
       wait for CPLH toward A, with 0, 1 or 2 pieces let through. After the
       relink 300 reads take the tags again and ``OCC_TAGS`` reads 0
   * - ``test_first_line_double_error``
     - A 512-byte write toward B gets two bits flipped in its payload DW 0
       as the first ring line is written, once while B withholds posted
       credits so that the write is stored, and once as a cut-through write
       with its last beat held 60 cycles. The write must arrive poisoned
       with its full payload and must not be nullified, because the first
       line is read before the header leaves. ``ECC_UNCOR`` of A counts one
       per write, and eight good writes follow
   * - ``test_soak_seed_1_round_6``
     - Replay of soak rounds 1 to 6 on stimulus seed 1, which ends at the
       A2B tracker checker (see `Soak results`_)
   * - ``test_soak_seed_4_round_3``
     - Replay of soak rounds 1 to 3 on stimulus seed 4, in which a complete
       tag is freed by the abort of its read and reused about 1,200 cycles
       later. It stopped at the tag reuse check of the scoreboard until the
       model fault was fixed (see `Soak results`_)
   * - ``test_soak_seed_8_round_8``
     - Replay of all eight soak rounds on stimulus seed 8, which ends at the
       final check of ``PEER_DROP`` on side B (see `Soak results`_)
   * - ``test_soak_seed_6_round_7``
     - Replay of soak rounds 1 to 7 on stimulus seed 6, which ends at the
       A2B tracker checker (see `Soak results`_)
   * - ``test_soak_seed_10_round_2``
     - Replay of soak rounds 1 and 2 on stimulus seed 10, which ends at the
       A2B tracker checker (see `Soak results`_). It is the shortest case of
       the fault of seed 1
   * - ``test_soak_seed_15_round_2``
     - Replay of soak rounds 1 and 2 on stimulus seed 15, in which a
       completion meets its read's timeout behind the sub-request that the
       abort names. It stopped at the tag reuse check of the scoreboard
       until the model fault was fixed (see `Soak results`_)
   * - ``test_soak_seed_18_round_8``
     - Replay of all eight soak rounds on stimulus seed 18, which ended at
       the final check of ``RX_MALFORMED`` on side B until the stimulus
       followed the MPS in force (see `Soak results`_)
   * - ``test_soak_seed_9_round_1``
     - Replay of the first round on seed 9. Its random stream no longer
       takes side A down on this tree, and it passes

Soak results
~~~~~~~~~~~~

The first table gives ``make soak`` for seeds 1 to 24 on the tree before
the changes named below, with eight rounds of ``test_soak``. Seeds 13 to 24
are beyond the default list of the
target and were given in ``SOAK_SEEDS``. The odd seeds ran in one build
folder and the even seeds in another, for example::

   SOAK_SEEDS="1 3 5 7 9 11 13 15" make soak BUILD=build-soak1

Each folder was pinned to one core of a shared 8-core machine whose load
average was 8 to 10, and the two tests of a seed ran one after the other.
The build of ``mkb_top`` took about 13 minutes per folder. Each time is the
wall-clock time of the test, and the cycles are the simulated clock cycles
of ``test_soak``. The target runs without ``--keep-going``, so a test stops
at its first mismatch.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 10 22 10

   * - Seed
     - ``test_soak``
     - Cycles
     - Time (s)
     - ``test_contain_random``
     - Time (s)
   * - 1
     - passed
     - 102,079
     - 179
     - passed
     - 53
   * - 2
     - passed
     - 110,989
     - 204
     - passed
     - 47
   * - 3
     - passed
     - 111,545
     - 159
     - passed
     - 44
   * - 4
     - passed
     - 107,513
     - 157
     - passed
     - 52
   * - 5
     - passed
     - 113,099
     - 180
     - passed
     - 40
   * - 6
     - passed
     - 116,915
     - 168
     - passed
     - 54
   * - 7
     - passed
     - 112,706
     - 166
     - passed
     - 37
   * - 8
     - passed
     - 113,832
     - 134
     - passed
     - 47
   * - 9
     - passed
     - 118,978
     - 171
     - passed
     - 55
   * - 10
     - passed
     - 113,342
     - 196
     - passed
     - 49
   * - 11
     - passed
     - 115,662
     - 209
     - passed
     - 45
   * - 12
     - passed
     - 107,996
     - 192
     - passed
     - 40
   * - 13
     - passed
     - 114,336
     - 158
     - passed
     - 42
   * - 14
     - passed
     - 119,485
     - 181
     - passed
     - 53
   * - 15
     - passed
     - 116,657
     - 191
     - passed
     - 37
   * - 16
     - passed
     - 112,282
     - 148
     - passed
     - 44
   * - 17
     - passed
     - 113,335
     - 180
     - passed
     - 43
   * - 18
     - failed
     - 110,128
     - 175
     - passed
     - 47
   * - 19
     - passed
     - 119,731
     - 133
     - passed
     - 40
   * - 20
     - passed
     - 112,281
     - 129
     - passed
     - 38
   * - 21
     - passed
     - 108,754
     - 141
     - passed
     - 39
   * - 22
     - passed
     - 119,768
     - 158
     - passed
     - 40
   * - 23
     - passed
     - 121,910
     - 158
     - passed
     - 43
   * - 24
     - passed
     - 104,638
     - 141
     - passed
     - 41

Every seed but 18 passes both tests, and the merged functional coverage of
the odd seeds and of the even seeds hits 31 of 31 bins.

Seeds 29 to 40, on which no change had been tuned, were run later with
``make soak`` on commit ``e139578``, which adds to the tree of seeds 1 to 24
the tracker change that clears the abort walks while the originator is down,
the bridge's Signaled System Error and the soak stimulus that follows the
MPS in force. The odd seeds ran in the build folder
``build`` and the even seeds in ``build/soak2``, each with one job::

   MKB_JOBS=1 make soak BUILD=build SOAK_SEEDS="29 31 33 35 37 39"
   MKB_JOBS=1 make soak BUILD=build/soak2 VENV=build/venv SOAK_SEEDS="30 32 34 36 38 40"

The even seeds started at 23:46 UTC, after a full build of ``mkb_top`` in
their folder, and ended at 00:25 UTC. The odd seeds started at 23:51 UTC and
ended at 00:20 UTC. The machine was shared with other work at a load average
of about 20 at the start, which fell later, so the times are upper bounds.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 10 22 10

   * - Seed
     - ``test_soak``
     - Cycles
     - Time (s)
     - ``test_contain_random``
     - Time (s)
   * - 29
     - passed
     - 102,329
     - 304
     - passed
     - 92
   * - 30
     - passed
     - 113,585
     - 266
     - passed
     - 80
   * - 31
     - passed
     - 115,915
     - 256
     - passed
     - 73
   * - 32
     - passed
     - 125,257
     - 197
     - passed
     - 39
   * - 33
     - passed
     - 113,064
     - 246
     - passed
     - 72
   * - 34
     - passed
     - 112,114
     - 129
     - passed
     - 43
   * - 35
     - passed
     - 115,131
     - 223
     - passed
     - 55
   * - 36
     - passed
     - 123,312
     - 199
     - passed
     - 31
   * - 37
     - passed
     - 120,535
     - 150
     - passed
     - 36
   * - 38
     - passed
     - 111,790
     - 111
     - passed
     - 30
   * - 39
     - passed
     - 111,080
     - 187
     - passed
     - 41
   * - 40
     - passed
     - 106,917
     - 106
     - passed
     - 37

Every seed passes both tests, and the merged functional coverage of each
folder hits 31 of 31 bins. No replay was added and no line was added to
``dv/known_failures.txt`` or ``dv/regress_only.txt`` for these seeds.

Seeds 1 to 24 were then run again on the final tree, with the tracker's
per-entry step logic and the transmit fix of review finding R40, as two
runs of twelve seeds side by side in their own build folders, on a machine
shared with a layout and a CI run::

   MKB_JOBS=1 make soak BUILD=build SOAK_SEEDS="1 3 5 ... 23"
   MKB_JOBS=1 make soak BUILD=build/soak2 VENV=build/venv2 SOAK_SEEDS="2 4 6 ... 24"

Every seed passes both tests. ``test_soak`` took 167 s to 233 s and
``test_contain_random`` 46 s to 62 s per seed, and the two runs took about
an hour each with their builds. The merged functional coverage of each run
hits 31 of 31 bins.

Seed 18 fails ``test_soak`` at the final counter check: ``RX_MALFORMED`` of
side B reads 2 where the model predicts 0. After the relink of B in round
8, the host of B writes Device Control in cycle 91,007 to raise its MPS from
the reset value of 128 bytes to 256 bytes, and its stimulus sends two
256-byte writes to addresses that hit no BAR in cycles 91,010 and 91,013,
before that configuration write has completed. The model applies the new
MPS from the arrival of the configuration write and predicts two URs. The
bridge drops both writes as malformed, and a run with ``--keep-going``
reads ``UR`` of B two below the model, which fits. The writes came from the
lookup-table rewrites, which run beside the relink and sized each write by
the model's MPS. The specification lets a TLP received while the Device
Control write is in flight be checked against either value, so this was a
fault of the stimulus and the model, not of the design. The same run also
read ``CPL_UNEXP`` of B as 17 where the model predicted 14.

The stimulus now sizes every write and every completion of the fault peer
by the lower of the MPS before and after each Device Control write whose
completion has not yet left toward the host, and a host's root complex takes
a larger MPS only once its own write has completed. The model keeps the
values of such writes until their completion leaves, and it fails the test
with its own message when a TLP with a payload between the two values
arrives meanwhile, because the outcome of its check is open. On this tree,
``test_soak_seed_18_round_8`` passes in 167 s of wall-clock time (266,710 ns
of simulated time), and ``test_soak`` and ``test_soak_seed_2`` pass in 74 s
and 64 s, all run with ``dv/run_top.py --jobs 2`` on the loaded machine.

A first pass over seeds 1 to 16, before the model fix below, gave the
same result for every seed but 15, whose ``test_soak`` stopped in round 2
at the tag reuse check of the scoreboard. Seed 15 was a fault of the
reference model. In round 1, in completer-abort mode, a 3,950-byte read from
B (header ``206003dc 1f004efc 00000030 00b56090``) arrives in cycle 11,743
and is cut into 16 sub-requests. Sub-request 7 (tag 19) never gets a
completion. The only completion of sub-request 10 (tag 6, header
``4a000040 00080100 01000600``) enters on A in cycle 15,830, 10 cycles
before the earliest cycle at which the read can fail. The CA answer that
reaches B in cycle 15,928 carries Byte Count 2,176, so it names
sub-request 7. Tag 6 leaves on A again in cycle 16,991. The model took the
CA as the loss of the contested completion and expected tag 6 in quarantine
until cycle 19,743 and one more ``CPL_UNEXP`` on A. A two-round run with
``--keep-going`` read ``CPL_UNEXP`` of A as 4 where the model predicted 5,
and every other counter and log matched, so the bridge took the completion
and freed the tag when the read was aborted.

By the specification the sweep fails each tag on its own visit, the abort
of a read frees its complete tags at once, and an orphan is freed at its
last byte. A CA that names an earlier sub-request therefore does not show
whether a contested completion of a later one was taken (tag freed at
once, nothing counted) or found its tag already failed (tag quarantined,
Unexpected Completion counted and logged). The model now frees such a tag
at once, lets ``CPL_UNEXP`` on the side where the completion entered read
one more, and lets its log entry appear or not. It keeps the AER status and
error vector of the taken case. ``test_soak_seed_15_round_2`` replays the
case in about 36,000 cycles and passes (67 s).

Seed 8 failed ``test_soak`` on the tree before review finding R36 was fixed.
``PEER_DROP`` of side B read 323 where the model predicts 328, because
writes that ``mkb_tx`` had taken toward A but not yet started on the link
were discarded at A's link-down without a count. ``test_soak_seed_8_round_8``
replays it with the same counts and passes with the fix, and so does seed 8
in the table.

An earlier pass, on the tree before the tracker's hot-reset change and the
port checker fix described after it, failed on the seeds below. Each failure
has a replay in ``test_soak_cases``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Seed
     - Failure
   * - 1
     - Round 6 takes side A down by a hot reset while reads from A are in
       flight, and relinks it 2,048 cycles later. About 3,600 cycles after
       the pulse, once A is enumerated again, the port checker of the A2B
       tracker stops the simulator (``a_alloc_owed``: tag 16 handed out
       while it owes a record). ``test_soak_seed_1_round_6`` reproduces it
   * - 4
     - In round 2, in completer-abort mode, the last 64-byte completion of the sixth
       sub-request of a 3,328-byte read from B enters on A 26 cycles before
       the read can time out by the bound that the model uses (its arrival
       plus 10 us). An earlier sub-request times out, and the CA answer to B
       aborts the read. Early in round 3, about 1,200 cycles after that
       answer and 5,500 cycles after the read arrived, the same tag leaves on
       A for another read, and the scoreboard stopped the test at its tag
       reuse check. It was a fault of the model, described below.
       ``test_soak_seed_4_round_3`` reproduces the case
   * - 6
     - Round 7 takes side A down by a hot reset while reads from A are in
       flight. About 5,100 cycles after the pulse the port checker of the
       A2B tracker stops the simulator (``a_record_due``: the record of tag
       72 is overdue and none is offered). ``test_soak_seed_6_round_7``
       replays it
   * - 10
     - Round 2 takes side A down by a hot reset while reads from A are in
       flight. About 5,000 cycles after the pulse the A2B tracker checker
       stops the simulator at ``a_alloc_owed`` for tag 0, as on seed 1.
       ``test_soak_seed_10_round_2`` replays it in about 25,000 cycles
   * - 11
     - All eight rounds run and every counter of both sides matches the
       model at the end, but the first error log of side B (``ERR_FIRST``,
       300h) reads event 5 (CA) where the model predicted event 4 (UR). It
       was a fault of the model, described below, and it shows already in
       the first round

The replays of seeds 1, 6 and 10 were run on an earlier state of this tree
(``dv/run_top.py --known-failures /dev/null`` with the four replays, seed
1), and they pass. The replay of seed 4 passes since the model fault below
was fixed:

- Seeds 1 and 10 stopped on a fault of the tracker port checker. A read of
  side A whose tags were still being allocated at the hot reset went on
  allocating its last sub-requests after A was up again, and the tracker
  cancelled each one and freed it without a record, as it must for a read of
  the old link. Since review finding R34 the splitter discards such a read in
  the first cycle of down instead. The checker exempted only allocations while A was down and
  in the two cycles after. It now exempts every later sub-request of a read
  whose first sub-request was allocated on an earlier link. The same fault
  made the all-ones storm of the ``mkb_tag`` unit testbench fail on seeds 4
  to 8, and on seed 2 once a new directed step had shifted its timing. Seeds
  1 to 8 pass with the fixed checker (``scripts/run_units.sh build/unit
  "1 2 3 4 5" mkb_tag`` and ``"6 7 8"``).
- Seed 6 passes since the tracker counts the cycle after an originator
  link-down as down for allocations and emitter records.
- Seed 4 was a fault of the reference model. The read's chain is in
  completer-abort mode, not in all-ones mode. The contested completion is
  accepted, so its tag has all its bytes, and when an earlier sub-request
  of the read times out, the abort frees that complete tag at once, as the
  specification requires. The model read the abort as the loss of the
  completion and expected the tag in quarantine and a ``CPL_UNEXP`` that
  the design rightly never raises. The completion entered 123 cycles before
  the earliest cycle at which the read could fail, so the model now takes
  it as won (see `Reference model and scoreboard`_). The replay passes
  (487 s) and has left ``dv/known_failures.txt``.
- Seed 11 was a fault of the reference model as well. In round 1 a 16-byte
  write from B to an unmapped lookup-table segment (header ``40300004
  1f0000ff c01a40a4``) arrives in cycle 5,177 behind writes that are still
  queued toward A, and a 2-DW read from requester 0300h, which is on no
  allow list (``00000002 030040ff c0117700``), arrives in cycle 5,181. The
  bridge logs the read's CA at translation and the write's UR when the
  write is taken from the posted buffer, as the specification requires
  for a dropped posted write, so the CA is rightly the first entry. The model
  logged the UR on arrival. It now accepts either entry until the writes
  ahead have left, and a one-round run of seed 11 passes and logs the CA
  it took.

The faults seen on the tree before the hot reset and tracker fixes came out
as follows in the pass:

- ``a_record_due`` (seeds 1, 6, 9 and 12) recurs on seed 6, after a hot
  reset of A as described above. Seeds 9 and 12 pass all eight rounds, and
  seed 1 stops earlier, in round 6, at ``a_alloc_owed`` of the same tracker.
- Two writes from B toward A lost after a hot reset of B in round 8 of
  seed 10 were not reached, because seed 10 now stops in round 2.
- One ``CPL_UNEXP`` on side A above the model at the end of seed 11 did
  not recur. Every counter matches, and seed 11 now fails at the error log
  check described above.

The requester reset sweeps of ``test_hot_reset_reads`` (see `Requester
resets with reads in flight`_) were written to reach the two windows that
reading the tracker had suggested for ``a_record_due``. All six pass on the
tree before the tracker's hot-reset change, so neither window was reached
at the top level, where the splitter holds every allocation in the cycle
after a down. On this tree ``pulse_across_sub_requests``,
``pulse_across_answer`` and ``hot_reset_across_sub_requests`` pass
(``dv/run_top.py --jobs 3`` with the three names, seed 1), and the other
three were not run. No sweep reproduces the ``a_alloc_owed`` stop of
seed 1 either, which follows a hot reset and 2,048 cycles of link-down under
the full soak traffic.

Earlier runs of the soak found these faults of the testbench, which are
fixed:

- A piece of a split write nullified for a buffer error made the
  scoreboard drop the later pieces of the write, which the bridge still
  sends as TLPs of their own (seeds 2 and 6).
- A write that raced one lookup-table rewrite and left after the next one
  was taken as having used the new value (seeds 1 and 3).
- A timed-out read in all-ones mode failed all its sub-requests at once,
  while the sweep fails each tag on its own visit (seeds 4 and 10).
- A completion that met its read's timeout and won took its fence when the
  answer left instead of when it arrived (seeds 7 and 8).
- The containment check counted the cycle of a hot reset pulse as down,
  although the side is down only from the next cycle (containment seeds 7,
  8 and 11).

The scoreboard's bound on tag reuse used to take ``CPL_TIMEOUT`` and
``QUARANTINE`` as they were at the reuse. It now takes the lowest value in
force since the read was stamped, because the specification does not say
whether a later write applies to a read that is already stamped, and it
treats a ``QUARANTINE`` of 0 as 1 us. No soak seed writes either register
after its setup, so the change does not alter any soak result.

Functional coverage
-------------------

``dv/tb/fcov.py`` counts bins from what the environment sees at the ports. It
is part of the shared environment, so every top-level test counts them, and
each test writes its counts as ``fcov.json`` (bin name to count) into its run
folder at every quiescence and when it finishes or fails. A test stopped by a
bound checker keeps the counts of its last quiescence. To merge and print them::

   build/venv/bin/python dv/fcov_report.py build/top/run

The report takes one or more run folders. It prints every bin with its count
and names the bins never hit. It exits non-zero when a bin is never hit, when
a folder holds no ``fcov.json``, or when a file cannot be read or holds an
unknown bin.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Bins
     - Counted when
   * - Corner cases
     - A completion is accepted within 64 cycles before or after its read's
       timeout. A hot reset of a side while a read toward it of several
       sub-requests has some back and some pending. A TLP that uses a
       lookup-table entry rewritten over APB within 64 cycles of it. A write
       with an expected or injected payload error that leaves nullified. A
       posted UR that starts in the beat in which a forwarded write ends
   * - Error outcomes
     - A UR or CA counted, an egress write or completion with EP set, an
       egress write nullified, a read timed out, and a read toward a side that
       goes down flushed in completer-abort or all-ones mode
   * - Sides and windows
     - A request forwarded from each side, a completion returned on each side,
       a memory request hitting each window, and a BAR0 or configuration
       access
   * - Ordering
     - A Relaxed Ordering completion, an ID-based Ordering read and an
       ID-based Ordering completion leaving while a posted write that its
       plain fence would wait for is still queued
   * - Credit stalls
     - An episode in which the head TLP of a transmit class lacks PH, PD,
       NPH, CPLH or CPLD credits, or the next receive TLP lacks PH, PD or NPH
       credits. The bridge sends no non-posted data and advertises infinite
       completion credits, and NPH always runs out before NPD on receive, so
       those types have no bin

Proofs
------

The completion tracker is proved with SymbiYosys at 8 tags (``mkb_tag`` with
``TAGS`` set to 8). The harness ``formal/mkb_tag_harness.sv`` drives every
port of the tracker and keeps its own state per tag:
queued, sent, owed a record, exempt from a record, slot not yet freed, and
the read each tag belongs to. It plays the splitter, the head of the egress
queue, the peer, the emitter and the link events, and allows each of them
only what the specification allows. Every other input is free in every
cycle. The proofs are listed in ``formal/`` as one ``.sby`` file each, and
``make prove`` runs them all. CI runs the ones listed in ``formal/ci.txt``
with ``scripts/prove.sh --ci`` (``make prove-ci``).

``mkb_tag_reuse``, ``mkb_tag_timeout`` and ``mkb_tag_flush`` read the
tracker's own context copies (``mkb_tag_ram``) with their SECDED codecs and
the behavioural model of ``mkb_ram_1r1w`` (no ``SYNTHESIS`` define). The
other tracker runs read ``formal/mkb_tag_ram_plain.v`` in their place
(through ``formal/mkb_tag_ram_swap.v``), a copy with the same read pipeline,
forwarding and staging but without code words. No proof injects RAM errors,
so the codecs only cost solver time there, about a factor of three per step
in ``mkb_tag_race``. ``mkb_tag_ram_equiv`` and ``mkb_tag_ram_equiv_staged``
check that the plain copy returns every word written since reset exactly as
``mkb_tag_ram`` does, with no error flag, for two code words with padding and
for the staged copy of the completion lanes (4 words deep, bounded at depth
6 and 10). A word that was never written reads as any value in both, but
only the coded copy can flag it, so the plain runs also leave out an error
flag on a word read before its first write. The RAM error cases stay with
the unit and top-level tests.

The harness sets the tracker's timebase parameters so that a whole tag life
fits in a few dozen cycles. ``US_CYCLES`` must be at least ``TAGS``, because a
quarantine generation must outlast one sweep round, or the 2-bit generation
of a quarantined tag can wrap before the sweep visits it. The harness does
not elaborate with a smaller value. At 8 tags the proofs therefore run at
the shortest timebase that the tracker allows, and the quarantine period of
8 cycles is the longest step of the tag life below. A shorter tag life would
need fewer tags.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Shipped tracker
     - Proofs
   * - ``US_CYCLES``, cycles per microsecond
     - 400
     - 8
   * - ``TICK_CYCLES``, cycles per timeout tick
     - 128
     - 2
   * - Sweep round
     - 256 cycles
     - 8 cycles
   * - Quarantine period (``QUARANTINE`` of 0 or 1)
     - 400 cycles
     - 8 cycles

A proof passes only when sby reports PASS. A reach run (``expect fail`` in
its ``.sby`` file) passes only when sby reports FAIL with exit code 0 and
names the step of the trace. ``scripts/prove.sh`` runs two proofs at a time
(``PROVE_JOBS``), prints the step reached by each once a minute and one
result line per proof, keeps each log in ``build/formal/<proof>.log``, and
fails on a failed, undecided, timed-out or crashed proof, on a design that
does not elaborate, on a missing ``.sby`` file and on a missing tool (sby,
yosys, yosys-smtbmc, yosys-abc, yices, bitwuzla, boolector). The limit per
proof is four hours, or ``PROVE_TIMEOUT`` seconds.

Properties
~~~~~~~~~~

A record is one handshake on the emitter port (``m_em_valid`` and
``m_em_ready``). It is the completion set of one allocation: data, a
failure (completer abort or all ones) or a drop after an originator
link-down.

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Proof
     - Property
     - Method
   * - ``mkb_tag_reuse``
     - A handed-out tag is below ``TAGS``, is not queued, has had its slot
       freed, and if its sub-request left without a closing completion and
       without a peer link-down since, at least one quarantine period has
       passed since it left.
     - k-induction at depth 3 (smtbmc with bitwuzla), with the invariants
       below
   * - ``mkb_tag_once``
     - A record names a tag that owes one and carries that allocation's read.
       No allocation gets a second record, and no record appears for a tag
       that was never handed out. A drop record comes only after an
       originator link-down or an abort of its chain. A record without a
       slot answers a read that was accepted without tags. No tag is handed
       out while it still owes a record.
     - k-induction at depth 3 (smtbmc with bitwuzla) in completer-abort
       mode (``cpl_mode`` held at 0), with reads of up to 8 sub-requests,
       the invariants and properties of the reuse proof and the invariants
       below
   * - ``mkb_tag_once_ones``
     - The properties of ``mkb_tag_once`` in all-ones mode (``cpl_mode``
       held at 1).
     - k-induction at depth 3 (smtbmc with bitwuzla), with the invariants
       and properties of the reuse proof and the invariants below
   * - ``mkb_tag_race``
     - A completion that carries a whole sub-request in one half, with
       type CplD, T9 and T8 clear, status SC and the right requester ID,
       Byte Count, Lower Address and Length, as the first completion after
       the departure and at least 4 cycles after it,
       decides the record: when its verdict accepts it, the record is data,
       and when the verdict rejects it, the record is a failure. This is the
       same-cycle rule of the specification seen at the ports, whatever the
       cycle in which the sweep visits the tag.
     - bounded, depth 21 (abc bmc3)
   * - ``mkb_tag_timeout``, ``mkb_tag_flush``
     - Every owed record is given within 40 cycles of the end of its timeout
       (more than ``timeout_ticks`` ticks after its stamp, with
       ``timeout_ticks`` at 1) or of the peer link-down that flushes it. The
       completion lanes are idle, so every read ends by timeout, flush or
       originator link-down. ``mkb_tag_timeout`` keeps the peer link up.
     - bounded, depth 48 (abc bmc3)
   * - ``mkb_tag_cover_<point>``
     - One run per point shows that the bounded proofs reach a case they
       check: a reused tag (``reuse``), a data record after an accepted
       final completion (``data``), failure, flush, drop and timeout
       records (``fail``, ``flush``, ``drop``, ``timeout``), a read without
       tags (``notag``), a record after a rejected final completion
       (``race``) and a cancelled tag dropped at the queue head
       (``cancel``).
     - reach, depth 24 (abc bmc3). The point is asserted never to happen,
       and the run expects that assertion to fail

A tag is exempt from a record after an originator link-down (including an
allocation in that cycle or the two after), and behind a failure record of
its read in completer-abort mode, from the cycle that record is offered
(including allocations of the read still to come), because the
specification answers neither. In completer-abort mode a tag behind a step
of its read that has not been answered yet may also become an orphan before
that step is answered, so ``mkb_tag_once`` treats a tag as owing a record
only while every earlier step of its read was answered with data. The
harness follows each read from tag to tag for this: it keeps, for each tag,
the tag that its read was given next, and forgets that link when the next
tag is handed out again. A data record of a tag whose earlier steps all
carried data passes the mark on along that link.

Invariants of the reuse proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mkb_tag_reuse`` is proved by induction, so its harness (define
``MKB_REUSE_INDUCTION``) also asserts the invariants that make the
properties inductive. They tie the tracker's registers, read by
hierarchical reference, to the harness state. Each is one expression over
registered state and is proved with the properties.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariants
   * - Entry state
     - Every state code is defined. An idle tag is not queued, holds no slot
       and is not in its quarantine time. A queued tag is reserved or
       cancelled, and such a tag has not left unless its departure is still
       in the registered port. A tag that holds its slot is answered.
       Complete, failed and answered tags are not in their quarantine time,
       and neither is a flushed tag that has left. A flushed entry is never
       in a quarantine, pending or orphan state. While the tracker fails
       allocations for a peer down, every tag is flushed in the harness.
   * - Flush wait
     - The receive busy flag register is 0, the tracker's registered down
       equals the harness copy, ``drained_reg`` implies ``flush_wait_reg``,
       ``flush_wait_reg`` implies ``flush_busy``, and ``flush_wait_reg``
       without ``drained_reg`` implies the registered down. A chain open in
       flush mode is marked as open at the down.
   * - Quarantine age
     - A quarantined tag in its quarantine time has a stamped generation at
       most one behind the current one, and if it is one behind, more cycles
       have passed since the departure than since the last generation step.
       The sweep reads the state and generation of the entry it will visit
       next, and a visit that ends a quarantine finds the tag out of its
       quarantine time.
   * - Sweep and counters
     - The microsecond count and period register are 0 (the quarantine is at
       most 1 us), the sweep index is below ``TAGS``, and the read and visit
       stages trail the index by one and two entries.
   * - Ready tags
     - The ready-tag FIFO holds at most four distinct tags below ``TAGS``,
       each idle and marked, and exactly as many tags are marked as the
       FIFO holds.
   * - Records
     - The emitter holds at most four records and the one being read, each
       for an answered tag that holds no slot, at most one per tag, and the
       record of a read without tags is marked so.
   * - Completion lanes
     - The framing registers of the completion lanes match the harness's
       framing delayed to their stage, and every completion end in the lanes
       that can still close a tag has marked that tag.
   * - Reset
     - Until the free search has run after reset, every entry is idle and
       nothing is queued, sent or ready.

The RAM copies of the context are left free, so a chain link may name a tag
past the table. Records for such tags are not checked by the invariants.
The invariants are not mirrored in a bound checker. The port checker below
checks the properties themselves in simulation.

Invariants of the once proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mkb_tag_once_ones`` (defines ``MKB_ONCE_INDUCTION`` and ``MKB_ALL_ONES``)
adds these invariants to those of the reuse proof. All of them, the reuse
properties and the once properties are proved together. In this proof the
context copies are the plain ones, and the invariants read their words.
The harness's count of open answers without tags saturates at 15, because
answers lost at an originator link-down are never taken off it, and a count
that wraps to 0 would flag the next answer.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariants
   * - Entry state
     - A tag that is reserved, pending, complete, failed, failed in
       quarantine or failed and cancelled owes a record. An answered tag owes
       one exactly while its record is still inside the tracker. An idle,
       orphaned, cancelled or quarantined tag owes no record or is exempt,
       and so is a tag marked for a drop. A tag that holds its slot, or whose
       free is in the registered port, owes no record.
   * - Records
     - The record being read and every record in the emitter FIFO name a
       tag below ``TAGS`` that owes a record and carry that tag's read, and
       a drop among them is for an exempt tag. An answer without tags in the
       emitter is counted by the harness.
   * - Context words
     - The context word of a tag that owes a record holds its read's tag.
       Every chain link written since the tag's allocation, the link read
       with a record and the successor being followed name tags below
       ``TAGS``.
   * - Link events and chains
     - The tracker's registered link-down flags match the harness's. The
       abort walker is idle. While a read is still allocating, its last tag
       has an abort hand-over or a drop mark only if the harness has
       exempted the rest of the read or has seen an originator link-down in
       the last two cycles.

``mkb_tag_once`` (defines ``MKB_ONCE_INDUCTION`` and ``MKB_ABORT_MODE``)
proves the same invariants in completer-abort mode, except that the abort
walker may run. An idle, orphaned, cancelled or quarantined tag may then
also owe a record that the properties do not count (one behind a step not
answered with data), and the last tag of a read still allocating may have
an abort hand-over when it was not answered with data. These invariants
are added. A tag is unanswered when it is reserved, pending, complete,
failed, failed in quarantine, or failed and cancelled.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Invariants
   * - Walks
     - The abort queue and the walk in progress are empty in the two cycles
       after an originator link-down, and the queue and the record being
       read take at most four places. Every queued walk and the walk in
       progress name distinct tags below ``TAGS`` that are unanswered, are
       neither the head of their read nor marked for a drop, and owe no
       record that the properties count. The step before each of them was
       answered, without data, and has no data record inside the tracker.
   * - Chain links
     - When an unanswered tag, or the tag whose record is being read, has a
       successor and no drop mark, and no originator link-down was seen in
       the last two cycles, both link copies name the tag that the harness
       saw its read given next, and that tag meets the walk condition above.
       No two such tags, and no such tag and a walk, name the same tag. At
       most one tag names a given tag as the next of its read.
   * - Hand-over
     - An unanswered tag without a drop mark has no hand-over and has given
       no data record. A tag whose data record was given or is inside the
       tracker has no abort hand-over unless it is marked for a drop. The
       step before an owed tag that ended without a record has given no data
       record, has none inside the tracker and is answered.
   * - Records
     - The tag whose record is being read is the head of its read or marked
       for a drop. The link read with that record and the link read by the
       walker equal the link copy of their tag.

Assumptions
~~~~~~~~~~~

- Reset is asserted in the first cycle only.
- ``cpl_mode``, ``timeout_ticks``, ``quarantine_us`` and the egress function
  are held for the whole run. ``timeout_ticks`` is at least 1 and
  ``quarantine_us`` is 0 or 1.
- The splitter allocates the tags of one read back to back in its order,
  with gaps, and fills FIRST, LAST, PREV and the stamp as it does. A read
  of one to three sub-requests (up to ``TAGS`` with the define
  ``MKB_LONG_CHAINS``) starts only while ``free_count`` covers it,
  ``flush_busy`` is low and the originator link is up. A read without tags
  comes between reads. In a cycle in which the originator link is down, the
  splitter may drop the read in mid-chain and allocate none of its later
  tags. The stamp is at most ``timeout_ticks`` plus one tick
  old, because a read whose expiry was checked in the read queue can still
  wait for the allocation handshake.
  Each sub-request fits its 256-byte slot, and every sub-request after the
  first starts on a 128-byte boundary.
- The egress side's receive busy flag is tied low, so the flush comes two
  cycles after ``egress_down`` rises. The egress side is not usable in the
  cycle after ``flush_busy`` is high or after a down, as ``mkb_err`` makes
  it (its re-arm flag and its check ``assert_usable_not_flushing``).
- The queue head sends up to two queued tags per cycle (lane 0 first) and
  drops one cancelled queued tag per cycle. A tag may leave after it was
  cancelled. Nothing leaves while the peer link is down, but a tag that was
  queued at a peer link-down may leave once the link is up again, because
  its sub-request may still have been on its way to the egress queue.
- Completions follow the stream framing (one start and one end per half, a
  TLP ends in the half of its start or later, none starts inside another).
  Their headers are completions with any field value, so they may be late,
  duplicated, for any tag or wrong in any field. None arrives while the
  peer link is down, and the link goes down between TLPs. A completion
  that comes less than 4 cycles after its tag's departure may overtake the
  departure report (Protocol models, Decisions for the specification, item
  5), so it is still driven but does not decide ``mkb_tag_race``.
- The emitter may stall. In ``mkb_tag_flush`` and ``mkb_tag_timeout`` it
  stalls for at most two cycles in a row.
- A slot is freed only after its record, and not while it is the last
  allocated tag of a read whose next tag is still to come.

Tag life and depths
~~~~~~~~~~~~~~~~~~~

With ``timeout_ticks`` at 1 and an environment that never waits, a tag goes
from one allocation to the next in about 64 cycles at the proof timebase.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles at most
   * - Timeout after the stamp (2 ticks and the tick phase)
     - 6
   * - Sweep visit and its two-stage read
     - 10
   * - Emitter search and record, behind up to 8 other records
     - 12
   * - Slot free through the registered port
     - 2
   * - Quarantine (one to two periods) and the visit that ends it
     - 26
   * - Free search and the ready-tag FIFO
     - 7
   * - Total
     - 63

Steps are counted from the reset cycle, step 0. A clocked assertion
samples a cycle at the clock edge that ends it and reports it in the next
step, so a bounded run of depth D checks the cycles up to step D-2 with
clocked assertions and up to step D-1 with immediate ones. The free search
fills the ready-tag FIFO first in step 4, so the first tag is handed out in
step 4 at the earliest, and its next allocation can come in step 67. A
bounded proof of reuse or exactly-once completion would need a depth of at
least 69 to cover that life, and the harness also allows longer lives,
because departures, records and frees may wait. ``mkb_tag_reuse`` is
therefore proved by induction, which covers every trace.

``mkb_tag_once_ones`` and ``mkb_tag_once`` are proved by induction, so
exactly-once completion is covered over every tag life, however long, in
both completion modes. Before the walker invariants were written,
``mkb_tag_once`` ran bounded to depth 18 in both modes, which checks the
first records of every kind but not a whole tag life. The solver time of
``abc bmc3`` on the once properties doubles or more with each step from
about step 13 on, also with ``timeout_ticks`` held at 1 and also with the
completion lanes idle, so a bounded run of depth 69 is out of reach. The
table gives the total time at which each run passed a step. The timebase
cannot be shortened further at 8 tags, because the quarantine period must
last at least one sweep round of 8 cycles, and a tick of 1 cycle instead
of 2 would shorten the life by about 3 cycles only.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Run of the once properties, ``abc bmc3``
     - Step 14
     - Step 15
     - Step 16
   * - Completion lanes active, ``timeout_ticks`` held at 1
     - 55 s
     - 82 s
     - stopped
   * - Completion lanes idle, any ``timeout_ticks``
     - 16 s
     - 30 s
     - 56 s (step 17 in 173 s)
   * - Completion lanes idle, ``timeout_ticks`` held at 1
     - 19 s
     - 40 s
     - 68 s

smtbmc with yices on the once harness took 90 s for step 13 alone, and
``abc pdr`` in prove mode had not converged after 10 minutes. These runs
were cut short and are not part of ``make prove``.

``mkb_tag_race`` needs the first final completion to meet the sweep visit of
its tag in each of the 8 phases of the sweep round, and its properties are
immediate assertions. The first tag leaves in step 5 at the earliest, and a
completion decides the race from 4 cycles after the departure report, so
from step 10. Final completions in steps 10 to 17 cover all 8 phases, and
their verdicts come 3 cycles later, by step 20, so depth 21 checks
``race_verdict`` for every phase. A record follows its verdict 2 cycles
later at the earliest, so ``race_data`` and ``race_fail`` are checked for
final completions in steps 10 to 15, 6 of the 8 phases. Depth 23 would
cover the other two. Each added step about doubles the solver time, so it
was not run.

The liveness proofs need a record overdue by 40 cycles to fail, so depth 48
checks every read that is due within the first 8 cycles. The harness allows
a read's stamp to be ``timeout_ticks`` plus one tick old when it gets its
tag, so such a read is due at its allocation.

Stale abort walk
~~~~~~~~~~~~~~~~

In completer-abort mode a failure record pushes the next tag of its read into
the abort queue of ``mkb_tag_emit``, and the walker later cancels or orphans
every tag it reaches along the chain links. Before the tracker cleared that
queue at an originator link-down, a tag of the old read that the link-down
cancelled could be dropped at the queue head, freed and handed to a new read
before the walker got there, and the walker then cancelled the new read's
tag. The new read was never answered, and its tag was handed out again while
it still owed a record. The emitter now queues no walk while the originator
is down or in the cycle after, and clears the queue and the walk in progress
in those cycles.

``formal/mkb_tag_once_walk.sby`` replays that case on the harness (defines
``MKB_WALK_CASE``, ``MKB_ABORT_MODE``, ``MKB_LANES_IDLE`` and
``MKB_LONG_CHAINS``). The stimulus is pinned step by step, and the once
properties are checked as in ``mkb_tag_once`` to depth 48. On the tracker
before the fix it failed ``once_owed`` in step 46 (95 s), as the table
below shows. On this tree it passes.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Step
     - Stimulus and tracker
   * - 4 to 25
     - Read A gets tags 0 to 7, one every three cycles (``timeout_ticks`` 10,
       ``QUARANTINE`` 1). Tag 0 leaves in step 5, the others stay queued.
   * - 27 to 30
     - The sweep times out tag 0, which is failed in quarantine from step 28,
       and then tags 1 to 3, which become failed and cancelled.
   * - 30
     - The originator is down for this one cycle.
   * - 31
     - The failure record of tag 0 is read, so tag 1 enters the abort queue.
   * - 32
     - Tags 4 to 7 show the cancel of the link-down, and tag 7 is dropped at
       the queue head.
   * - 33 to 38
     - The walker visits tags 1 to 6.
   * - 37
     - Read B, of one sub-request, gets tag 7.
   * - 39
     - The walker follows the old link from tag 6 to tag 7 and cancels read B.
   * - 40
     - Tag 7 is dropped at the queue head, without a record for read B.
   * - 45
     - Read C gets tag 7. ``once_owed`` fails, reported in step 46.

The bounded ``mkb_tag_once`` run could not find this case, for two reasons.
The harness allowed reads of at most three sub-requests, and with eight tags
the walker's backlog then stays at about five cycles, while a tag freed by a
link-down needs seven cycles through the drop, the free search and the
ready-tag FIFO before a new read can hold it. The case needs a read of seven
or eight sub-requests. At 8 tags the free search works on a single block and
hands out one tag every three cycles, so such a read holds all its tags only
from step 25, and the properties see the reissued tag in step 46, far past
depth 18. With long reads, lanes idle and ``cpl_mode`` held at 0, ``abc
bmc3`` from reset with every other input free passed step 22 after 114 s and
about doubled its time per step. smtbmc with yices, told to skip the first
38 steps, had not decided step 38 after 10 minutes. Only the replay reaches
the case from reset. The induction of ``mkb_tag_once`` covers it in every
trace: run on a copy of the tracker with the walker as it was before the
fix, it fails its induction step in 12 s on ``abort_inv_down`` (a walk still
queued in the cycle after an originator link-down).

Results
~~~~~~~

The figures below were measured with ``scripts/prove.sh`` (``make prove``)
on a shared 8-core machine at a load average of about 22, with two proofs
at a time. Run times are wall clock and include the Yosys front end, so on
an idle machine they are shorter. The tracker changed several times during
the proof work. Its completion lanes first gained a register stage for
their context copies, then the cycle after an originator link-down was
treated as down for allocations and records, and last the abort walks were
cleared at an originator link-down. The results below are from the tree
with all three changes and the entry update that steps each entry from its
own state, before the tracker answered failed and late reads first.
Earlier trees are named where a figure comes from one: 1 before the
changes, 2 with the register stage only and 3 without the walker fix. The
runs of this tree, with the answer order, are given at the end of this
section.

.. list-table::
   :header-rows: 1
   :widths: 22 18 7 5 26 22

   * - Proof
     - Mode and engine
     - Depth
     - CI
     - Result
     - Run time
   * - ``mkb_tag_reuse``
     - prove, smtbmc bitwuzla
     - 3
     - yes
     - PASS, successful proof by k-induction
     - 158 s (1,209 s on tree 3 at a load of 35)
   * - ``mkb_tag_once``
     - prove, smtbmc bitwuzla
     - 3
     - yes
     - PASS, successful proof by k-induction
     - 263 s
   * - ``mkb_tag_once_ones``
     - prove, smtbmc bitwuzla
     - 3
     - yes
     - PASS, successful proof by k-induction
     - 179 s
   * - ``mkb_tag_once_walk``
     - bmc, abc bmc3
     - 48
     - yes
     - PASS (FAIL in step 46 before the walker fix)
     - 35 s
   * - ``mkb_tag_race``
     - bmc, abc bmc3
     - 21
     - no
     - PASS
     - 170 s
   * - ``mkb_tag_timeout``
     - bmc, abc bmc3
     - 48
     - yes
     - PASS
     - 145 s
   * - ``mkb_tag_flush``
     - bmc, abc bmc3
     - 48
     - yes
     - PASS
     - 170 s
   * - ``mkb_tag_ram_equiv``
     - bmc, abc bmc3
     - 6
     - yes
     - PASS
     - 5 s
   * - ``mkb_tag_ram_equiv_staged``
     - bmc, abc bmc3
     - 10
     - yes
     - PASS
     - 6 s
   * - ``mkb_order_posted``
     - prove, smtbmc yices
     - 8
     - yes
     - PASS, successful proof by k-induction
     - 3 s

Every reach run is a bounded run with ``abc bmc3`` to depth 24 that
expects its assertion to fail. The step is the one in which the clocked
assertion reports the event, one after the event.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 20 26

   * - Reach run
     - CI
     - Step
     - Result
     - Run time
   * - ``mkb_tag_cover_reuse``
     - no
     - 11
     - reached
     - 40 s
   * - ``mkb_tag_cover_data``
     - no
     - 16
     - reached
     - 77 s
   * - ``mkb_tag_cover_fail``
     - no
     - 13
     - reached
     - 32 s
   * - ``mkb_tag_cover_flush``
     - no
     - 13
     - reached
     - 42 s
   * - ``mkb_tag_cover_drop``
     - no
     - 13
     - reached
     - 30 s
   * - ``mkb_tag_cover_notag``
     - no
     - 3
     - reached
     - 33 s
   * - ``mkb_tag_cover_race``
     - no
     - 16
     - reached
     - 91 s
   * - ``mkb_tag_cover_timeout``
     - no
     - 13
     - reached
     - 37 s
   * - ``mkb_tag_cover_cancel``
     - no
     - 6
     - reached
     - 36 s

The failure, flush, drop and timeout records are reached 3 steps later on
that tree than on tree 3 (step 10), and a record after a rejected final
completion one step later (step 15). The harness of tree 3 gives the same
steps on that tree, so the change comes from the tracker.

``make prove`` runs all of the above, and on that tree it passed: all 19
proofs passed and none failed in 13 minutes of wall time with
``PROVE_JOBS=2``. On the tree before the new entry update, with the walker
fix, all 19 passed as well, in 14 minutes.

On tree 3 ``make prove`` passed as well: 17 proofs
passed and none failed in 638 s of wall time with ``PROVE_JOBS=3`` on the
8-core machine at a load of about 10. The times in that run were 241 s for
reuse, 142 s for once, 176 s for timeout, 232 s for flush, 506 s for race
and 21 s to 81 s for each cover run. ``mkb_tag_race`` passed at depth 21
first in a run of its own (``scripts/prove.sh build/formal
mkb_tag_race``, 801 s at a load of about 20). On tree 1 the race properties, then clocked assertions, passed a bounded run
of depth 20 in 777 s, which checks the cycles up to step 18: every verdict
of a final completion in steps 10 to 15 and the records of those in steps
10 to 13.

With the once invariants, the all-ones assumption and the saturating count
of answers without tags added to the harness, ``make prove`` ran again with
``PROVE_JOBS=2``, pinned to three cores, at a load of about 20 to 25. All 18
proofs passed and none failed in about 60 minutes of wall time: reuse in
872 s, once in 416 s, once in all-ones mode in 836 s, race in 2,013 s,
timeout in 742 s, flush in 610 s, the two RAM model checks in 22 s and
29 s, the ordering proof in 16 s and the nine cover runs in 71 s to 309 s,
each reached at the step in the table.

Later on tree 3, with the splitter's drop of an open chain at a down
event in the harness and ``flush_busy`` covering the first cycle of a flush
pass, ``make prove`` ran with ``PROVE_JOBS=3`` pinned to three cores that
were shared with a layout and simulations. All 18 proofs passed in about
13 minutes of wall time: reuse in 498 s, the bounded once run in 196 s, once in all-ones
mode in 465 s, race in 574 s, timeout in 262 s, flush in 211 s, the two RAM
model checks in 18 s and 26 s, the ordering proof in 8 s and the nine cover
runs in 43 s to 193 s, each reached.

``make prove-ci`` runs the proofs of ``formal/ci.txt`` two at a time:
reuse, once in both modes, the stale walk replay, timeout, flush, the two
RAM model checks and the ordering proof. The nine cover runs and the race
proof are left to ``make prove``. On the tree with the walker fix, before
the new entry update, the CI set passed in 13 minutes of wall time at a
load of about 25, not pinned: reuse in 169 s, once
in 339 s, once in all-ones mode in 189 s, the replay in 34 s, timeout in
242 s, flush in 224 s and the other three in 4 s to 7 s. On tree 3, pinned
to two otherwise idle cores, the CI set of then passed in 166 s.

The induction step of ``mkb_tag_reuse`` did not finish in 25 minutes with
yices, and ``abc pdr`` did not converge in 10 minutes. With bitwuzla it
finishes in the time above. A copy of the tracker whose quarantine ends
after one generation step instead of two (``gen_age >= 2'd1`` in
``mkb_tag_sweep``) makes the proof fail in 166 seconds. Its induction step
breaks ``inv_visit`` (a visit ends a quarantine while the tag is still in
its quarantine time), so ``scripts/prove.sh`` reports FAIL (UNKNOWN). The
base case of depth 3 is too short to reach that case, so a fault found by
induction alone comes without a trace from reset.

Two planted faults, each in a copy of ``mkb_tag_entry.v``, show that the
once proofs can fail. In the first, a timed-out entry stays failed in
quarantine when the emitter picks it, so its read is answered twice.
The bounded ``mkb_tag_once`` run of tree 3 fails at step 13 on
``once_slot`` and ``once_drop`` in
111 s, and the induction step of ``mkb_tag_once_ones`` fails on
``inv_read`` in 222 s. In the second, the flush frees a pending entry
without an answer. That run fails at step 14 on ``once_owed`` in
110 s, and the induction step of ``mkb_tag_once_ones`` fails on
``once_inv_none`` in 180 s. The ``mkb_tag_once_ones`` runs were induction
steps alone, which sby reports as UNKNOWN and ``scripts/prove.sh`` counts as
a failure. On that tree, a copy of ``mkb_tag_emit.v`` that also queues an
abort walk after a data record makes the induction step of the
completer-abort ``mkb_tag_once`` fail in 60 s on ``abort_inv_queue`` and
``abort_inv_before``, and the walker as it was before its fix fails it on
``abort_inv_down`` (see `Stale abort walk`_).

On tree 1, ``mkb_tag_race`` with the SECDED context copies and ``abc
bmc3`` passed step 17 after 486 s of solver time, against 164 s with the
plain copies, and smtbmc with yices had not passed step 16 after 25
minutes. On tree 3 the solver time doubled or more with each step from step
15 on (83 s for step 16, 694 s for step 18). The earlier single cover run
with smtbmc and yices had not reached ``cover_data`` after 22 minutes,
while ``abc bmc3`` on a negated assertion reaches it in 3 to 6 minutes, so
every cover point now has a reach run of its own.

On this tree, with the answer order, all 19 proofs pass. ``make
prove-ci`` passed its nine proofs with two at a time on the shared machine
at a load of about 10: reuse in 102 s, once in 156 s, once in all-ones
mode in 121 s, the replay in 19 s, timeout in 96 s, flush in 92 s and the
other three in 3 s to 5 s. The race proof then passed in 111 s
(``scripts/prove.sh build/formal`` with its name and those of the cover
runs), and every cover run reached its point at the step in the table
above, in 17 s to 69 s.

Faults found by the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``mkb_tag_reuse`` failed on the tracker before its quarantine fix (design
review R26) at step 14 of a bounded run of depth 30 with ``abc bmc3``, in 28
seconds. The invariant block was left out of that run, because it reads
registers that the fix added. That tracker flushed one tag per cycle after
a peer link-down. The tracker
is in all-ones mode with ``QUARANTINE`` at 0, so one period is 8 cycles, and
cycle 0 is the reset cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Inputs and outputs
   * - 4
     - Read 0, of one sub-request, gets tag 0
   * - 5
     - ``egress_down`` for one cycle. The flush starts
   * - 6, 8 to 11
     - ``ingress_down``. Tag 0 is cancelled
   * - 7, 10, 13
     - Read 1, of three sub-requests, takes its tags
   * - 8
     - Tag 0 leaves (it was already leaving when it was cancelled), with the
       peer link up
   * - 11
     - The flush reaches tag 0, now an orphan, and frees it at once
   * - 13
     - Tag 0 is handed out again to read 1

Expected: tag 0 left on a live link and got no completion, so it is
quarantined and cannot be handed out before cycle 16. Seen: it is handed
out in cycle 13, 5 cycles after it left. ``unit/mkb_tag_replay`` replays
these inputs and fails on that tracker in cycle 13. The current tracker
fails tag 0 as flushed in cycle 6, the cycle after the down. The departure
in cycle 8, on a usable side, gives the tag its quarantine back, so once
it has been answered and its slot freed it is quarantined from cycle 14
and handed out again in cycle 31.

Before the departure assumption was widened, the same proof failed at step
17 on another case of the same fault. After a one-cycle ``egress_down`` in
cycle 2, ``flush_busy`` was low in cycle 4, the first cycle of the flush,
and a read that started then was failed at once as flushed. Its tag
left in cycle 10 (a cancel racing the departure), was freed without
quarantine and was handed out again in cycle 16. The fix covers the
departure. The cycle in which ``flush_busy`` was low while allocations
were failed was closed later (review finding R35), because ``flush_busy``
now covers every cycle in which allocations are failed as flushed. The
``mkb_tag`` unit case ``tag_short_down_busy`` starts a read in the first
cycle in which ``flush_busy`` is low after a one-cycle ``egress_down``,
expects its data and requires that cycle within 7 cycles of the down.

Faults in the harness
~~~~~~~~~~~~~~~~~~~~~

``mkb_tag_race`` failed at step 16 with ``race_fail`` at the proof
timebase on the tree with SECDED RAM copies. An earlier run at the shipped
timebase failed at the same step on a beat of the same kind (tag 0, both
halves, 5 cycles after the departure) and was read then as a tracker fault.
Its trace was not kept, so its T9 and T8 bits have not been checked. The
trace of the new run shows a fault in the harness, not in the tracker. The
tracker is in all-ones mode and the egress function has requester ID 0000h.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Inputs and outputs
   * - 4
     - Tag 0 is handed out for a sub-request of 145 bytes at Lower Address
       46
   * - 5
     - Tag 0 leaves
   * - 10
     - Both halves of one beat carry a CplD with status SC, Byte Count 145,
       Lower Address 46 and Length 37 for tag 0, ending without nullify.
       Half 0 has T8 set and half 1 has T8 clear. The completer IDs differ
   * - 13
     - The verdicts reject half 0 and accept half 1
   * - 15
     - The record of tag 0 is data

The completion in half 0 carries the 10-bit tag 256, which no sub-request
of this tracker uses, so it is an Unexpected Completion and leaves the entry
as it was. The completion in half 1 is then the first completion for tag 0
and carries all its bytes, so the tracker is right to accept it and to give
a data record. The harness took the tag from bits [79:72] only and did not
check T9 and T8, so it counted half 0 as the deciding final completion, and
it ignored half 1 because half 0 named the same 8-bit tag.

The harness now counts a completion as final only when its type is Cpl,
T9 and T8 are clear, its requester ID is the egress function's and the
status, Byte Count, Lower Address and Length fit the whole sub-request. A
completion in half 1 is ignored only when half 0 names the same tag with T9
and T8 clear and the right requester ID, because only then can half 0 be
accepted first.

With that fix the proof failed again at step 16, in 1457 s, on a second
fault in the harness. Its splitter model checked that a sub-request fits its
slot with a 13-bit sum of start offset and byte count, which wraps. Tag 0
was handed out for 8102 bytes at offset 112, a sub-request that the splitter
never issues. The tracker keeps the lacking bytes in 9 bits and so expected
422 bytes. It rejected a CplD with Byte Count 4006 (the harness's 12-bit
view of 8102) in half 0 and accepted one with Byte Count 422 in half 1. The
sum now carries, so every sub-request lies within its 256-byte slot.

Both fixes only add conditions to the harness's assumptions or narrow the
completions that decide ``mkb_tag_race``. Every proof passed again on
tree 3 (see Results).

Port checker
~~~~~~~~~~~~

``rtl/sva/mkb_tag_port_sva.sv`` is bound to every ``mkb_tag`` and checks the
properties of ``mkb_tag_reuse``, ``mkb_tag_once`` and ``mkb_tag_race`` in
simulation at the full size, from the ports only, with one shadow entry per
tag. It also checks that the tracker offers a record whenever a non-exempt
record is overdue (``a_record_due``). Beside it, ``a_record_order`` checks
the answer order. Once a record has been overdue long enough for the four
records picked before it to be taken, a data record of a read that is
still inside its timeout may only be the next step of the read whose record
came before it. The checker runs in the mkb_tag unit testbench, in the
replay testbench ``dv/unit/mkb_tag_replay`` and in every top-level test.

The checker counts a completion as naming a tag only when its type is Cpl,
T9 and T8 are clear and its requester ID is the egress function's, as the
race harness does (see Faults in the harness). A completion in half 1 is
ignored only behind a half 0 that names the same tag. With this test the
``mkb_tag`` unit testbench and ``mkb_tag_replay`` passed on seeds 1 to 3 on
tree 3, and the five tests of ``dv/tests/test_tracker_cases.py`` passed on
seed 1 on tree 1 (see Results for the trees).

The replay testbench drives the counterexample of ``mkb_tag_reuse`` on the
tracker before its quarantine fix into ``mkb_tag`` at the proof timebase
(see Faults found by the proofs) and checks, from the specification, that
the tag is not handed out again within one quarantine period of its
departure and that it is handed out again within 400 cycles. It runs as
``unit/mkb_tag_replay`` in ``make test``.

Cover points
------------

The model, the shim and the scoreboard also count these events, and each test
prints the counts in its log as ``cover points``.

- Two TLP starts in one receive beat, and a TLP ending in half 0 with the next
  starting in half 1
- Writes of 1 DW, of 1 to 3 bytes with partial byte enables, and of the MPS
- Writes split into 2, 3 and 4 pieces, with a 1-DW first or last piece
- Ingress and egress in 3-DW and 4-DW format
- Each request outcome of the specification's table
- A cut-through write whose ingress end is nullified
- Each credit type starved and released
- Counter and log of each event that the tests raise
- A link-down and a hot reset with writes queued both ways and a write half
  received, on each side
- An access on each receive stream and each APB port in the first cycle
  after ``rst_n`` and after each side's link-down
- An uncorrectable error written into a ring line of a cut-through write
- An uncorrectable error in a stored write whose header leaves unpoisoned
- A second link-down with the posted buffer below the minimum
- A header parity error in a stored descriptor

Code coverage
-------------

``make test`` builds every unit testbench and ``mkb_top`` with Verilator's
``--coverage-line``, which in Verilator 5.052 also records the two arms of an
``if`` as branch points. Each unit testbench run writes ``seed<N>.dat``
beside its log in ``build/unit/<unit>``, and each top-level test writes
``coverage.dat`` and ``fcov.json`` into its run folder. A run that passes but
leaves no coverage data counts as failed. ``make coverage-report`` then
merges what that run wrote, so the tests run only once, and CI runs it as its
own stage after ``make test``. ``make coverage`` runs ``make test`` and then
``make coverage-report``. Give ``COVERAGE=0`` to ``make test`` for a build
that does not count.

The report covers the set of runs that CI makes: every unit testbench on the
seeds of ``SEEDS`` (1, 2 and 3) and every top-level test that
``make test-top`` runs, which ``dv/run_top.py --list --skip-list
dv/regress_only.txt`` prints. It merges their line and branch data with
``verilator_coverage`` and their functional bins with ``dv/fcov_report.py``,
prints the figures per unit and for the whole design, lists every exclusion
with its reason, and fails when:

- a run of the set left no coverage file, or only one older than its build
- the merged data holds a line that cannot be parsed
- a unit or the whole design is below 90 % of lines or of branches
- a functional bin of `Functional coverage`_ was never hit, or a
  ``fcov.json`` cannot be read
- an exclusion has no reason

A unit is the group of files named after it, so ``mkb_tag.v`` and every
``mkb_tag_*.v`` make unit ``mkb_tag``, and the RAM wrappers make unit
``mkb_ram``. Only files below ``rtl/`` are counted. Each coverage point is
summed over every instance and every run. A source line counts as covered
when every line and branch point that lists it was reached, which is how
``verilator_coverage --annotate`` marks lines, and each branch point counts as
one branch. Continuous assignments carry no points, so ``mkb_top`` and the
SECDED codecs, which hold nothing else, get no figure of their own. Verilator
counts a point once it is reached, so the figures say which code ran, not that
its results were checked.

Every exclusion is a line of ``dv/coverage_exclusions.txt`` with a path
pattern, an optional line range and the reason. The list holds one entry:
the bound checkers in ``rtl/sva/`` are verification code, whose worth is in
their assertions, so they are not counted.

.. list-table:: Outputs below ``build/coverage``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``coverage.txt``
     - Figures per unit and for the design, exclusions and misses
   * - ``merged.dat``, ``merged.info``
     - Merged coverage data, and the same as LCOV
   * - ``annotated/``
     - Sources with the count of every point. Uncovered points are marked
       ``%00``
   * - ``fcov.txt``
     - Functional coverage report

Cost of counting
~~~~~~~~~~~~~~~~

The C++ of the counting build of ``mkb_top`` and of the ``mkb_tag``
testbench is compiled at ``-O1``, because at Verilator's default of ``-Os``
the counting build of ``mkb_top`` takes most of an hour on a loaded machine.
The other unit testbenches are compiled at ``-O0`` (see `Unit builds at
-O0`_). Counting does not slow the top-level tests. The top-level figures below
come from ``dv/run_top.py --jobs 1`` with ``MKB_JOBS=1`` (one compile job) on
``test_posted_random``, ``test_read_random`` and ``test_contain_random``.
The unit figures come from one build of the ``mkb_tag`` testbench with
``--build-jobs 1`` and one run on seed 1. Every figure was taken on the
shared 8-core machine at a load average of 25 to 30, so only their ratios
carry over to an idle machine.

.. list-table:: Cost of counting, measured on a loaded machine
   :header-rows: 1
   :widths: 34 12 22 32

   * - Build
     - C++
     - Build time
     - Run time
   * - ``mkb_top``, plain
     - ``-Os``
     - about 950 s
     - 203 s for the three tests
   * - ``mkb_top``, counting
     - ``-O1``
     - about 470 s
     - 185 s for the three tests
   * - ``mkb_tag`` testbench, plain
     - ``-Os``
     - 428 s
     - 8.2 s of CPU time
   * - ``mkb_tag`` testbench, counting
     - ``-O1``
     - 375 s
     - 8.7 s of CPU time

Because the counting build at ``-O1`` compiles faster than the plain build at
``-Os`` and runs as fast, ``make test`` builds only the counting one, and
counting costs CI no time.

The two builds must draw the same random stream, or a seed means different
stimulus in each. Verilator 5.052 calls a function on the right of ``&&`` or
``||`` whatever the left side gives in a plain build, and skips it as the
language requires in a counting build. The ``mkb_tag`` testbench drew with
``pct()`` there in four places, so seed 1 made 216,774 checks in the plain
build and 205,708 in the counting one, both passing. Those draws now sit
under an explicit ``if``, and both builds make 205,708 checks on seed 1,
192,827 on seed 2 and 224,024 on seed 3, which is what the counting build
made before. Draws inside the conditions of ``?:`` are taken in order by
both builds. The testbenches of ``mkb_cplbuf``, ``mkb_pbuf``, ``mkb_rx``,
``mkb_split`` and ``mkb_xlat`` still draw inside ``&&`` or ``||``, so their
plain and counting builds may differ in the same way.

Unit builds at -O0
~~~~~~~~~~~~~~~~~~

Most unit testbenches run for a few seconds and take minutes to compile, so
``scripts/run_units.sh`` compiles their C++ at ``-O0``, the Verilator runtime
included. At ``-O0`` the ``mkb_cfg`` testbench took 53 s to 59 s of CPU time to
build against 161 s at ``-O1``, and its run on seed 1 took 2.3 s against 0.2 s. The
``mkb_tag`` testbench is the exception, because at ``-O0`` its run on seed 1
had used more than 175 s of CPU time when it was stopped, against 8.7 s at
``-O1``. ``MKB_OPTIMIZED_UNITS`` names the testbenches compiled at ``-O1``
(default ``mkb_tag``). The table gives the CPU time of each counting build at
``-O0`` and of its longest seed, from ``scripts/run_units.sh`` with
``MKB_OPTIMIZED_UNITS=`` on two cores of the shared machine at a load average
of about 30.

.. list-table:: Unit testbenches compiled at -O0, CPU time
   :header-rows: 1

   * - Testbench
     - Build
     - Longest run of seeds 1 to 3
   * - ``mkb_cfg``
     - 59 s
     - 2 s
   * - ``mkb_cplbuf``
     - 221 s
     - 18 s
   * - ``mkb_db``
     - 37 s
     - 3 s
   * - ``mkb_edit``
     - 30 s
     - under 1 s
   * - ``mkb_err``
     - 24 s
     - 5 s
   * - ``mkb_order``
     - 42 s
     - 2 s
   * - ``mkb_pbuf``
     - 236 s
     - 16 s
   * - ``mkb_rx``
     - 36 s
     - 1 s
   * - ``mkb_split``
     - 163 s
     - 9 s
   * - ``mkb_tag``
     - 98 s
     - over 175 s on seed 1 (stopped)
   * - ``mkb_tag_replay``
     - 36 s
     - under 1 s
   * - ``mkb_tx``
     - 41 s
     - under 1 s
   * - ``mkb_xlat``
     - 51 s
     - 3 s

These builds were made with Verilator's gate optimization, which
``scripts/run_units.sh`` now leaves out, and without ccache. The ``mkb_tag``
testbench is now also built with its functions cut at 200 statements (see
`Build time`_).

Results
~~~~~~~

The figures below come from the coverage stage of the two-core run of
``.ci/run`` on the tree at commit ``2e13e2a`` (see `Continuous
integration`_), so from
``make test`` followed by ``make coverage-report``. They merge every unit
testbench on seeds 1, 2 and 3 (39 runs, all passed) and the 146 top-level
tests of CI's set on seed 1, which all passed. Every unit and the design meet the target,
so there is no miss and no exclusion was added.

.. list-table:: Line and branch coverage from ``make coverage-report``
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Target
   * - mkb_cfg
     - 708 of 719, 98.5 %
     - 229 of 230, 99.6 %
     - met
   * - mkb_cplbuf
     - 513 of 515, 99.6 %
     - 194 of 196, 99.0 %
     - met
   * - mkb_db
     - 137 of 137, 100 %
     - 68 of 68, 100 %
     - met
   * - mkb_edit
     - 226 of 226, 100 %
     - 86 of 86, 100 %
     - met
   * - mkb_err
     - 150 of 150, 100 %
     - 52 of 52, 100 %
     - met
   * - mkb_order
     - 250 of 250, 100 %
     - 94 of 94, 100 %
     - met
   * - mkb_pbuf
     - 250 of 250, 100 %
     - 120 of 120, 100 %
     - met
   * - mkb_ram
     - 21 of 21, 100 %
     - 20 of 20, 100 %
     - met
   * - mkb_rx
     - 388 of 399, 97.2 %
     - 242 of 244, 99.2 %
     - met
   * - mkb_split
     - 308 of 308, 100 %
     - 132 of 132, 100 %
     - met
   * - mkb_tag
     - 660 of 665, 99.2 %
     - 320 of 324, 98.8 %
     - met
   * - mkb_tx
     - 463 of 463, 100 %
     - 200 of 200, 100 %
     - met
   * - mkb_xlat
     - 403 of 404, 99.8 %
     - 191 of 192, 99.5 %
     - met
   * - design
     - 4477 of 4507, 99.3 %
     - 1948 of 1958, 99.5 %
     - met

Few whole lines never ran. In ``mkb_rx`` they are the case of the receive
realignment in which a TLP end meets an end already held in the skid
register, and one load case of the request FIFO. In ``mkb_cfg`` they are the
constant function that gives the reset value of the function configuration
and the saturation of an event counter. The other misses are single points
on lines that ran. ``build/coverage/annotated`` marks a line that never ran
with ``%00`` and a line with a missed point with ``~``.

Every functional bin of ``dv/tb/fcov.py`` was hit (31 of 31, from 146
``fcov.json`` files). The rarest are ``credit stall: transmit PD``,
``credit stall: transmit CPLD`` and ``corner: double-bit error after the
header left``, each hit twice.


Formal proofs
-------------

Each SymbiYosys proof has its own ``formal/*.sby`` file with its harness
beside it. You run one from the ``formal`` folder with ``sby -f <name>.sby``.
Every proved property is also a concurrent assertion in a bound checker, so
it is checked in every simulation as well.

Ordering proof
~~~~~~~~~~~~~~

``formal/mkb_order_posted.sby`` proves on ``mkb_order`` that a posted TLP at
the head of the posted queue leaves within four cycles in which its posted
credits suffice (or its header fails parity, which needs no credits) and the
output register toward ``mkb_tx`` can take a record. Leaving means that it is
selected or discarded. The count of such cycles is kept in
``posted_wait_reg`` of the checker ``mkb_order_progress_sva``, which holds
through cycles in which ``mkb_tx`` stalls and restarts when the head leaves
or its credits fall short. The property ``a_posted_progress`` states
``posted_wait_reg < 4``. The helper ``a_posted_wait_round`` states that a
non-zero count never exceeds the index of the last queue that won the round
robin, and it makes the property provable by induction.

The harness starts in reset and leaves every other input free in every
cycle: the three other queues may fill, stall for any time on their credits
or fences, and be cancelled or flushed, and credits, refunds, ``down`` and
``usable`` may change at any time. The only reduction is in the harness,
which replaces the two RAM wrappers by a model that returns any word on
every read, so the local completion and non-posted heads can take every
value the real RAMs could give them. The shipped RTL is read unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Engine
     - smtbmc with yices, ``mode prove``, base case and induction at depth 8
   * - Result
     - PASS, successful proof by k-induction
   * - Run time
     - 15 s wall clock on a shared 8-core machine
   * - Sanity check
     - A copy of ``mkb_order_arb`` with fixed priority, posted last, fails the
       base case at step 5

The same checker is bound in the ``mkb_order`` unit testbench and in every
top-level build through ``rtl/sva.f``.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds deliberate test bugs. Each
row is a one-line fault in the RTL of one unit, given as the line's old and
new text, and it is applied to a copy of ``rtl/`` for one run of that unit's
own testbench. No mutant is ever built into the product, and no switch in the
RTL selects one.

A mutant is killed when its testbench fails a check, when a bound checker
assertion fires, or when the testbench's own cycle watchdog trips. A build
error, a crash without a verdict or a wall-clock time-out is an error, never a
kill, and fails the run. The time-out is 1,500 s per row unless you set
``MUTANT_TIMEOUT``. It leaves room for the ``mkb_tag`` testbench, the slowest,
which ran for 677 s on a heavily loaded 8-core machine.

Drawing rows
~~~~~~~~~~~~

``scripts/draw_mutants.py <unit> --count N`` collects every line of
``rtl/<unit>.v`` and ``rtl/<unit>_*.v`` to which an operator of the fixed
list below applies, skipping declarations, comments and lines already in the
table. It sorts them into control lines (a condition, a selection, or a
valid, ready, state, enable, hold, push, pop or grant signal) and data lines,
and draws half of the rows from each with ``shuf``, whose random source is
filled from a seed. Each line gets the first operator of the list that
matches it outside bit selects. Without ``--seed`` the script takes a fresh
random seed, and every draw is recorded in ``dv/mutants/draws.tsv`` with its
seed, unit, commit and row ids. To repeat a draw, check out the recorded
commit with the table as it was before the draw and give ``--seed``.
After a unit is rebuilt, ``--since <commit>`` limits the draw to the lines
added or changed since that commit, and the record keeps that commit too.
The rows of ``mkb_tx``, ``mkb_pbuf``, ``mkb_tag`` and ``mkb_cplbuf`` from
M97 on were drawn this way from the lines of their rebuilds. M125 and M126
were not drawn. They drop ``rst_n`` from the gates that keep ``m_tx_valid``
and ``m_rd_valid`` of ``mkb_tx`` low in reset.

.. list-table:: Operators, tried in this order
   :header-rows: 1
   :widths: 30 30

   * - Old text
     - New text
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``>=``, ``>``, ``<``
     - ``>``, ``>=``, ``>=``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - ``&``, ``|``, ``^``
     - ``|``, ``&``, ``&``
   * - ``!``, ``~``
     - removed

A row leaves the table only when its line is gone or it does not build.
``scripts/draw_mutants.py --refresh`` follows every row through ``git diff``
from the commit that wrote it to the current tree, updates its line number,
and drops the row if its line was changed or removed. Later draws only add
rows, and ids are never reused.

Running the mutants
~~~~~~~~~~~~~~~~~~~

``make mutants`` runs every row of the units listed in
``dv/mutants/enabled.txt``, and CI runs it on every change. To run chosen
rows, give their ids::

   MKB_JOBS=2 scripts/mutants.sh build/mutants M51 M52

The rows of a unit share one testbench build. ``scripts/mutant_copy.py``
writes a copy of ``rtl/`` into the build folder in which the mutated
expression of each row is replaced by a choice between its new and its old
text, made at run time by the package variable ``mkb_mutant::sel``. For M47
the line ``if (lane_active[1] && lane1_bits[0]) begin`` becomes::

   if (((mkb_mutant::sel == 47) ? (lane_active[1] || lane1_bits[0]) : (lane_active[1] && lane1_bits[0]))) begin

The selector is the number of the row id. It is read from ``+mutant=<n>``
when the package is initialized, before any process of time 0 runs, and 0
selects the original design. The generator finds the changed tokens by
comparing the row's old and new line, on the line that the old text matches
nearest to the recorded line number, and widens them to a complete
expression. This is the content of the smallest enclosing parentheses, the
item of the smallest enclosing braces or argument list, or, at statement
level, the right-hand side up to its semicolon, which may be on a later line.
The new text is written on one line, so every later line keeps its number.
A row is instead applied to its own copy of ``rtl/`` and built alone, as
before, in these cases:

- its change lies in an index, a parameter, localparam or genvar, a
  declaration, a generate condition or a case label,
- its span overlaps the span of an earlier row in the same file,
- the Yosys check of its file fails, or the muxed build of its unit fails.

Before the build, Yosys checks every muxed file. The generator writes the
file with the selector replaced by 0 and by the number of each of its rows,
and each copy is compared with the original file (for 0) or with the file
that ``scripts/apply_mutant.py`` gives for that row. Both modules are
elaborated alone, with the modules they instantiate as black boxes. Every
register and every child instance is cut into ports (``expose -evert-dff``
and ``expose -evert``), so the registers of the two copies are matched by
name, and ``sat -prove`` shows that the combinational miter of the two never
differs. A file with any failed check is left unmuxed, and all of its rows
are built alone. The logs are in ``<build>/mutants/<unit>/proof``.

Each unit is built once at ``-O0``, because the C++ build takes most of a
unit's time. ``mkb_tag`` is built at ``-O1``, which doubles its build time
and cuts its run to about a tenth, because its control and its surviving
rows run to the end. The builds leave out Verilator's gate optimization and
compile the Verilator runtime through ccache, as the unit testbenches do (see
`Unit builds at -O0`_). The original design is run first as a control, on seed 1 with
``+verilator+rand+reset+2``, and it must pass as in ``make test``. If it
fails, every row of the unit is an error. Then each row runs on the same
seed with ``+mutant=<n> +first_fail``. With ``+first_fail`` the check
function of a unit testbench prints its summary line and calls ``$finish``
at the first failed check, so a killed mutant stops early. Without it the
testbenches run as before. The units whose Yosys checks and build took
longest (``mkb_tag``, ``mkb_db``, ``mkb_pbuf``, ``mkb_cplbuf`` and
``mkb_split``) are prepared first, then the others in order of source size,
the largest first, so that the run does not end on one long preparation.
The rows of a prepared unit go ahead of the work that is still queued, the
rows listed as equivalent or waived first, because they run to the end.

.. list-table:: Settings of ``scripts/mutants.sh``
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``MKB_JOBS``
     - the number of cores, at most 2 in CI and 4 elsewhere
     - builds, checks and runs at once
   * - ``MUTANT_TIMEOUT``
     - 1500
     - wall-clock limit of one run in seconds

The run prints each unit's Yosys checks, each muxed row's original line and
mux, and one verdict per row as it ends. It closes with the verdicts in table
order, the counts of killed, proved equivalent, waived, survived and error
rows, and the line ``mutants: <killed> passed, <failed> failed``, in which a
mutant proved equivalent counts as passed and a waived one counts in
neither.

Survivors
~~~~~~~~~

A survivor gets a new check in its unit testbench, or it is proved
equivalent with ``scripts/prove_equivalent.sh <id>``, which is recorded in
``dv/mutants/equivalent.tsv``. The script first runs eqy on the mutated
module, with registers matched by name and the RAM macros as black boxes.
Set ``PROVE_METHOD=miter`` to skip it. A mutant whose difference lies only in
states that cannot be reached fails eqy, so the script then builds a miter of
the two copies in SymbiYosys, first of the mutated module and then of the
whole unit. ``formal/miter_harness.py`` writes the harness from the unit's
port list. Both copies start with every register at zero, see ``rst_n`` low
in the first cycle and the same free inputs after it, and the harness asserts
in every later cycle that each output of the two copies is equal. The RAM
simulation models are read in (Yosys reads the units with ``-nosynthesis``,
because its implied ``SYNTHESIS`` define would select the macros), with their
injection ports idle. ABC first
merges the registers that the two copies share by signal correspondence
(``&scorr``), which starts from the common reset state, and pdr then proves
that the assertions hold in every reachable state.

The rules of ``formal/miter_rules.tsv`` adapt a miter to one mutant. A
qualified output is compared only while its qualifier holds, for example a
data output only while its valid is set, where the unit that reads it ignores
it otherwise. An assumption restricts the inputs of a module that is proved
alone to what its unit can give it. A param rule builds both copies with a
parameter set to a smaller value, for a unit whose full size does not fit the
solver, and a proof made that way states its size. Every rule gives its
reason, and a rule whose reason rests on a simulation check rather than on
the wiring says so.

A mutant whose copies keep a register that differs for good, but only where
nothing reads it, defeats signal correspondence, because every register fed
from it then differs in the induction step as well. For such a row, set
``PROVE_METHOD=cut``. The script then cuts every register of both copies
into an input for its present value and an output for its next value, and
``formal/cut_harness.py`` writes an invariant: the two copies hold equal
registers, except those that a relate or build rule names. A relate rule
gives the relation that replaces their equality, and a build rule gives the
mutated copy's register as a function of the original's. One check in abc
(``dc2``, ``fraig``, then ``pdr``) shows that the invariant holds after a
cycle with ``rst_n`` low from any state that the two copies share, and that
from any state that meets it, the outputs are equal and the next state meets
it again. Because equal registers are one input for both copies, Yosys merges
the logic that they share, and the check sees little more than the cone of
the mutated line. A start rule of zero makes the first cycle start from all
registers at zero, as the plain miter does. Where two names hold one
register, the harness ties them together after the first cycle. A
non-equivalent row of the same unit must fail the same check, and the proof
records one that does.

A survivor that neither method proves is waived in
``dv/mutants/waivers.tsv`` with its reason. The requirements allow two
waived rows.

Mutant results
~~~~~~~~~~~~~~

The table holds 104 rows. In the past a row left it whenever its line was
changed or removed, also while it survived or was waived. A row that left in
either state comes back with its original id and fault, on the line that
now does its job. The table below lists every row that ever left, with its
last verdict before it left. Before the per-row list of this section was
kept, only the number of killed rows was recorded, so the killed verdicts of
M05 to M44 come from those totals.

.. list-table:: Rows that left the table
   :header-rows: 1
   :widths: 10 14 22 54

   * - Row
     - Unit
     - Verdict when it left
     - Reason, and where it is now
   * - M08
     - ``mkb_order``
     - waived
     - The sweep of the local completion queue moved into a queue module.
       Back on ``sweep_reg`` of ``mkb_order_ramq``, which now holds that
       queue (``u_local``) and the non-posted queue
   * - M56
     - ``mkb_rx``
     - waived
     - Its statement was realigned by one space. Back on the same reset of
       ``credit_pd_reg``
   * - M39, M49, M106
     - ``mkb_tag``
     - waived, waived, survived
     - Rebuild of the tracker (the reset of ``em_hold_reg``, the ``freed``
       output of the entry module and ``enter_quarantine``)
   * - M43
     - ``mkb_cplbuf``
     - waived
     - Rebuild of the completion buffer (default of ``second_entry``)
   * - M05, M07, M32
     - ``mkb_order``
     - killed
     - Lines rewritten or gone with the RAM queues
   * - M09, M11
     - ``mkb_edit``
     - killed
     - Lines rewritten
   * - M12, M14, M15, M35
     - ``mkb_tx``
     - killed
     - Lines rewritten, M35 in the rebuild of the unit
   * - M36
     - ``mkb_tx``
     - killed
     - The closing beat of a TLP open at a down and its register are gone
       with review finding R41, and no line does its job now
   * - M17
     - ``mkb_rx``
     - killed
     - Line rewritten
   * - M18
     - ``mkb_rx``
     - killed
     - The receive record keeps TD as received, so no line clears it. Egress
       headers have TD clear because ``mkb_edit`` builds DW0 from its fields
   * - M23, M60
     - ``mkb_xlat``
     - killed
     - Lines rewritten, M60 by the change of the old link's requests
   * - M41
     - ``mkb_tag``
     - killed
     - Line gone with the new tracker files
   * - M42, M44, M111, M112, M113
     - ``mkb_cplbuf``
     - killed
     - Rebuild and rework of the completion buffer
   * - M66
     - ``mkb_split``
     - killed
     - Line removed by the fix of review finding R34
   * - M89
     - ``mkb_err``
     - killed
     - Line rewritten by the fix of review finding R33

The registered ports that meet the port budgets rewrote the lines of eight
rows. Each keeps its id, unit and kind of fault and now applies the same
fault to the line that does the job of its old one: M28, M29 and M65 in
``mkb_split`` (the slot decision and the head slot flag), M95 in
``mkb_cfg`` (the outstanding flag of the held access port), M34 and M97
in ``mkb_tx`` (the gap hold
count and ``s_tx_ready``), M107 in ``mkb_tag`` (``em_hold_next``) and M114
in ``mkb_cplbuf`` (``head_move``). Apart from these, the old and new text,
file, unit and kind of every row are those it was drawn with, and only line
numbers have changed.
No id was reused. M124 was drawn in ``mkb_err`` in place of M89, so that the
unit keeps eight rows. After the fixes of R33 and R34, ``--refresh`` moved M01, M02, M04,
M22, M24, M45, M46, M87, M88, M90, M91, M92, M95 and M96 to their new lines.
The tracker change that cancels allocations in the cycle after an
originator link-down and registers the corrected context words of the
completion lanes moved M107 to M110. The fix of review finding R37 moved
M39, M107 and M108 in ``mkb_tag_emit.v``, and the eleven rows of
``mkb_tag`` were then run again (``MKB_JOBS=1 scripts/mutants.sh
build/mutants`` with their ids, 583 s). Eight are killed, M39 and M109
survive the testbench and their induction proofs pass again on the changed
tracker (110 s and 76 s of wall-clock time), and M106 stays waived.
M63 and M64 were moved by hand to the
lines that ``--refresh`` finds for them after R34, without the other moves
that it proposes for rows of other units.

M43 (``mkb_cplbuf``) left the table with the rework of the completion
buffer while it was waived, so it is back with its id and its fault. It set
the default of the second queue entry of a column write to all ones. The
pointer queues keep no entry value of their own, and the granule data of a
write gets its default in ``mkb_cplbuf_fill``. Since the cuts between the
parts were registered, that default is the one of ``first_data``, the open
granule of half 0, and the row puts the same fault on that line. The same
change moved M119 from the
compare of a column's queued rows to the compare of the writes it queues
(``held_same``), which now does that job, with the same fault.

The verdicts below come from one pass of ``make mutants`` over the whole
table on this tree, in the CI run of `Continuous integration`_, which took
900 s on an 8-core machine. Every row of the 104 has a verdict from that
pass. 93 are killed, 9 survive the testbench and are proved equivalent by a
tool, 2 are waived with their reasons, and none survives unchecked or ends
in an error, so ``make mutants`` passes. The proofs of M39 and M109 were
run again on this tree, whose tracker answers failed and late reads first,
and pass in 62 s and 67 s of wall-clock time. CI runs the same target on
two cores (see Run time below).

.. list-table:: Mutant verdicts per unit, one pass on this tree
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Proved equivalent
     - Waived
     - Survived
     - Error
   * - ``mkb_cfg``
     - 8
     - 6
     - 2
     - 0
     - 0
     - 0
   * - ``mkb_cplbuf``
     - 9
     - 7
     - 2
     - 0
     - 0
     - 0
   * - ``mkb_db``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``mkb_edit``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``mkb_err``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``mkb_order``
     - 9
     - 8
     - 0
     - 1
     - 0
     - 0
   * - ``mkb_pbuf``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``mkb_rx``
     - 9
     - 6
     - 3
     - 0
     - 0
     - 0
   * - ``mkb_split``
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - ``mkb_tag``
     - 11
     - 8
     - 2
     - 1
     - 0
     - 0
   * - ``mkb_tx``
     - 9
     - 9
     - 0
     - 0
     - 0
     - 0
   * - ``mkb_xlat``
     - 9
     - 9
     - 0
     - 0
     - 0
     - 0
   * - All
     - 104
     - 93
     - 9
     - 2
     - 0
     - 0

The earlier verdicts of the rows came from several partial runs of the
one-build-per-row runner on older trees. Each row is killed or survives in
the one pass as it did in those runs. M96 and M115, waived before, and M109,
which survived without a proof, are now proved.

The rows that are not killed are these:

- M37 (``mkb_rx_cpl``) and M94 (``mkb_cfg_bar0``) are proved equivalent by
  eqy, as ``dv/mutants/equivalent.tsv`` records.
- M52 (``mkb_rx_fifo``) is proved equivalent by the miter of
  ``mkb_rx_fifo`` from reset (``PROVE_METHOD=miter
  scripts/prove_equivalent.sh M52``). The proof assumes the FIFO's contract
  in ``formal/miter_rules.tsv``. ``mkb_rx`` meets it by its wiring, except
  the bound of six entries, which only its checker asserts in simulation. The
  same harness finds a counterexample at step 10 when the last entry is
  loaded with the wrong write port, so the assumptions do not hide a real
  difference.
- M56 (``mkb_rx``) is proved equivalent by a miter of ``mkb_rx`` from reset
  in which every register is an output of both copies and is compared too
  (``PROVE_METHOD=miter PROVE_EXPOSE=1 PROVE_ENGINE="smtbmc yices"
  PROVE_DEPTH=3 scripts/prove_equivalent.sh M56``). The mutant resets
  ``credit_pd_reg`` to all ones. Reset also sets ``flush_prev_reg``, so the
  count is reloaded from ``pfc_load_pd`` in the next cycle, and in that
  cycle ``s1_valid_reg`` is clear and no TLP reaches the credit check. The
  qualify rule in ``formal/miter_rules.tsv`` lets the two counts differ only
  while ``flush_prev_reg`` is set and ``s1_valid_reg`` is clear. Like every
  comparison of the harness it is asserted, not assumed. With every register
  compared the property is inductive, and smtbmc proved it by k-induction at
  depth 3 in 13 minutes. Depth 3 covers the read register of the IDO bucket
  memory, the only register that ``expose -dff`` leaves out. abc pdr on the
  same miter had not finished after 6 minutes and was stopped. Without the
  rule the same harness fails at step 1 on the two counts, so the registers
  are compared.
- M08 (``mkb_order``) is waived (``dv/mutants/waivers.tsv``). It resets
  ``sweep_reg`` of ``mkb_order_ramq`` to all ones, in both the local
  completion queue and the non-posted queue, so the sweep reaches every
  slot one cycle after the original does and sets each reached flag one
  cycle later or up to a round earlier. The flag leaves the unit only as the
  FDONE bit of ``m_tx_rec``, which ``mkb_tx`` does not read, and
  ``head_reached`` also compares the fence with the retired count directly,
  so the phase of the sweep can change when an entry leaves only for a fence
  that is left without its flag until it is nearly half the count range
  behind. The specification requires only that the flag is set long before
  the count advances half its range, so no test can check the phase. The
  miter of ``mkb_order`` from reset (``PROVE_METHOD=miter
  PROVE_TOPS=mkb_order scripts/prove_equivalent.sh M08``) compares the
  record without its FDONE bit and assumes that a fence arrives without its
  flag only within 4,096 of the retired count, as the rows in
  ``formal/miter_rules.tsv`` say. It merged to 78,778 cells, because the
  sweep reaches the arbitration, and abc pdr stopped at its limit of
  1,200 s on a shared core in frame 5, without a counterexample or a proof.
  A proof would need invariants that bound how far the retired count can
  run while a slot waits for the sweep. A retire record and the counts
  gathered in the posted queue can advance it by up to 2,046 in one cycle,
  so that bound depends on the posted queue as well, and it was not written.
  No test can kill the row and no proof decided it, so it takes one of the
  two waivers that the requirements allow.
- M109 (``mkb_tag``) is proved equivalent by k-induction on a miter of the
  whole unit at 8 tags (``PROVE_METHOD=induction scripts/prove_equivalent.sh
  M109``). It sets the reset value of ``last_reg`` to all ones. The flag of
  a tag is read only by the emitter, at its read index and at its walker's
  index, and every allocation loads it from the record. The script flattens
  both copies and writes a harness that asserts, in every step, that every
  output and every register pair are equal, except ``last_reg``.
  ``formal/mkb_tag_last_invariants.sv`` adds a flag per tag that the
  allocation decode of the original copy sets, and asserts that the two
  ``last_reg`` differ only at tags not allocated since reset. To make this
  inductive it also asserts that every entry out of idle was allocated, that
  every tag that the emitter reads, follows, walks or queues for its walker
  is an allocated tag inside the table, and that the link word behind every
  successor flag names one. Both copies start from the same zero state,
  reset is held in the first cycle and may come again in any later one, and
  no input is restricted. The base case and the induction step at depth 1
  passed with smtbmc and bitwuzla in 55 s of solver time. Two runs on
  scratch copies show that the harness can fail. With the flag loaded as 1
  at every allocation in the mutated copy, the induction step fails on the
  relation of the flags, and without the invariant on the walker's tag it
  fails on ``hand_reg``. The context copies are the plain model of the
  tracker proofs, which ``mkb_tag_ram_equiv`` proves equal to the coded copy
  while no error is injected, so a word miscorrected by three or more flips
  is not covered. The committed param rule builds both copies at 8 tags.
  With the rule set to 32 and to 64 tags the proof passed as well, in 108 s
  of solver time at 32 tags and in 5 minutes of wall-clock time at 64 tags,
  which needed 4.5 GB of memory. At 128 and 256 tags its front end ran out
  of a 2.6 GB limit on address space, so the full size is not proved. The
  param rule in ``formal/miter_rules.tsv`` gives the reason why the argument
  does not depend on the tag count. The proof is not part of ``make prove``,
  because its mutated copy is made by the script. The earlier miter from
  reset with pdr (``PROVE_METHOD=miter``) did not finish in 5,400 s. Signal
  correspondence merged only about 1,100 of its 10,400 registers, because
  the relation of the two copies' flags is no equivalence of registers.
- M39 (``mkb_tag``) came back on the line of ``mkb_tag_emit.v`` that now
  resets ``em_hold_reg``. The mutant sets the flag in reset, so the copies
  differ in it in the cycle after reset. The flag is read only together
  with ``notag_valid_reg``, which reset clears, and both copies load it
  again from the same terms. The row survives the testbench and is proved
  equivalent by the same method (``PROVE_METHOD=induction
  scripts/prove_equivalent.sh M39``, 8 tags).
  ``formal/mkb_tag_hold_invariants.sv`` asserts that the two flags differ
  only while no answer without tags waits. The proof passed in 56 s of
  solver time, with the plain context copies as for M109.
- M49 (``mkb_tag``) came back on the line of ``mkb_tag_state.v`` that now
  builds the freed vector. The mutant reports every busy entry that stays
  busy as freed, so the free count runs ahead of the idle tags. The bound
  assertion ``a_free_count`` stops the run in its first phase. A build of
  the same copy without the bound checkers fails the testbench's own check
  that all 256 tags are free at quiescence, first at cycle 221 with a free
  count of 483.
- M106 (``mkb_tag``) is waived (``dv/mutants/waivers.tsv``). It came back
  on the line of ``mkb_tag.v`` that now stamps the quarantine generation, in
  the cycle after the entry enters quarantine. The mutant stamps instead in
  every cycle in which the entry is not quarantined and was not in the cycle
  before, so a quarantined entry keeps the generation of the cycle in which
  it entered. The two differ only when the generation steps in that cycle.
  The tag is then freed one period earlier than by the original, at the
  earliest one period and two cycles after it entered, where the original
  frees none before one period and three cycles. The specification allows
  one to two periods after entry and does not show the generation steps at
  any port, so no test that checks the specification can kill the row, and
  the mutant is not equivalent. This reading of the RTL has not been checked
  by a tool run. A bounded search for a trace in which the two copies free
  a tag in different cycles stalled at frame 9 of the about 35 that one
  quarantine period takes at the reduced timebase. The row takes the
  second waiver.
- M96 (``mkb_cfg``) is proved equivalent by the induction with cut
  registers (``PROVE_METHOD=cut scripts/prove_equivalent.sh M96``). The
  mutant sets the function bit of an APB access to the bridge-wide
  registers, so ``exec_func_reg`` and, a stage later, ``select_func_reg``
  differ from the original while their stage's target is ``TARGET_GLOB``.
  The relate rule allows exactly that, and every other register must be
  equal. The design explains why the plain miter stalled. The function bit
  also selects which deferral flag holds the arbiter, and in the induction
  step of signal correspondence the function bits can differ under a
  ``TARGET_BAR0`` target, so the grants, and with them nearly every
  register, cannot be matched. The plain miter was not run again, so whether
  the way it starts its copies also played a part was not checked. Without
  the relate rule the induction fails on ``exec_func_reg``, and M95, a
  killed row of ``mkb_cfg``, fails it as well. Both copies start in any state
  that they share, so the proof also covers the registers without reset.
- M115 (``mkb_cplbuf``) is proved equivalent by the same method on
  ``mkb_cplbuf_out``. The mutated skid head starts at entry 1, so the mutant
  keeps every record in the other entry of the pair. Two build rules give the
  mutated head as the complement of the original and the mutated skid word
  as the original with its entries exchanged, and every output is compared.
  The skid words have no reset, so this holds only from equal stale words,
  and the proof starts both copies from all registers at zero (a start rule),
  as the plain miter does. From other stale words, ``m_cp_rec`` of the two
  copies can differ while ``m_cp_valid`` is low and ``mkb_edit`` ignores it.
  A first attempt that let both copies start in any shared state, kept the
  records that the skid holds equal by a relate rule, and compared
  ``m_cp_rec`` only under ``m_cp_valid`` was stopped without a result after
  7 minutes in yices and 2 minutes in abc pdr. With the entries of the build
  rule left unexchanged, the check fails.
- M43 (``mkb_cplbuf``) is proved equivalent by the same method on
  ``mkb_cplbuf_fill``. The loop over both halves and both column parities
  assigns every lane of ``wr_data``, so its default is never seen, and the
  merged check keeps no logic of the mutated line. M116, a killed row of the
  same module, fails it. eqy split the module into 4,904 partitions
  of about 10 s each and was stopped.
- M110 (``mkb_tag``) is killed. It sets ``flush_block_reg`` to all ones in
  reset, so ``flush_busy`` is high in the second cycle after reset although
  ``egress_down`` never rose. The ``mkb_tag`` testbench checks in each of
  the first four cycles after reset that ``flush_busy`` is low while
  ``egress_down`` has stayed low, because a flush only follows a down event
  of the egress side. The mutant fails that check one cycle after reset.
  M110 and M123 were killed again in the tracker rerun, by the same checks.
- M123 (``mkb_tag``) is killed. The sweep drops the visit of every tag whose
  stamp is read in a cycle that allocates another tag, instead of only the
  visit of the tag being allocated. The directed step of the ``mkb_tag``
  testbench that kills it sends one read out with a timeout of 256 cycles
  and never answers it. In every cycle in which the sweep reads that read's
  stamp, another tag is allocated, sent and completed. The read must be
  answered with CA no earlier than its expiry and at most 272 cycles (one
  sweep round and the record pipeline) after it. On this tree the original
  answers it 214 cycles after its expiry on seeds 1 and 2 and 230 cycles on
  seed 3, and in the pass above the mutant answered it 726 cycles after its
  expiry, so the check failed.
- M105 (``mkb_pbuf``) is killed by the testbench step that reads short
  posted writes while their line is still pending in the tail register. A
  longer write that ends with a span three DWs short of its last unit is
  discarded, and the short write behind it jumps away from the pending tail
  and stays pending itself while its read already waits. The payload must
  arrive intact. In the pass above the mutant failed its first check in
  that step, a read data check of slot 5 in cycle 79,086.

Run time
~~~~~~~~

In the two-core CI run of an earlier tree (`Continuous integration`_),
``make mutants`` ran the whole table, then of 102 rows, in 1,388 s and 1,477 s of CPU time on two loaded cores,
beside the test stage. Of that CPU time the Yosys checks of the muxes took
455 s (191 s for ``mkb_tag`` and 131 s for ``mkb_db``), the twelve unit
builds 610 s (182 s for ``mkb_tag``, 109 s for ``mkb_pbuf``), the twelve
control runs 95 s and the rows 266 s. Most killed rows stop within a second
of their start, and a row that ends at the watchdog takes up to about 30 s.
The same table took 2,373 s of CPU time in the CI run before the builds
left out gate optimization and shared the Verilator runtime.

Continuous integration
----------------------

``bash .ci/run`` is the CI entry point. It runs in a fresh clone with an empty
``HOME`` and checks that Verilator, ``verilator_coverage``, slang, Yosys and
Python are on the machine. It installs the Debian packages of
``.ci/apt-packages`` (ccache) and keeps the ccache cache in ``build/ccache``,
so that every run starts with an empty cache. It then runs test and coverage
in one sequence and, beside it, lint, elab, prove and mutants in another, so
that neither leaves a core idle while the other waits on a single job.
``make test`` in turn runs the unit and top-level tests side by side, and the
unit testbenches build and run two at a time on two cores. The test stage
installs the Python packages of ``dv/requirements.txt`` into
``build/venv``. Each stage is one make target. Its output goes to
``build/ci/<stage>.log`` and to the console with the stage name in front of
each line, its wall-clock and CPU time are printed when it ends, and a stage
that fails does not stop the stages after it, but fails the run.

.. list-table:: CI stages
   :header-rows: 1
   :widths: 14 22 64

   * - Stage
     - Target
     - Checks
   * - lint
     - ``make lint``
     - Verilator ``-Wall`` and slang on the design, with and without its
       checkers
   * - test
     - ``make test``
     - Unit testbenches on seeds 1, 2 and 3 and the top-level tests of
       CI's set, all built to count coverage
   * - coverage
     - ``make coverage-report``
     - The line, branch and functional coverage of the test stage (see
       `Code coverage`_)
   * - elab
     - ``make elab``
     - Yosys structure checks of the whole design
   * - prove
     - ``make prove-ci``
     - The SymbiYosys proofs of ``formal/ci.txt``
   * - mutants
     - ``make mutants``
     - Every row of the mutant table

The requirements aim CI at half an hour, and it is allowed 60 minutes on two
cores.

The table below gives one run on this tree, from a fresh clone::

   git clone <repository> ci-clone && cd ci-clone
   env -i PATH="$PATH" HOME=$(mktemp -d) CI=true FLOW_HOME=/opt/orfs/flow taskset -c 6,7 bash .ci/run

The other six cores of the shared 8-core machine ran layouts, which held
most of its 24 GB of memory and up to 19 GB of swap during the run, at a
load average of about 10 to 12. Both the wall time and the CPU time are
therefore above those of an idle machine. The CPU time of each stage is
user and system time. The "before" column is the run before the changes of
`Build time`_, on the tree at commit ``32ac699``, which had 24 fewer
top-level tests and took 4,620 s and 9,107 s of CPU time under a similar
load.

.. list-table:: CI stages on two cores, an earlier tree
   :header-rows: 1
   :widths: 16 14 14 14 42

   * - Stage
     - Wall time
     - CPU time
     - CPU time before
     - Result
   * - lint
     - 208 s
     - 96 s
     - 81 s
     - pass
   * - test
     - 2,945 s
     - 3,566 s
     - 5,789 s
     - pass, 39 unit runs and 158 top-level tests, and the 2 known failures
       of ``dv/known_failures.txt`` failing as listed
   * - coverage
     - 14 s
     - 6 s
     - 4 s
     - pass, 31 of 31 functional bins hit, 99.4 % of lines and 99.5 % of
       branches of the design
   * - elab
     - 194 s
     - 84 s
     - 76 s
     - pass
   * - prove
     - 1,230 s
     - 801 s
     - 784 s
     - pass, 9 proofs
   * - mutants
     - 1,383 s
     - 1,448 s
     - 2,373 s
     - 102 rows: 91 killed, 9 proved equivalent, 2 waived, no survivor and
       no error
   * - whole run
     - 3,015 s
     - 6,001 s
     - 9,107 s
     - pass, 306 checks

The two sequences ended within a minute of each other (test and coverage
after 2,959 s, mutants after 3,015 s), so both cores were busy to the end.
The long tests that ``dv/run_top.py`` lists start first, longest first, so
that the test stage ends on short tests.

.. list-table:: CPU time of the test stage in the run before the 24 new tests (3,080 s, 6,081 s of CPU time)
   :header-rows: 1
   :widths: 60 40

   * - Part
     - CPU time
   * - Unit testbenches, 13 builds
     - 819 s (192 s for ``mkb_tag`` at ``-O1``, 133 s for ``mkb_pbuf``)
   * - Unit testbenches, 39 runs on seeds 1 to 3
     - 282 s
   * - Counting build of ``mkb_top``
     - 409 s
   * - The 136 top-level tests of CI
     - 2,018 s
   * - Virtual environment and the read model checks
     - about 50 s

.. list-table:: Longest top-level tests of CI in that run
   :header-rows: 1
   :widths: 60 40

   * - Test
     - CPU time
   * - ``test_read_waits_for_tags``
     - 103.0 s
   * - ``test_completion_meets_timeout``
     - 88.8 s
   * - ``test_soak``
     - 66.6 s
   * - ``test_walk_hot_reset``
     - 56.9 s
   * - ``test_contain_random``
     - 41.9 s
   * - ``test_port_down_in_stall``
     - 38.5 s
   * - ``test_read_random``
     - 38.1 s
   * - ``test_quarantine_tag_reuse``
     - 37.6 s

In that run the nine proofs took 831 s of CPU time two at a time: ``mkb_tag_once``
235 s, ``mkb_tag_once_ones`` 161 s, ``mkb_tag_reuse`` 149 s,
``mkb_tag_timeout`` 123 s, ``mkb_tag_flush`` 120 s, ``mkb_tag_once_walk``
22 s, and the two RAM model checks and ``mkb_order_posted`` 11 s together.

Build time
~~~~~~~~~~

Four changes took the CPU time of the same stages and tests from 9,107 s
to 6,081 s. Each was measured on the shared machine at the load of its
time, with at most two jobs at once.

- The top-level tests see only the ports of ``mkb_top`` and the RAM models
  through VPI (see `Running the tests`_). With every signal public, the
  model of ``mkb_top`` took about two thirds of a test's CPU time, most of
  it in the logic that Verilator evaluates again at every input change. The
  same 136 tests took 3,187 s of CPU time before and 1,374 s after, at load
  averages of about 13 and 7, and ``test_soak`` took 59.7 s against 97.8 s
  at about the same load.
- The unit testbenches and the mutant builds leave out Verilator's gate
  optimization (``-fno-gate``). Verilator itself, before the C++ compile,
  took 186 s of CPU time on the ``mkb_pbuf`` testbench, 214 s on
  ``mkb_split`` and 116 s on ``mkb_cplbuf`` with it, against 15 s, 10 s and
  12 s without it in the CI run, and their runs are as fast. The 13 unit builds took 1,218 s of CPU time
  before, at a load average of about 15.
- ccache compiles the Verilator runtime once for the unit builds and once
  for the mutant builds, in place of once per build. It took about 10 s of
  CPU time to compile in each of the 25 builds.
- The ``mkb_tag`` testbench, the one unit built at ``-O1``, has its
  functions cut at 200 statements (``--output-split-cfuncs 200``), and its
  Verilator runtime is compiled at ``-O0``. Its build took 133 s against
  165 s, and its run on seed 1 took 18.8 s against 25.0 s.

The C++ of ``mkb_top`` stays at ``-O1``. At ``-O0`` it built in 209 s
against 343 s, but ``test_soak`` took 676 s against 98 s. At ``-O2`` it
built in 758 s, and the tests were at most 15 % faster. Cutting its functions
at 200 statements saved 43 s of its build and made the tests about 10 %
slower. clang 14 built it in 380 s, and the tests ran about 10 % faster,
within the spread between runs at different loads, so the default compiler
is kept.

Regression split
~~~~~~~~~~~~~~~~

Two cores give CI about 7,200 s of CPU time within its 60 minutes, and at
least 600 s of that is kept free for the tests and design changes still to
come. To stay within it, ``make test`` leaves the long replays, the sweeps
and the second variants of a case (another seed, side, completion mode or
down event) to ``make regress``. Every line of ``dv/regress_only.txt`` names
such a test and the CI test that still covers its point. ``make test`` runs
the other 160 of the 197 top-level tests. The changes of `Build time`_ moved
no test and shortened none.

The unit testbenches alone reach every line and branch that the whole test
stage reaches (4,605 of 4,635 lines and 1,996 of 2,006 branches of the
design, from ``make coverage-report`` with a single top-level test), so the
split is bound by the functional bins and by what each top-level test
checks, not by line coverage. Every mutant row names a unit testbench as
its test. Two bins are hit by one test of CI each: a double-bit error after
the header left (``test_ecc_late_error``) and a transmit CPLD stall
(``test_local_reads_wait_for_cpld``).

The CPU times below of the tests of ``make regress`` were measured on the
tree at commit ``6dbf9be``, two jobs at a time, when every signal of
``mkb_top`` was public to VPI. They are about 1.6 to 1.9 times what the same
tests take now.

.. list-table:: Tests of ``make regress`` measured on commit ``6dbf9be``
   :header-rows: 1
   :widths: 60 40

   * - Test
     - CPU time
   * - ``test_walk_link_down``
     - 135.6 s
   * - ``test_tx_framing``
     - 120.8 s
   * - ``test_soak_seed_2``
     - 79.2 s
   * - ``test_contain_random_seed_10``
     - 58.4 s
   * - ``test_orphan_quarantine``
     - 44.0 s
   * - ``test_abort_under_backpressure``
     - 39.6 s
   * - ``test_walk_timeout``
     - 38.7 s
   * - ``test_timeout_window_abort``
     - 28.5 s
   * - ``test_link_down_requests_queued``
     - 22.7 s
   * - ``test_link_down_error_commit``
     - 20.3 s
   * - ``test_credit_init_second_down_later_cycle``
     - 16.9 s
   * - ``test_leak_a2b_all_ones``
     - 11.0 s
   * - ``test_leak_b2a_abort``
     - 10.7 s
   * - ``test_piece_records_b2a``
     - 9.1 s
   * - ``test_credit_init_later_cycle``
     - 7.5 s
   * - Sum
     - 643.0 s

Netlist runs
------------

The unit testbenches of ``mkb_order``, ``mkb_split``, ``mkb_pbuf``,
``mkb_cplbuf`` and ``mkb_tag`` also build against a synthesized netlist.
``scripts/netlist_check.sh`` defines ``MKB_NETLIST``, which removes their
reads of signals inside the unit and their bit errors through the RAM
wrapper models, so their checks at the ports run on the netlist. Without
the define each testbench is unchanged, and what each leaves out is listed
under Netlist simulation in ``doc/synthesis.rst``. The runs below were made
on seed 1, on a shared machine with a load average of about 20, and every
unit in the table has changed since, so none of them is of this tree.

.. list-table:: Netlist runs of earlier RTL
   :header-rows: 1
   :widths: 14 22 34 30

   * - Unit
     - Reset from X (``make netlist-check``)
     - Unit testbench on the netlist (``make netlist-check``)
     - Top-level smoke test (``make netlist-top``)
   * - mkb_split
     - passed, 15 outputs
     - passed, 1,052,995 checks
     - passed on an earlier netlist
   * - mkb_order
     - passed, 19 outputs
     - passed, 463,629 checks
     - passed on an earlier netlist
   * - mkb_pbuf
     - passed, 22 outputs
     - passed, 531,791 checks
     - passed on an earlier netlist
   * - mkb_cplbuf
     - passed, 10 outputs
     - passed, 89,657 checks
     - passed, build 2,932 s, test 153 s, 68 and 72 egress TLPs matched
   * - mkb_tag
     - failed, ``busy_count`` and ``free_count`` unknown from 20 and 21
       cycles after reset
     - not run, memory too short for the build
     - not run

The tracker's failure from X comes from unknown RAM read data and the
unreset ``visit_expired`` of its sweep reaching one entry's state. With
random values in place of X the counts stay right, so it is most likely X
pessimism of the gate-level run, and it is reported as a failure.

Measured results
----------------

The figures that the top-level tests measure against the requirements'
targets are given, with the test that measures each, in the README's
measured results, all from ``make test`` on this tree.

The Bus Master Enable figure runs from the end of the configuration write on
the peer's receive stream to the first egress beat of a write that is sent
once that write's completion has left, so it is an upper bound.

Random seeds
------------

The runs in this section were made on earlier trees, before the soak
triage, the tracker fixes and the commit of the old link's requests at a
down event. The results on this tree are under `Soak results`_.

``test_contain_random`` was run on seeds 1 to 12 with
``dv/run_top.py --seed N test_contain_random``. Six seeds fail, each on a
bound checker of the design, never on the model.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Seeds
     - Result
   * - 1, 2, 6, 7, 9, 12
     - Pass. Seed 2 passes because a write that starts to leave as its peer
       goes down may be counted in neither ``PEER_DROP`` nor ``TX_NULLIFIED``
       (see `Reference model and scoreboard`_)
   * - 3, 8, 11
     - ``a_init_rise`` of ``mkb_xlat`` fails two cycles after a hot reset of
       side A (3, 8) or a link-down of side B (11). Seed 3 fails the same way
       with the shim as it was before the last-cycle change
   * - 4, 5, 10
     - ``a_rec_stable`` of the ``mkb_tx`` checker fails one or two cycles
       after a link-down of B (4) or A (10) or a hot reset of A (5): the
       transmit record changes while ``s_tx_valid`` is high and
       ``s_tx_ready`` low. Seed 4 fails the same way with the shim as it was
       before the last-cycle change

``test_soak`` was run with two rounds
(``MKB_SOAK_ROUNDS=2 dv/run_top.py --seed N test_soak``) on a machine loaded
about five times over, so the times are upper bounds. The first three rows
are from the soak before its flood step was added, the others from this
version.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Seed
     - Wall time
     - Result
   * - 1 (before the flood step)
     - 226 s
     - Pass. 24 of 31 functional coverage bins hit. Never hit: a double-bit
       error after the header left and a nullified write (both slow writes
       were poisoned instead), a flush in all-ones mode, an ID-based Ordering
       completion passing a posted write, and the transmit CPLD, receive PH
       and receive NPH stalls
   * - 2 (before the flood step)
     - 61 s
     - Fails: a completion with Relaxed Ordering clear leaves on A while an
       earlier posted write from B is still queued toward A
   * - 3 (before the flood step)
     - 51 s
     - Fails: two writes that B received completely before its hot reset,
       while a third was cut off, never leave on A. The same happens with the
       tracker RTL that keeps its context in RAMs
   * - 1, 4
     - 132 s, 188 s
     - Fail: ``a_init_rise`` of ``mkb_xlat`` two cycles after the hot reset
       (1) or link-down (4) of side A in round 1
   * - 2
     - 195 s
     - Fails: ``a_rec_stable`` of the ``mkb_tx`` checker at the link-down of
       side A in round 1

The rows above were run on trees before the fixes of the two checkers and
of the receive side at a hot reset. On this tree, seed 1 (the CI seed)
passes its two rounds in ``make test``, and the other seeds have not been
run again.

Seed 10 used to fail in the model, which expected a completion received in
the cycle before the peer's link-down to be flushed with CA. The shim had
abandoned that cycle's beat although the bridge took it, so the model never
saw the completion. It now samples the last cycle before a side is down
first, and seed 10 now passes.

Not tested yet
--------------

- Header parity errors on the egress side after the posted buffer, in local
  completions, messages and MSI-X writes, and in a read sub-request that
  ``mkb_edit`` marks as bad. The unit tests of mkb_split, mkb_edit,
  mkb_order and mkb_tx inject them, and the ``mkb_order`` unit test drops
  read sub-requests whose DW1, tag copy or both fail parity. No header parity
  error is injected in the AER tests, so Uncorrectable Internal Error is
  reached through ECC errors only.
- The advertisement in the first cycle of down. ``init_valid`` is still
  high there with the previous link's values, because it is registered, so
  the advertisement checks start in the second cycle of down.
- Tracker cases 2, 3 and 4 of the protocol models at the top level. They need
  cycle control and run in the mkb_tag unit testbench.
- The 64 ms timeout setting at the top level. The mkb_tag testbench checks
  the expiry compare at that setting with a read whose stamp is ten ticks
  short of the timeout, so the tick counter itself never runs for the full
  1,600,000 ticks.
- Seeds other than those that CI runs, except ``test_contain_random``, which
  was run on seeds 1 to 12 (results below), and five tests run once on seed
  10. Every bound checker now stays off until it has seen reset, so
  Verilator's random initial state no longer fires them at time 0.
- Uncorrectable errors in the tracker's lane, emitter, stamp and link
  copies at the top level. ``test_tracker_context_errors`` covers the
  allocation count copies only.
- The error vector under random traffic (see `Soak test`_).
