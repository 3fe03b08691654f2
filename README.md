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
through `mkb_edit` and `mkb_order` of the same side.

## Features

The features below are built and run at the top level.

- Receive parsing with two TLP starts per beat, header parity, digest strip,
  malformed checks (length, Max Payload Size, 4 KiB crossing, byte enables,
  configuration fields) and nullify. The receive side counts the partner's
  posted credits and drops a write with `RX_OVERFLOW` only beyond them. A
  write within the credits that finds no room waits, so nullified writes
  can never cost a good one.
- Forwarded posted writes and reads through BAR2/3, BAR4/5 and the
  lookup-table window (BAR1, 256 segments), with 32-entry requester-ID allow
  lists per window, translation by bit replacement, 3-DW or 4-DW egress
  format, and the peer-usable gate (link up, Bus Master Enable, bus number
  captured).
- Posted payload ring of 16 KiB with SECDED, cut-through for writes that leave
  as one TLP, splitting at the egress Max Payload Size, poison or nullify on
  payload errors, discard on header parity errors.
- Reads cut at 256-byte steps and the egress Max Read Request Size from the
  start rounded down to 128 bytes, with the original byte enables on the first
  and last sub-request and zero-length reads. A 32-entry read queue per
  direction returns NPH credits as reads get their tags.
- A 256-entry tag tracker per direction with a region-then-block free-tag
  search, a completion port for two completions per cycle with in-order
  bypass, Byte Count, Lower Address, length, requester and completer checks,
  Unexpected Completion drop, count and log, UR, CA and CRS handling in
  completer-abort and all-ones mode, cancels and orphans.
- A 64 KiB completion buffer per direction in rotated 64-byte granule columns
  with SECDED, store-and-forward re-cutting at the requester's Max Payload
  Size and the Read Completion Boundary, poison on peer poison or an
  uncorrectable error, never nullify.
- Receive credit advertisement of 63 PH and 992 PD with a 1 PH / 32 PD reserve,
  and transmit credit gating of every class with the charge taken back for
  nullified TLPs.
- Ordering fences with a reached flag, retire counting of dropped writes in
  place, round-robin selection among posted, local completion, non-posted and
  forwarded completion queues, in which posted writes are never blocked.
- Two Type 0 functions with Power Management, PCI Express, MSI-X (capability
  only) and AER capabilities, BAR0 registers, and an APB register file on two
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
| `make test` | unit testbenches on fixed seeds and the cocotb top-level tests |
| `make elab` | Yosys reads the synthesis view and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | runs the mutant table of the units whose own tests pass |
| `make model` | Murphi models (needs the Debian package `rumur`), outside CI |
| `make synth` | ASAP7 synthesis and slow-corner timing per unit, outside CI |
| `make synth-top` | ASAP7 synthesis and slow-corner timing of the whole design with its hierarchy kept, outside CI |

The test command is `bash .ci/run`, which runs `make lint`, `make test`,
`make elab` and `make mutants`, in about 21 minutes on 8 cores.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| 64-byte posted write, first ingress beat to first egress beat, empty queues | 16 cycles or fewer | 16 cycles | `make test` (top/latency) |
| 256-byte posted writes in both directions at once, credits granted freely | 32 GB/s or more each | 34.2 GB/s A2B, 34.1 GB/s B2A | `make test` (top/throughput) |
| 256-byte posted writes both ways at once with 64-byte reads from both sides alongside | 32 GB/s or more each | 32.8 GB/s each way | `make test` (top/write_throughput_with_reads) |
| 64-byte read, first ingress beat to first beat of its sub-request | reported, no target | 17 cycles | `make test` (top/read_latency) |
| Completion data for 512-byte reads, 128 outstanding, peer answers after 2 us | link rate, about 31.5 GB/s | 31.6 GB/s | `make test` (top/read_throughput) |
| 64-byte reads back to back (review finding R13) | more than 12.8 GB/s | 18.6 GB/s | `make test` (top/completion_columns) |
| Peer Bus Master Enable set to first forwarded write | 256 cycles | 35 cycles | `make test` (top/link_down) |
| Peer link-down with 256 reads outstanding, all completed on the survivor | 2,048 cycles | not met, the reads are never answered (known issue) | `make test` (top/read_link_down) |
| Worst setup slack per unit, slow corner, 2.5 ns, unplaced netlist | 0 ps or more | +261.9 ps (mkb_pbuf) to +1,284.9 ps (mkb_edit) for every unit that finished, table in `doc/synthesis.rst`; `mkb_tag` did not finish | `make synth` |
| Worst setup slack of the whole design, slow corner, 2.5 ns, unplaced netlist | 0 ps or more | -289.0 ps at 1,027 endpoints of one posted-buffer read stage, on the tree before its fix; not re-run since | `make synth-top` |
| Mutants killed by their unit tests | 30 or more, at most two waived | 36 rows: 33 killed, 1 proved equivalent by eqy, 2 waived with their reasons (`dv/mutants/`) | `make mutants` |
| Murphi completion model | passes in 5 minutes | 2.9 million states, about 1 minute | `make model` |
| Murphi pipeline model | passes in 5 minutes | 4.5 million states, about 2.5 minutes | `make model` |

