# Markab-NTB

Markab-NTB is a PCIe 5.0 x8 non-transparent bridge between two independent
PCIe hierarchies, for the controller interconnect of a dual-controller NVMe
storage array. Each side sees one Type 0 endpoint function. A request that
hits an enabled window on one side leaves on the other side as a request of
that side's function. Both transaction-layer ports are 1024 bits wide with up
to two TLP starts per beat, and the whole bridge runs on one 400 MHz clock.

```
 Direction A2B (B2A is the same with the sides exchanged)

 s_rx_a ─► mkb_rx[A] ─► mkb_xlat[A] ─► mkb_pbuf[A2B] ─► mkb_split[A2B] ─► mkb_edit[B] ─► mkb_order[B] ─► mkb_tx[B] ─► m_tx_b
                           │   ▲         writes                │ reads                                        │
                    local  │   │ register                 tags │                       departures           │
                           ▼   │ port                          ▼                                            │
                         mkb_cfg                         mkb_tag[A2B] ◄─────────────────────────────────────┘
                 (functions, BAR0, APB,                        │ verdicts          ▲
                  arbiter, counters)                           ▼                   │ completions
 m_tx_a ◄─ mkb_tx[A] ◄─ mkb_order[A] ◄─ mkb_edit[A] ◄─ mkb_cplbuf[A2B] ◄──── mkb_rx[B] ◄─ s_rx_b
```

Each direction has its own posted buffer, splitter, tag tracker and
completion buffer. A forwarded read is cut into sub-requests in
`mkb_split`, which reserves one tag (and with it one 256-byte completion slot)
per sub-request before the first one leaves. The peer's completions enter on
the other side and go straight from `mkb_rx` to the tracker and the completion
buffer, which rebuilds the original request's completions in address order.
Local completions (configuration and BAR0 reads) go from `mkb_xlat` of a side
through `mkb_edit` and `mkb_order` of the same side. Per side, `mkb_err` keeps
the AER registers, raises error messages and decides when the side is usable,
and `mkb_db` keeps the doorbells, scratchpads and MSI-X state and hands MSI-X
writes to `mkb_edit` of its own side.

## Features

The features below are built and run at the top level.

- Receive parsing with two TLP starts per beat, header parity, digest strip,
  malformed checks (length, Max Payload Size, 4 KiB crossing, byte enables,
  configuration fields, TLP prefixes) and nullify. A malformed TLP returns
  the credits that the header behind any prefixes names, and the error logs
  keep every header as received. The receive side counts the partner's
  posted credits and drops a write with `RX_OVERFLOW` only beyond them. A
  write within the credits that finds no room waits, so nullified writes
  can never cost a good one.
- Forwarded posted writes and reads through BAR2/3, BAR4/5 and the
  lookup-table window (BAR1, 256 segments), with 32-entry requester-ID allow
  lists per window, translation by bit replacement, 3-DW or 4-DW egress
  format, and the peer-usable gate (link up, Bus Master Enable, bus number
  captured, function in D0). No request leaves toward a side that is not
  usable, and its MSI-X vectors wait as pending.
- Posted payload ring of 16 KiB with SECDED, cut-through for writes that leave
  as one TLP, splitting at the egress Max Payload Size, poison or nullify on
  payload errors, discard on header parity errors.
- Reads cut at 256-byte steps and the egress Max Read Request Size from the
  start rounded down to 128 bytes, with the original byte enables on the first
  and last sub-request and zero-length reads. A 32-entry read queue per
  direction returns NPH credits as reads get their tags. Its records are
  stored with SECDED, so a single bit error in a waiting read is corrected.
- A 256-entry tag tracker per direction with a region-then-block free-tag
  search, a completion port for two completions per cycle with in-order
  bypass, Byte Count, Lower Address, length, requester and completer checks,
  Unexpected Completion drop, count and log, UR, CA and CRS handling in
  completer-abort and all-ones mode, cancels and orphans. A timeout sweep
  steps down through the entries, one per cycle, so a read ends between its
  programmed timeout and that timeout plus 2 us while the answers fit on the
  requester's link, also when it still waits for tags.
  Sent tags without all their bytes are quarantined before reuse. Only the
  per-tag state and the flags needed for all tags at once are in flops, and
  the rest of each tag's context is in RAM copies, one per read port, with a
  bypass for writes in flight. Every tracker RAM word carries SECDED. A
  single flip is corrected and counted, and an uncorrectable word fails the
  read in the completion mode instead of sending data under a wrong count.
- A read sub-request whose header fails parity in the egress queue still
  returns its tag: the record carries a second, separately protected copy of
  the tag, the tracker answers the read in the completion mode and frees the
  tag and its slot.
- Containment of a peer link-down or hot reset: the tracker of the dead
  direction is flushed with synthesized completions in the selected mode,
  queued writes and reads toward the dead side are discarded and counted,
  reads from it become orphans, and the side is re-armed once its host sets
  Bus Master Enable and the flush is over. Requests that a side received
  before it went down are committed under the old link's configuration
  before its function resets, and its receive port stays closed until then,
  so posted writes of the old link still reach the peer and nothing of the
  old link is matched against reset BARs or mixes with the next link's
  requests. An error raised during that commit is logged under the old
  configuration, and no error message leaves toward the side until its
  function reset has taken effect. A dropped or poisoned old write that is
  taken from the posted buffer after the function reset is counted and
  written to the APB error log, and touches no status or message of the new
  function.
