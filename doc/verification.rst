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

   python3 -m venv build/verif/venv
   build/verif/venv/bin/pip install -r dv/requirements.txt
   build/verif/venv/bin/python dv/run_top.py

The runner builds ``mkb_top`` from
``rtl/mkb.f`` and ``rtl/sva.f`` with ``--assert --x-initial unique
--x-assign unique``, runs every test in its own simulator process with
``+verilator+rand+reset+2``, prints one line per test and ends with
``N passed, M failed``. It exits non-zero when a test fails, when a test could
not run (a missing file list, a failed build, a simulator that stopped on an
assertion) or when the file lists are missing.

.. list-table:: Runner options
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Effect
   * - ``TEST ...``
     - Run only the named tests
   * - ``--seed N``
     - Seed for Verilator's random initial state and for the stimulus (default 1)
   * - ``--jobs N``
     - Tests run at once (default: the number of cores)
   * - ``--build DIR``
     - Build folder (default ``build/verif/top``)
   * - ``--file-list F``
     - Use other Verilator file lists, given once per list
   * - ``--keep-going``
     - Log every mismatch of a test instead of stopping at the first. The test still fails

Each test writes ``sim.log`` and ``results.xml`` into ``run/<test>`` below the
build folder. The build takes about two minutes, after which the suite runs in
about 30 seconds on 8 cores and about a minute on 2.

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
  the credits that the DUT advertised, can insert idle cycles and can hold a
  TLP's last beat for a number of cycles (cut-through tests).
- The transmit collector rebuilds TLPs from beats, checks the start and end
  framing and the Length against the DW count, and meters the ``s_fc_x_*``
  limits. Each type can be granted freely (returned as soon as the TLP is
  seen), starved (returns held until released) or infinite. A TLP sent beyond
  its limit fails the test. A nullified TLP consumes and returns nothing.
- While a side's link is down the shim samples ``m_rxfc_x_init_*`` and raises
  ``link_up_x`` only once ``m_rxfc_x_init_valid`` is high. It then advertises
  the sampled values to the root complex and forwards every
  ``m_rxfc_x_*_ret`` return. A return that would let the partner hold more
  than the advertisement fails the test, and so does a TLP from the root
  complex that exceeds what the DUT has advertised and returned.
- Raw TLPs (malformed, nullified, messages, arbitrary requester IDs and
  formats) can be injected past the root complex. Their credits are charged
  in the shim and kept out of the root complex's own accounting.
- The APB driver issues APB4 transfers on either management port.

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
the local completions with Byte Count and Lower Address.

``dv/tb/scoreboard.py`` compares every egress TLP with the prediction.
Forwarded writes must leave in ingress order on each egress side, as the
specification requires, and must match DW for DW. Completions are matched by
requester ID and tag, so their order is free. A nullified egress write is
accepted only where the specification allows one (a write that cuts through
and whose ingress end is nullified or malformed, or a write with an
uncorrectable error after its header left). Every APB read is compared with
the model, so counters and logs are checked whenever a test reads them. At
the end of each test the bench waits for quiescence, reads all counters and
logs, and checks that every receive credit consumed on each side has been
returned.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``test_init_advertisement``
     - After reset, the advertisement is 63 PH, 992 PD, 32 NPH, 64 NPD and
       infinite completion credits, it is held stable, ``init_valid`` rises,
       and no credit is returned while idle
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
       through both windows (CA) and a read that misses (UR). Counters and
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
     - Payload above the MPS, a 4 KiB crossing, Last BE 0000 with Length
       above 1, and a write two DWs shorter than its Length. Credits of all
       four must return
   * - ``test_ecc_errors``
     - Single-bit errors in every ring word while a write waits for credits
       (corrected, counted, data intact), double-bit errors before the header
       left (EP set, counted) and after it left (nullified, counted)
   * - ``test_credit_starvation``
     - PH and PD starved in turn on side B with writes queued, then
       released. CPLH starved on side A with twelve BAR0 reads pending while
       thirty writes flow toward A. The writes pass and exactly four
       completions wait
   * - ``test_reset_mid_traffic``
     - ``rst_n`` asserted with writes in flight both ways. Receive ready, APB
       ready and transmit valid stay low during reset, APB accesses on both
       ports start in the first cycle after it and see reset values, and the
       advertisement is whole again
   * - ``test_latency``
     - 64-byte writes on empty queues, first ingress beat to first egress
       beat, both directions. Target 16 cycles or fewer
   * - ``test_throughput``
     - 240 writes of 256 bytes each way at once, credits granted freely, MPS
       256. Target 32 GB/s or more each way at 400 MHz

ECC errors are injected through the ring RAM model of ``u_pbuf_a2b`` and
``u_pbuf_b2a``, found by handle discovery at run time. Verilator does not
hold a value forced onto ``inj_valid``, because the parent ties it off, so
the bench flips the bits of the model's stored words instead and logs that it
did. The test fails with a message if neither is possible.

Cover points
------------

The model, the shim and the scoreboard count these events, and each test
prints the counts in its log as ``cover points``. A report that merges them
across tests is not built yet.

- Two TLP starts in one receive beat, and a TLP ending in half 0 with the next
  starting in half 1
- Writes of 1 DW, of 1 to 3 bytes with partial byte enables, and of the MPS
- Writes split into 2, 3 and 4 pieces, with a 1-DW first or last piece
- Ingress and egress in 3-DW and 4-DW format
- Each request outcome of the specification's table
- A cut-through write whose ingress end is nullified
- Each credit type starved and released
- Counter and log of each event that the tests raise

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Measured
   * - 64-byte posted write latency, empty queues
     - 16 cycles or fewer
     - 16 cycles
   * - 256-byte posted writes, each direction at once
     - 32 GB/s or more
     - 34.2 GB/s A2B, 34.1 GB/s B2A

Not tested yet
--------------

- Forwarded reads, tags, completion reassembly and timeouts, because the read
  path answers with CA in this release. NPH and NPD transmit credits are
  therefore never used by the bridge and are not starved.
- Link-down, hot reset and the containment sequence under traffic, the second
  link-down before the reserve is whole, and the peer-link event.
- Doorbells, MSI-X writes, the vector map and the PBA.
- AER status, masks and ERR messages beyond the reset values.
- Header parity errors, receiver overflow, and lookup-table windows with
  valid entries.
- Poisoned writes on ingress and D3hot.