The timed-out read window is not measured, because the completion-timeout
sweep is not built yet.

## Known issues

- The completion-timeout sweep, quarantine and the containment flush are not
  built. A read whose completions never arrive keeps its tags, `CPL_TIMEOUT`
  and `QUARANTINE` are stored but not used, and reads pending toward a peer
  that goes down are never answered on the survivor. The top-level test
  `read_link_down` fails for this reason and is listed in
  `dv/known_failures.txt`. The reads waiting in the read queue of a side that
  goes down are not discarded either, so that side's `init_valid` does not
  wait for them.
- The directed tracker cases found by the Murphi models (`doc/models.rst`)
  and the review cases R6, R7, R9, R16 and R19 need the timeout sweep or the
  flush and are not tests yet.
- `mkb_err` is not built, so ERR_COR, ERR_NONFATAL and ERR_FATAL messages are
  never sent and no peer-link event is raised. AER status, masks, severity,
  First Error Pointer and header log are kept by `mkb_cfg`.
- `mkb_db` is not built. Doorbells, scratchpads, the vector map, the MSI-X
  table and the PBA read 0 and ignore writes, and no MSI-X write is sent. The
  top-level test `scratchpads` fails for this reason and is listed in
  `dv/known_failures.txt`. Random traffic sends reads but no writes through
  the lookup-table window.
- The receive stream, and with it the completions on it, is held while the
  request queue is full during a burst of configuration or BAR0 accesses,
  while a posted write waits for space behind nullified writes, and while a
  column queue of the completion buffer is nearly full. An adversarial
  completer that aims 32-byte completions at one column can hold the stream
  for about half the cycles.
- `mkb_cplbuf` is about 364,000 cells per instance before placement, mostly
  flops in its column write queues, its payload line queue and its 1024-bit
  rotation stages. `mkb_tx` keeps its nine-beat output queue, which the
  cut-through and 16-cycle posted latency need (eight lets valid drop inside a
  TLP).
- `make synth` of `mkb_tag` alone did not finish (stopped after 81 minutes
  in ABC). The whole-design run (`make synth-top`), 1,979,097 cells, mapped
  it and met 2.5 ns everywhere except 1,027 endpoints of the first read stage
  of `u_pbuf_b2a` (-289 ps), reached from `u_tx_a` through the read
  admission. That stage was then changed so the admission no longer drives
  its data flops (`mkb_pbuf` alone: +261.9 ps), but the whole-design run has
  not been repeated to confirm it. The tracker instances are about 288,000
  cells each.
- A header parity error in the tag DW of a read sub-request cannot be
  reported to the tracker, so that tag stays reserved. Completion piece
  records from the completion buffer carry no parity.
- The tracker logs at most four unexpected completions of a burst. Every one
  is counted.
- `mkb_order` has about 745 lines of logic, above the 600 at which a module
  is split.
- No SymbiYosys proof, coverage run or layout exists yet. `make pnr` stops
  with a message. `make synth` times units before placement, with no hold or
  fast-corner check.
- On some random seeds that CI does not run (10 to 12), two bound checkers
  fire at time 0 before reset has been seen.