- AER status, masks, severity, First Error Pointer and header log per
  function (sticky across a link-down), and ERR_COR, ERR_NONFATAL and
  ERR_FATAL messages under the reporting enables, Unsupported Request
  Reporting Enable and SERR# Enable. A UR or CA answered with a completion
  is an Advisory Non-Fatal Error, and a BAR0 write of a wrong size is a
  completer abort of a posted request. Signaled System Error is set in the
  Status register for every ERR_FATAL or ERR_NONFATAL message sent while
  SERR# Enable is set.
- 32 doorbell bits, 16 scratchpads and 32 MSI-X vectors per function, with
  the vector map, Vector Control mask, Function Mask and pending bits. A
  doorbell's MSI-X write follows every posted write that the ringing side
  sent before the doorbell. Peer-link and error events raise their own
  vectors.
- Occupancy registers on APB for tags, quarantined tags, the read queue and
  the posted buffer of each direction.
- A 64 KiB completion buffer per direction in rotated 64-byte granule columns
  with SECDED, store-and-forward re-cutting at the requester's Max Payload
  Size and the Read Completion Boundary, poison on peer poison or an
  uncorrectable error, never nullify. Its piece records are kept in RAM as
  two SECDED copies, so a record error is corrected, poisons the piece or
  discards it, and never sends good data.
- Receive credit advertisement of 63 PH and 992 PD with a 1 PH / 32 PD reserve,
  fixed from the first cycle in which the data link layer may take it, with
  space freed later returned once the link is up, and transmit credit gating of every class with the charge taken back for
  nullified TLPs.
- Ordering fences with a reached flag, retire counting of dropped writes in
  place, round-robin selection among posted, local completion, non-posted and
  forwarded completion queues, in which posted writes are never blocked.
- Two Type 0 functions with Power Management, PCI Express, MSI-X and AER
  capabilities, BAR0 registers, and an APB register file on two
  APB4 ports with per-side counters and error logs.
- PME_Turn_Off answered with PME_TO_Ack, Set_Slot_Power_Limit captured,
  Vendor_Defined Type 1 dropped silently.

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | ports, streams, credits, registers, TLP handling, ordering, errors, resets |
| `doc/design_review.rst` | review findings, their fixes and the tests that cover them |
| `doc/verification.rst` | testbench, reference model and test plan |
| `doc/models.rst` | Murphi models of the completion protocol |
| `doc/synthesis.rst` | synthesis flow and timing per unit |
| `include/mkb_regs.h` | register offsets for software |

## Building and testing

The tools are those of the `rtl-flow` machine image: Verilator 5.052, slang,
Yosys with `read_slang`, the OpenROAD flow in `$FLOW_HOME`, and Python 3.11.
The Python packages are pinned in `dv/requirements.txt` and installed into a
virtual environment by `make venv`. cocotb 2.1.0 and cocotbext-pcie 0.2.16 are
the releases named for this project, and they run together on Verilator
5.052, so no substitute was needed.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design and on the design with its checkers |
| `make test` | unit testbenches on fixed seeds and the cocotb top-level tests, without the long tests listed in `dv/regress_only.txt`, all built to count line and branch coverage (`COVERAGE=0` turns counting off) |
| `make coverage-report` | merges the coverage of the last `make test`, gives lines and branches per unit and for the design and the functional bins, and fails below 90 % or on an unhit bin, in CI |
| `make elab` | Yosys reads the synthesis view and checks for latches, loops, undriven and multiply driven nets |
| `make prove-ci` | the SymbiYosys proofs of `formal/ci.txt`, which finish in minutes |
| `make mutants` | every row of the mutant table, one testbench build per unit, with a Yosys check of each row's mux, in CI (`make mutants-ci` is the same) |
| `make regress` | the unit testbenches and every top-level test, outside CI |
| `make soak` | the random soak and containment tests on seeds 1 to 12 (`SOAK_SEEDS` sets others) with more rounds, and the merged functional coverage, outside CI |
| `make prove` | every SymbiYosys proof in `formal/`, outside CI |
| `make coverage` | `make test` followed by `make coverage-report` |
| `make model` | Murphi models (needs the Debian package `rumur`), outside CI |
| `make synth` | ASAP7 synthesis and slow-corner timing per unit, outside CI |
| `make synth-top` | ASAP7 synthesis and slow-corner timing of the whole design with its hierarchy kept, outside CI |
| `make pnr` | layout of every block with the OpenROAD flow and its timing at both corners, one after another, with a summary at the end; it fails if any block misses (`UNIT` names some blocks instead), outside CI |
| `make netlist-check` | unit netlists from X through reset in Icarus and under their unit testbenches in Verilator (`GLS_UNITS` names the units), outside CI |
| `make netlist-top` | a short top-level test with the netlists of the units named in `GLS_UNITS` in place of their RTL, outside CI |

