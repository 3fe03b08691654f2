# Markab-NTB

Markab-NTB is a PCIe 5.0 x8 non-transparent bridge between two independent
PCIe hierarchies, for the controller interconnect of a dual-controller NVMe
storage array. Each side sees one Type 0 endpoint function. A request that
hits an enabled window on one side leaves on the other side as a request of
that side's function. Both transaction-layer ports are 1024 bits wide with up
to two TLP starts per beat, and the whole bridge runs on one 400 MHz clock.

```
            side A                                              side B
   s_rx_a ──► mkb_rx[A] ──► mkb_xlat[A] ──► mkb_pbuf[A2B] ──► mkb_split[A2B]
                 │              │  ▲                                │
                 │              │  │ register port                  ▼
                 │              │  │                  mkb_edit[B] ──► mkb_order[B] ──► mkb_tx[B] ──► m_tx_b
                 │              ▼  │                                 ▲        (payload from mkb_pbuf[A2B])
                 │          mkb_cfg (both functions, BAR0, APB A/B, arbiter, counters)
                 │              ▲  │
   m_tx_a ◄── mkb_tx[A] ◄── mkb_order[A] ◄── mkb_edit[A] ◄── mkb_split[B2A] ◄── mkb_pbuf[B2A] ◄── mkb_xlat[B] ◄── mkb_rx[B] ◄── s_rx_b
```

Local completions (configuration and BAR0 reads) go from `mkb_xlat` of a side
through `mkb_edit` and `mkb_order` of the same side.

## Features

The features below are built and run at the top level.

- Receive parsing with two TLP starts per beat, header parity, digest strip,
  malformed checks (length, Max Payload Size, 4 KiB crossing, byte enables,
  configuration fields), nullify and credit-overrun drop.
- Direct-window posted writes through BAR2/3 and BAR4/5 and the lookup-table
  window (BAR1, 256 segments), with 32-entry requester-ID allow lists per
  window, translation by bit replacement, 3-DW or 4-DW egress format, and the
  peer-usable gate (link up, Bus Master Enable, bus number captured).
- Posted payload ring of 16 KiB with SECDED, cut-through for writes that leave
  as one TLP, splitting at the egress Max Payload Size, poison or nullify on
  payload errors, discard on header parity errors.
- Receive credit advertisement of 63 PH and 992 PD with a 1 PH / 32 PD reserve,
  and transmit credit gating with the charge taken back for nullified TLPs.
- Ordering fences with a reached flag, retire counting of dropped writes in
  place, round-robin selection in which posted writes are never blocked.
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

The test command is `bash .ci/run`, which runs `make lint`, `make test`,
`make elab` and `make mutants`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| 64-byte posted write, first ingress beat to first egress beat, empty queues | 16 cycles or fewer | 16 cycles | `make test` (top/latency) |
| 256-byte posted writes in both directions at once, credits granted freely | 32 GB/s or more each | 34.2 GB/s A2B, 34.1 GB/s B2A | `make test` (top/throughput) |
| Peer Bus Master Enable set to first forwarded write | 256 cycles | 35 cycles | `make test` (top/link_down) |
| Worst setup slack per unit, slow corner, 2.5 ns, unplaced netlist | 0 ps or more | +353 ps (mkb_pbuf) to +1385 ps (mkb_edit), every unit positive, table in `doc/synthesis.rst` | `make synth` |
| Mutants killed by their unit tests | 30, at most two waived | 29 killed, 1 waived with its reason (`dv/mutants/`) | `make mutants` |
| Murphi completion model | passes in 5 minutes | 2.9 million states, about 1 minute | `make model` |
| Murphi pipeline model | passes in 5 minutes | 4.5 million states, about 2.5 minutes | `make model` |

The link-down flush of 256 outstanding reads and the timed-out read window are
not measured, because the read path is not built yet.

## Known issues

- The read path (`mkb_tag`, `mkb_cplbuf`) is not built. A read through a
  window is answered with Completer Abort, as for an unusable peer.
  Completions received from a peer are checked by `mkb_rx` and then dropped
  without being counted. `CPL_TIMEOUT`, `QUARANTINE` and `CPL_MODE` are
  stored but not used, and the top-level ports `s_fc_x_nph` and `s_fc_x_npd`
  are not used by any unit yet, because nothing sends non-posted requests.
  Containment steps 2 and 4 and the flush and timeout targets wait for it.
- The directed tracker cases found by the Murphi models (`doc/models.rst`)
  are not tests yet, because the tracker does not exist.
- `mkb_err` is not built, so ERR_COR, ERR_NONFATAL and ERR_FATAL messages are
  never sent and no peer-link event is raised. AER status, masks, severity,
  First Error Pointer and header log are kept by `mkb_cfg`.
- `mkb_db` is not built. Doorbells, scratchpads, the vector map, the MSI-X
  table and the PBA read 0 and ignore writes, and no MSI-X write is sent. The
  top-level test `scratchpads` fails for this reason and is listed in
  `dv/known_failures.txt`.
- A posted write that arrives nullified keeps its slot and ring units until
  its slot is freed in arrival order, while its credits are already back with
  the link partner. Two or more such writes behind a stalled oldest write can
  make the partner send more than fits, and a good write is then dropped with
  `RX_OVERFLOW` (review finding R20).
- A header parity error found in `mkb_edit`, `mkb_order` or `mkb_tx` is
  counted but not logged, is counted on the other side also for a local
  completion, and is counted once per piece for a write that was split. The
  kind field of a local record has no parity of its own.
- When more than two malformed TLPs wait to be logged at once, the middle log
  entries are lost. Every one is still counted.
- No SymbiYosys proof, coverage run or layout exists yet. `make pnr` stops
  with a message. `make synth` times each unit alone before placement, with
  no hold or fast-corner check, so paths that cross units (for example order
  to tx to the posted buffer's read admission) are not timed.