The test command is `bash .ci/run`. It installs ccache from Debian and runs
`make test` and then `make coverage-report`, and beside them `make lint`,
`make elab`, `make prove-ci` and `make mutants`, so that two cores are kept
busy, and it prints the wall-clock and CPU time of each stage. On commit
`32d6c9d` of this tree (later commits change only documents), in a fresh
clone with an empty `HOME` and `CI=true` on an 8-core machine, it passed
with 329 checks in 1,691 s and 7,509 s of CPU time. Of that CPU time the
test stage took 4,565 s, mutants 1,840 s, prove 930 s, lint 84 s, elab
82 s and coverage 8 s. It was not run pinned to two cores on this tree;
the two-core run of an earlier tree took 3,015 s with 6,001 s of CPU time. `make regress` runs the tests left out of CI.

## Measured results

The simulation figures below come from the top-level tests on this tree.

| figure | target | measured | make target |
|---|---|---|---|
| 64-byte posted write, first ingress beat to first egress beat, empty queues | 16 cycles or fewer | 16 cycles | `make test` (top/latency) |
| 256-byte posted writes in both directions at once, credits granted freely | 32 GB/s or more each | 34.2 GB/s A2B, 34.1 GB/s B2A | `make test` (top/throughput) |
| 256-byte posted writes both ways at once with one 64-byte read from each side per eight writes of that side alongside | 32 GB/s or more each | 32.8 GB/s each way | `make test` (top/write_throughput_with_reads) |
| 64-byte read, first ingress beat to first beat of its sub-request | reported, no target | 16 cycles | `make test` (top/read_latency) |
| Completion data for 512-byte reads, 128 outstanding, peer answers after 2 us | link rate, about 31.5 GB/s | 32.1 GB/s | `make test` (top/read_throughput) |
| 64-byte reads back to back (review finding R13) | more than 12.8 GB/s | 19.3 GB/s | `make test` (top/completion_columns) |
| Peer Bus Master Enable set to first forwarded write | 256 cycles | 35 cycles | `make test` (top/link_down) |
| Peer link-down with 256 reads outstanding, all completed on the survivor | 2,048 cycles | 300 cycles (completer abort), 301 cycles (all ones) | `make test` (top/read_link_down, top/read_link_down_all_ones) |
| Peer Bus Master Enable set to first forwarded TLP after a link-down flush | 256 cycles | 34 cycles (write), 36 cycles (read sub-request) | `make test` (top/rearm) |
| Command write of Bus Master Enable in the first configuration write after a short down or a hot reset, to the first forwarded write | 256 cycles | 20 cycles | `make test` (top/rearm_at_link_up) |
| Timed-out read, 300 reads to a silent peer, from arrival to answer, completer-abort mode | between the timeout and the timeout plus 2 us | at 10 us: 34 cycles after the timeout at the earliest, 487 cycles before the end of the window at the latest; at 20 us: 42 and 494 cycles | `make test` (top/read_waits_for_tags) |
| Timed-out reads of 256 bytes, 300 to a silent peer, all-ones mode, from arrival to answer | between the timeout and the timeout plus 2 us | at 10 us: 39 cycles after the timeout at the earliest, 60 cycles before the end of the window at the latest | `make test` (top/timeout_window_all_ones) |
| Timed-out read under a full completion load (240 reads outstanding and answered, requester MPS 128 bytes), from arrival to answer | between the timeout and the timeout plus 2 us (4,000 to 4,800 cycles at 10 us) | 4,214 cycles in completer-abort and in all-ones mode | `make test` (top/timeout_load_abort, top/timeout_load_all_ones) |
| Cells per unit instance | 60,000 or fewer | within for every unit but `mkb_cplbuf` (79,125, laid out by its parts) and `mkb_tag` (133,458 at 256 tags, laid out at the 64 tags of its layout configuration with 44,568 cells), table in `doc/synthesis.rst` | `make synth` |
| Worst setup slack per unit, slow corner, 2.5 ns, unplaced netlist, port budgets that add up to the period | 0 ps or more | +27.6 ps (`mkb_edit`) to +291.4 ps (`mkb_db`) for every unit, 0 failing endpoints, from `make synth` of an earlier tree; the units changed in this tree again with `scripts/synth.sh` on its RTL: `mkb_rx` +71.1 ps (48,247 cells), `mkb_tx` +95.5 ps (56,399), `mkb_pbuf` +104.8 ps (56,917), `mkb_cplbuf` +100.2 ps (79,125), `mkb_tag` at 256 tags +153.7 ps; table in `doc/synthesis.rst` | `make synth` (timing step) |
| Worst setup slack of the whole design, slow corner, 2.5 ns, unplaced netlist | 0 ps or more | +70.7 ps, 0 failing endpoints (worst from `m_tx_a_ready` into `u_tx_a`); +461.6 ps for the worst path from a register of one unit to a register of another; 1,061,955 cells; RTL of commit `6ebbcfe`, not repeated after the tracker, posted buffer and translation changes of this tree | `make synth-top` |
| Layout of the `mkb_cplbuf` output stage with the port budgets that add up, routed, both corners | no violation, no negative slack | `mkb_cplbuf_out`, 26,312 cells, 0 DRC violations; setup +44.6 ps (slow), +98.2 ps (fast); hold +77.4 ps (slow), +19.0 ps (fast); this tree's RTL | `make pnr UNIT=mkb_cplbuf_out` |
| Layout of the `mkb_cplbuf` fill path with the port budgets that add up, routed, both corners | no violation, no negative slack | 25,628 cells, 1 DRC violation (M3 spacing); setup -25.0 ps at 81 endpoints (slow, a miss), +177.6 ps (fast); hold +48.8 ps (slow), +4.9 ps (fast); RTL of this tree (cross select copied per 32 bits) | stages of `make pnr UNIT=mkb_cplbuf_fill` |
| Layout of the `mkb_cplbuf` column with the port budgets that add up, routed, both corners | no violation, no negative slack | `mkb_cplbuf_column`, 7,379 cells, 0 DRC violations; setup +82.3 ps (slow), +170.2 ps (fast); hold +38.6 ps (slow), +20.5 ps (fast); this tree's RTL and hand-placed floorplan | stages of `make pnr UNIT=mkb_cplbuf_column` |
| Layout of the `mkb_cplbuf` emitter with the port budgets that add up, routed, both corners | no violation, no negative slack | not routed: clock tree synthesis of this tree's RTL stopped when hold repair reached the flow's buffer limit (`RSZ-0060`) | stages of `make pnr UNIT=mkb_cplbuf_emit` |
| Layout of `mkb_tx` with the port budgets that add up, routed, both corners | no violation, no negative slack | not routed on this tree's RTL (valids gated with `rst_n`): after clock tree synthesis, with a trial floorplan that placed the packer banks in the middle of the die, every path from `rst_n` and `down` met at the slow corner (worst +15.9 ps, to `m_rd_valid`), one register path to `m_rd_valid` missed by 16.1 ps, hold missed by 22.4 ps at 2 endpoints at the fast corner, and global routing ended with 682 overflowed gcells; the configuration of this tree left 3 overflowed gcells on M6 on the RTL before the gates | stages of `make pnr UNIT=mkb_tx` |
| Layout of `mkb_err` with the port budgets that add up, routed, both corners | no violation, no negative slack | 2,584 cells, 0 DRC violations, 0 unrouted nets; setup +11.3 ps (slow), +138.2 ps (fast); hold +15.1 ps (slow), +18.5 ps (fast); this tree's RTL | `make pnr UNIT=mkb_err` |
| Layout of `mkb_rx` with the port budgets that add up, routed, both corners | no violation, no negative slack | not finished on this tree's RTL: global routing ended with no overflow and hold met with its 40 ps margin (+40.2 ps, slow), and detailed routing had not ended when this was written | stages of `make pnr UNIT=mkb_rx` |
| Layout of `mkb_edit` with the port budgets that add up, routed, both corners | no violation, no negative slack | 6,410 cells, 0 DRC violations; setup +77.4 ps (slow), +164.9 ps (fast); hold +84.4 ps (slow), +46.9 ps (fast); this tree's RTL | `make pnr UNIT=mkb_edit` |
| Layout of `mkb_split` with the port budgets that add up, routed, both corners | no violation, no negative slack | 14,630 cells, 0 DRC violations; setup +18.9 ps (slow), +196.6 ps (fast); hold +48.9 ps (slow), +16.7 ps (fast); this tree's RTL | `make pnr UNIT=mkb_split` |
| Layout of `mkb_xlat` with the port budgets that add up, routed, both corners | no violation, no negative slack | 23,889 cells, 0 DRC violations; setup +11.1 ps (slow), +111.0 ps (fast); hold +30.5 ps (slow), +18.1 ps (fast); this tree's RTL | `make pnr UNIT=mkb_xlat` |
| Layout of `mkb_db` with the port budgets that add up, routed, both corners | no violation, no negative slack | 25,490 cells, 0 DRC violations; setup +35.3 ps (slow), +308.5 ps (fast); hold +53.3 ps (slow), +42.5 ps (fast); this tree's RTL | stages of `make pnr UNIT=mkb_db` |
| Layout of `mkb_order` with the port budgets that add up, routed, both corners | no violation, no negative slack | 31,202 cells, 0 DRC violations; setup +9.0 ps (slow), +161.6 ps (fast); hold +46.5 ps (slow), +40.1 ps (fast); this tree's RTL, with a hold margin of 40 ps | stages of `make pnr UNIT=mkb_order` |
| Layout of `mkb_cfg` with the port budgets that add up, routed, both corners | no violation, no negative slack | 41,037 cells, 0 DRC violations; setup +75.4 ps (slow), +143.0 ps (fast); hold +47.5 ps (slow), +34.0 ps (fast); this tree's RTL | `make pnr UNIT=mkb_cfg` |
| Layout of `mkb_tag` at 64 tags with the port budgets that add up, routed, both corners | no violation, no negative slack | 44,568 cells, 0 DRC violations; setup +38.6 ps (slow), +137.2 ps (fast); hold +25.1 ps (slow), +21.2 ps (fast); RTL before the reset of the verdict accept register (`m_cv_accept`) of this tree | stages of `make pnr UNIT=mkb_tag` |
| Layout of `mkb_pbuf` with the port budgets that add up, routed, both corners | no violation, no negative slack | 61,520 cells, 0 DRC violations, 0 unrouted nets; setup +61.5 ps (slow), +218.2 ps (fast); hold +11.8 ps (slow), +17.6 ps (fast); this tree's RTL | stages of `make pnr UNIT=mkb_pbuf` |
| Tracker proofs at 8 tags | pass | 21 of 21 pass on this tree's tracker in about 13 minutes (two at a time): reuse by k-induction, exactly-once by k-induction in completer-abort mode (reads of up to 8 sub-requests) and in all-ones mode, the chain rule of a peer link-down by k-induction, the stale abort walk replay (depth 48, which fails on the tracker before its walker fix), race (depth 21), timeout liveness and flush (depth 48), two RAM model checks and ten cover points, each reached; the harness ties the egress receive busy flag low | `make prove`, `make prove-ci` |
| Ordering proof of `mkb_order` | pass | a posted write at the head leaves within four cycles with credits, k-induction at depth 8 | `make prove-ci` |
| Mutants | killed, at most two waived | 104 rows in one pass on this tree (`.ci/run`): 93 killed, 9 proved equivalent by a tool (eqy, a miter from reset, or induction on a miter), 2 waived with their reasons (M08, M106), 0 survived, 0 errors | `make mutants` (in CI) |
| Line and branch coverage per unit | 90 % or more each | lines 97.2 % (`mkb_rx`) to 100 %, branches 98.8 % (`mkb_tag`) to 100 %, design 99.4 % of lines and 99.5 % of branches, from every unit testbench on seeds 1 to 3 and every top-level test of CI | `make coverage-report` (in CI) |
| Functional bins | every bin hit | 31 of 31 hit by the top-level tests of CI | `make coverage-report` (in CI) |
| Murphi completion model | passes in 5 minutes | 3.6 million states, about 1 minute (three threads) | `make model` |
| Murphi pipeline model | passes in 5 minutes | 4.4 million states, about 2 minutes (three threads) | `make model` |

## Known issues

Design faults and weaknesses found and not fixed yet:

- A header parity or payload ECC error of a posted write of the old link
  that leaves the posted buffer after the function reset is reported by
  the new function, as the specification states. Only UR, CA, BAR0 drops
  and poisoned writes are kept from the new function.
- A tracker RAM word of an outstanding read with an uncorrectable error in
  its requester fields cannot be answered, so the tag and slot are freed,
  the rest of the read is aborted and the requester's own timeout ends it.
  An uncorrectable chain link is not followed and holds the later
  sub-requests of its read until a flush or reset. Both are specified and
  counted as uncorrectable internal errors.
- Two reads through a tag multiplexer remain inside the tracker's one-cycle
  state loop (the emitter's follow tag and the completion lanes' state
  read). The tracker meets the clock with +514.5 ps at 256 tags, and either
  read is the first to move a cycle earlier should that margin be lost.
- The tracker's sweep result `visit_expired` has no reset and is computed
  from stamp RAM words that were never written, and the completion lanes
  read RAM data that were never written. Started from X, the gate-level
  netlist of `mkb_tag` lets that unknown reach one entry's state about 15
  cycles after reset, and `busy_count` and `free_count` turn unknown (see
  the netlist checks below). Qualifying those reads with reset state in
  the RTL would close it, and was not done.
- A transmit port that goes down with a cut-through posted write waiting
  for its last line withdraws its read request to the posted buffer. The
  buffer keeps no state for a request it did not take, so this is
  harmless. The bound check of `mkb_tx` allows the withdrawal only at its
  down, and that of `mkb_pbuf`, which does not see the reader's down,
  allows it in any cycle.
- When a side stops being usable without going down (its host clears Bus
  Master Enable or puts the function in D3hot), a request that `mkb_order`
  has already selected, or that `mkb_tx` holds, still leaves, a few cycles'
  worth. Error messages toward a function in D3hot are not held.
- The completion timeout answers stay within 2 us only while the answers
  of the reads that time out within any 2 us fit in 403 cycles of the
  requester's link, with the posted writes that pass them, as the
  specification states. Answers of other reads do not count: the tracker
  answers failed and late reads first. The completion buffer sends
  all-ones answers somewhat slower than the link allows (about 3.4 cycles
  per 256-byte answer at MPS 128, against 3), which eats into that margin.
  In `top/timeout_window_all_ones` the last answer leaves 60 cycles before
  the end of its window.
- Back-to-back 64-byte reads return 19.3 GB/s of completion data on this
  tree, against 20.4 GB/s before the tracker's answer order changed and
  25.6 GB/s before review findings R42 to R53. That is still above the
  12.8 GB/s of review finding R13. The cause was not looked for.
- Registering the unit ports cost some cycles that no measured figure
  shows. A head slot of `mkb_split` whose end is still pending pops at
  most every other cycle. Under transmit backpressure `mkb_tx` can close a
  beat at its half when the next slot cannot fill it, and a record waits
  after a full queue, a link-down or a parity error even where it could
  have gone. An APB access takes at least three wait states, and a
  local register access from `mkb_xlat` one cycle more. A completion piece
  whose first line finds the dispatch queue of `mkb_tx` empty takes a
  cycle more.
- `mkb_xlat` matches BARs against a copy of the function configuration one
  cycle old, while its window stage uses the current one. That is safe
  because no request reaches it in the cycle after a function reset, which
  the checker `a_no_request_after_reset` asserts, but no unit test reaches
  that cycle.
- Some port paths pass with little slack in `make synth`: `mkb_edit`
  +27.6 ps (`m_nq_ready` to `s_ri_ready`), `mkb_split` +50.2 ps and, among
  the completion buffer parts, `mkb_cplbuf_emit` +24.9 ps (its record RAM
  to `push_line_rot`). Synthesis runs of the same RTL
  were seen to move slack by about 60 ps.
- A `hot_reset_x` pulse with `link_up_x` kept high is taken as a new
  flow-control initialization in the first cycle `m_rxfc_x_init_valid` is
  high again. A data link layer that keeps its old credit count across
  such a pulse disagrees with the receive side's count.

- With `link_up_x` held high across a reset in mid-traffic, the receive
  side shows credit returns in the first cycle of `rst_n`. The
  specification does not say what a partner that keeps its link does with
  them, so the tests count the partner as holding the full advertisement
  from the first cycle after reset.
- The tracker flush waits for the completions that the egress side's
  receive port took before the down, by way of that side's busy flag
  (`req_busy` of `mkb_rx`). The proofs tie that flag low, so the wait is
  checked only in simulation (`tag_old_completion`, `top/contain_random`).
  The new unit case was not run against the tracker before the wait.
- `mkb_rx` does not refuse an AtomicOp of a Length that PCIe makes
  malformed (a FetchAdd or Swap other than 1 or 2 DW, a CAS other than 2,
  4 or 8 DW). Such a request is answered with UR and the Byte Count of its
  Length.

Test faults and weaknesses:

- `Side.link_up()` of `dv/tb/shim.py` called within two cycles of
  `link_down()` lets the partner complete flow-control initialization with
  the `init_valid` of the last down, so tests wait until the shim has seen
  two cycles of down before they raise the link.

- The read model (`dv/tb/reads.py`) fails the later sub-requests of a read
  that times out in completer-abort mode at once, where the specification
  makes them orphans until the sweep reaches them, so it predicts an
  Unexpected Completion for a late answer that the bridge may still accept.
  `test_orphan_quarantine` waits for the sweep before it answers late.
- The top-level test of the aborted-chain checker case
  (`test_abort_under_backpressure`) did not reach the fault on the tree
  before its fix. The fault is shown by the `mkb_tag_replay` case.
- The port checkers of `dv/tb/stream.py` and `dv/tb/shim.py` were tried
  only on hand-made beat sequences, not against faults put into the
  design. The handshake checker allows a posted write's valid to drop
  inside the TLP for 64 cycles after its ingress end or a link-down, a
  testbench choice, and it can miss a gap of the wrong kind while the
  other side's receive stream is held inside a TLP.
- The `mkb_split` unit testbench models the piece stage and its skid
  register cycle by cycle, so it follows the microarchitecture.
- The request monitor of `dv/tb/contain.py` ignores requests for 64 cycles
  after a Command or PowerState write, to let the write take effect. That
  margin is the testbench's assumption, not a figure of the specification.

- The top-level walker tests (`dv/tests/test_walk_race.py`) do not reach
  the abort walker fault of review finding R37 on the tree before its fix,
  in any of their four states of the later sub-requests.
  That fault is shown by the `mkb_tag` unit case `tag_walker_down_race`,
  by the bound check `a_walk_chain` and by the pinned proof replay
  `mkb_tag_once_walk`, each of which fails without the fix.
- The exactly-once proof in completer-abort mode closes by k-induction, but
  a run from reset reaches the stale walk case only through the pinned
  replay. The other tracker proofs limit reads to three sub-requests.
- The unit testbenches of `mkb_cplbuf`, `mkb_pbuf`, `mkb_rx`,
  `mkb_split` and `mkb_xlat` draw random values inside `&&` and `||`,
  which a Verilator build without coverage evaluates either way, so a seed
  may give other stimulus there than in the counting build of `make test`.
  The `mkb_tag` testbench had the same fault and now draws the same stream
  in both builds.
- The reference model takes SERR# Enable for Signaled System Error within
  32 cycles of the error, and, while an earlier error message of the
  function may still wait, in every cycle near one in which the posted
  queue toward the side may take a message. A change of SERR# Enable in
  either window leaves the bit open, so it is checked only where SERR#
  Enable stays put there. The AER tests keep their own models, which set
  the bit when the error is raised, and they do not change SERR# Enable
  while a message waits.
- After a requester side goes down, the model lets `CPL_TIMEOUT` read one
  more for every read of that side whose stamp can have run out, because
  the discarded answer hides whether the tracker failed it first. The
  count is checked only within that range there.
- The reference model accepts a completion that enters more than 64
  cycles before the earliest cycle its read can fail, and keeps a dropped
  posted write's log entry open until 64 cycles after the writes ahead of
  it have left. Both margins are the testbench's assumptions, not figures
  of the specification.
- After a down (and after `rst_n`) the reference model leaves open whether
  the side is usable yet once its host has set Bus Master Enable, because
  the end of the containment is internal. A write toward it may be dropped
  or forwarded, a read is predicted answered without tags, and
  `BRIDGE_STATUS` and the pending peer-link vector may read either way,
  until a port shows the side usable or 2,048 cycles have passed.
- The specification does not say whether a poisoned TLP that is also
  rejected (UR or CA) counts in `RX_POISONED`, nor which header the AER
  log keeps when both errors are found, so `top/error_log_order_and_poison`
  does not check either. Where DW0 of a logged TLP is a prefix, the rule
  that clears DW3 of a 3-DW header reads two ways, and
  `top/prefix_returns` accepts both.
- When a function stops being usable without a down, the model leaves the
  pending bit of every MSI-X write that it still expects open, because the
  ports do not show whether the write had entered the posted queue. A PBA
  read that shows the bit set settles it. In `top/msix_requeue_bus_master`
  the bridge shows only the first of two waiting writes as pending.
- Earlier soak findings on seeds 4, 8, 11, 15 and 18 are fixed (one design
  fault, four faults of the model, and on seed 18 a stimulus that sized
  writes by an MPS not yet in force). Their replays pass in `make regress`,
  and `doc/verification.rst` describes them.

- The specification does not say whether the bridge restarts
  CREDITS_CONSUMED of its transmit side when `link_up_x` stays high across
  `rst_n` or across a `hot_reset_x` pulse. `test_reset_link_up` rebases the
  partner's limits at `rst_n`, and the pulse variants of
  `test_rearm_flush` grant infinite transmit credits.
- The bound check `a_free_linked` of the tracker fires when the last
  allocated, already answered slot of a read is freed in the same cycle as
  its originator's down, and passes from the next cycle on. The interface
  does not say which is allowed, and the unit testbench frees from the
  second cycle.

Gaps that the specification states:

- A read waiting in the read queue is lost only after two bit errors in one
  code word of its record, or a fault before the record was stored. It is
  counted in `ECC_UNCOR`, raises Uncorrectable Internal Error and is ended
  by the requester's own timeout. A completion piece whose two stored record
  copies are both uncorrectable is discarded, so its read gets a partial
  completion set. A read sub-request whose header DW1 and tag copy both
  fail parity leaves its tag and slot in use until reset.
- A fenced MSI-X write waits in `mkb_edit` until the peer's earlier posted
  writes are retired, with no time limit.
- The receive stream, and with it the completions on it, is held while the
  request queue is full during a burst of configuration or BAR0 accesses,
  while a posted write waits for space behind nullified writes, while a
  column queue of the completion buffer is nearly full, and while the old
  link's requests are committed after a down event (at most 512 cycles).
- Only UR and CA are handled as Advisory Non-Fatal Errors.
- The tracker logs at most four unexpected completions of a burst. Every one
  is counted. Tracker RAM and read-queue record errors are counted but not
  written to the error logs.

Budgets and flows not met or not run:

- Cells per unit (`make synth`): `mkb_cplbuf` has 79,125 (`scripts/synth.sh` on this tree) cells, above the
  60,000 budget, after its second rework and the registers at the cuts
  between its parts, and is laid out by its parts (see below). `mkb_tag`
  has 133,458 cells at 256 tags and 44,568 at the 64 tags of its layout
  configuration.
- Port budgets (`make synth`): every unit port has a budget, and the
  output budget of a unit, the wire allowances, the through budget of the
  port classes and the input budget of the next unit add up to the
  2,500 ps period (`doc/synthesis.rst`). Every unit meets them with no
  failing endpoint, and so does every completion buffer part synthesized
  alone with its own constraint file (worst +24.9 ps, `mkb_cplbuf_emit`).
  The figures come from one `make synth` of an earlier tree. The units
  changed since then were synthesized again alone on this tree's RTL
  (`scripts/synth.sh`, the same flow as `make synth`): `mkb_rx`
  (+71.1 ps, 48,247 cells), `mkb_tx` (+95.5 ps, 56,399 cells), `mkb_pbuf`
  (+104.8 ps, 56,917 cells), `mkb_cplbuf` (+100.2 ps, 79,125 cells),
  `mkb_tag` (+153.7 ps at 256 tags) and `mkb_xlat` (+103.4 ps, 23,582
  cells), each with no failing endpoint.
- The whole design (`make synth-top`, 1,061,955 cells) is above the
  architecture's estimate of about 900,000. It meets the clock with
  +70.7 ps and no failing endpoint, the chip ports timed with the unit
  budgets, on the RTL of commit `6ebbcfe`. It was not repeated after the
  changes of this tree to `mkb_tag`, `mkb_pbuf`, `mkb_xlat`, `mkb_tx` and
  `mkb_top`.
- Layout (`make pnr`): plain `make pnr` lays out every block in turn,
  each unit whole except `mkb_tag`, which is laid out at the 64 tags of its
  layout configuration, and `mkb_cplbuf`, which is laid out by its four
  parts (`mkb_cplbuf_out`, `mkb_cplbuf_fill`, `mkb_cplbuf_column` and
  `mkb_cplbuf_emit`). It fails if any block has a router DRC violation, an
  unrouted net or negative slack at either corner. It does not pass on
  this tree, because four blocks still miss or have no routed result.
  Every layout constraint file
  times its ports from a clock tree sink of its own unit, and the layout
  report adds the clock latency measured at that sink to the limit of the
  through paths (`doc/synthesis.rst`). With the port budgets that add up,
  `mkb_err`, `mkb_edit`, `mkb_split`, `mkb_xlat`, `mkb_db`, `mkb_order`
  (with a hold margin of 40 ps), `mkb_cfg`, `mkb_pbuf`, `mkb_cplbuf_out`
  and `mkb_cplbuf_column` pass at both corners with 0 DRC violations on the RTL
  of this tree. `mkb_tag` at 64 tags passed on the RTL before this tree
  cleared its verdict accept register with reset, and was not laid out
  again after that one-register change. The misses, each its best figure
  after at least two attempts:
  - `mkb_cplbuf_fill` is routed with 1 DRC violation (M3 spacing) and
    misses setup at the slow corner by 25.0 ps at 81 endpoints, after its
    cross select was copied per 32 output bits (the miss was 107.3 ps at
    2,043 endpoints before).
  - `mkb_cplbuf_emit` has no routed result. Its floorplan now places the
    macros by hand and its read requests leave flops, and clock tree
    synthesis stopped when hold repair reached the flow's buffer limit.
  - `mkb_tx` has no routed result on this tree's RTL, which gates
    `m_tx_valid` and `m_rd_valid` with `rst_n`. Its configuration, on the
    RTL before the gates, ended global routing with 3 overflowed gcells on
    M6, where port buses pass between RAM tiles that the macro placer put
    at the die edges. A trial floorplan with the packer banks in the
    middle of the die and the `rst_n`, `down` and valid pins together (not
    kept in the tree) met every path from `rst_n` and `down` after clock
    tree synthesis, missed by 16.1 ps from the dispatch head register to
    `m_rd_valid`, and ended global routing with 682 overflowed gcells.
    Its last routed layout, on older RTL, missed setup by 46.0 ps and hold
    by 9.1 ps at the slow corner.
  - `mkb_rx` takes its forward valids straight from registers, so `rst_n`
    no longer reaches an output through its buffer tree (the cause of the
    51.5 ps miss of its last routed layout). Its layout on this tree met
    hold after global routing with no overflow, and its detailed routing
    had not ended when this was written.
  The detailed router needs about 0.3 GB per 1,000 cells or more (about
  18 GB for `mkb_rx`, and 23.9 GB for `mkb_pbuf` with six router threads),
  so on a 24 GiB machine only one of the large units can be routed at a
  time, and each takes one to three hours.
- Netlist checks: every unit netlist but that of `mkb_tag` leaves reset
  from X with every control output known (`make netlist-check`). The
  tracker netlist with its per-entry step logic (138,418 cells) has
  `busy_count` and `free_count` unknown from 20 and 21 cycles after
  reset, because unknown RAM read data and the unreset `visit_expired`
  reach one entry's state. With random values in place of X the counts
  stay 0 and 256, which points at X pessimism of the gate-level run, but
  the check fails until the tracker keeps those unknowns out of its entry
  state. The unit testbench passes on the netlists of `mkb_rx`,
  `mkb_xlat`, `mkb_edit`, `mkb_db`, `mkb_err`, `mkb_cfg`, `mkb_split`,
  `mkb_order`, `mkb_pbuf` and `mkb_cplbuf`. The last four leave out, in
  the netlist build only, their reads inside the unit and their RAM bit
  errors (`doc/synthesis.rst` lists what). That of `mkb_tag` elaborates
  against its netlist but its build was not started for lack of free
  memory, and that of `mkb_tx` now reads its ports only but has not been
  run on a netlist, so the target has not passed for the whole design.
  None of these netlist runs was repeated after the port changes of this
  tree, so they are of older RTL for every unit but `mkb_rx`, `mkb_order`,
  `mkb_err` and `mkb_db`. A short top-level test passes with the netlist of `mkb_err`, `mkb_edit`, `mkb_split`, `mkb_xlat`,
  `mkb_db`, `mkb_order`, `mkb_cfg`, `mkb_rx`, `mkb_tx`, `mkb_pbuf` or
  `mkb_cplbuf` in place of its RTL (`make netlist-top`), some of them on
  netlists from before the last change of their unit. The run with
  `mkb_tag` has not been made, because its build would take well over the
  50 minutes that `mkb_cplbuf` needed.
- Two mutant rows are waived, the most the requirements allow, and both
  change behaviour that the specification leaves open, so no test can kill
  them and neither is equivalent. M08 moves the phase of the fence sweep of
  `mkb_order_ramq`, whose miter from reset did not decide. M106 can free a
  quarantined tag one cycle sooner within the allowed quarantine time, a
  reading of the RTL that no tool run has confirmed. Their reasons are in
  `dv/mutants/waivers.tsv`. The proofs of M39 and M109 run at 8 tags with
  the plain RAM model, as `dv/mutants/equivalent.tsv` says with every
  proof's command.
- `make soak` (eight rounds of `test_soak`, and `test_contain_random`)
  ran on the final tree on seeds 1 to 24, in two runs of twelve seeds side
  by side on a shared machine, and every seed passes both tests (167 s to
  233 s for `test_soak`). Seeds 29 to 40, on which no change was tuned,
  ran on the tree with the walker fix, before the tracker's per-entry step
  logic and the transmit fix of review finding R40, and all pass. Times are
  in `doc/verification.rst`.
- The six sweeps of a hot reset pulse, a short link-down and a hot reset
  with a long link-down across the allocation of a read's sub-requests and
  across its answer (`dv/tests/test_hot_reset_reads.py`) take 2 to 4
  minutes each on this tree, and run in `make regress` only. All six pass
  on the final tree.
- The two-core CI run of the tree before this one took 3,015 s, within the 60 minutes allowed but
  above the half hour that the requirements aim at. Its machine was short of
  memory throughout, and an earlier run measured the top-level tests at
  about 1.5 times the CPU time they took at a load average of about 7.
- The 64 ms timeout setting is checked only in the `mkb_tag` unit testbench,
  with a read whose stamp is ten ticks short of the timeout.
