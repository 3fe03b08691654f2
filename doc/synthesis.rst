Synthesis and timing
====================

Markab-NTB is synthesized unit by unit with the stock OpenROAD flow for the
ASAP7 PDK and timed at the slow corner against the 400 MHz core clock. One
flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve every unit. The RAM wrappers are read through
their synthesis view, so every RAM becomes ASAP7 macros and only control and
datapath logic is mapped to standard cells.

Running the flow
----------------

You need the OpenROAD flow scripts in ``$FLOW_HOME``, Yosys with the slang
front end, and OpenSTA (``sta``) on the path. From the repository root, run
every unit with::

   make synth

or name the units and the build folder yourself::

   scripts/synth.sh build/synth mkb_cfg mkb_order

Without unit names, every unit that ``rtl/mkb.f`` lists is run. Until that
list exists, every unit whose top file ``rtl/<unit>.v`` exists is run. A unit
is read from ``rtl/<unit>.v``, its ``rtl/<unit>_*.v`` submodules and the four
wrappers. Units run one after another, most in a few minutes. The completion
buffer takes about half an hour on a loaded machine, and the tracker more
than an hour.

The script prints its progress and one result line per unit with the cell
count, the worst setup slack, the total negative slack (TNS) and the number
of failing endpoints, each slack to three decimals. A second line gives the
time that the worst input, output and through path of the unit take of their
budgets (see Constraints). The result lines are repeated as a summary at the
end. The script exits non-zero when a flow step fails, a report section is
missing, a result line is missing or cannot be read, the constraint check
finds an unclocked or unconstrained pin, the worst slack or the TNS is
negative (a value printed as -0.000 counts), or any endpoint fails. Each
unit leaves these files in its own folder:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File
     - Contents
   * - ``build/synth/<unit>/synth.log``
     - Output of the flow's synthesis step
   * - ``build/synth/<unit>/results/asap7/<unit>/base/1_2_yosys.v``
     - Flattened gate-level netlist
   * - ``build/synth/<unit>/timing.rpt``
     - Constraint check, cell count, the 20 worst setup paths, the worst
       port paths and the slack summary

Flow settings
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Value
   * - Front end
     - slang, with ``SYNTHESIS`` defined and ``rtl/`` as include directory
   * - Generic synthesis
     - ``-noabc``, so mapping is left to the flow's timing-driven ABC pass at
       the clock period
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) for synthesis and timing, ``BC`` listed for
       layout
   * - Macros
     - ``fakeram7_256x256`` and ``fakeram_256x64`` behind ``mkb_ram_1rw``,
       ``fakeregfile_128x64`` and ``fakeregfile_64x64`` behind
       ``mkb_ram_1r1w``
   * - Array limit
     - 4,096 bits, so every larger store must sit behind a RAM wrapper

Constraints
-----------

Every unit and every completion buffer part is timed with the same shares
of the 2,500 ps period. A port belongs to one of two classes. Handshake
ports are those named ``*_ready`` or ``*_pop``, which most units compute
from their own state in the same cycle. Every other port is a forward port
(data, valid, status and events), which is launched from a register or
close behind one. A path that leaves a register of one unit and ends in a
register of another must fit the period, and it may pass straight through
one further unit on its way. The period is therefore shared as follows,
for either class:

   output budget + wire + through budget + wire + input budget = 2,500 ps

.. list-table:: Port budgets, slow corner
   :header-rows: 1
   :widths: 40 20 20 20

   * - Share
     - Forward
     - Handshake
     - Both
   * - Output budget, launching clock edge to the output port
     - 400 ps
     - 1,000 ps
     -
   * - Wire allowance, per boundary
     -
     -
     - 100 ps
   * - Through budget, input port to output port of one unit, both ports
       of one class
     -
     -
     - 250 ps
   * - Input budget, input port to the capturing register, with setup
     - 1,650 ps
     - 1,050 ps
     -

``syn/constraint.sdc`` turns the budgets into port delays. The maximum
input delay is the period less the input budget (850 ps for a forward input
and 1,450 ps for a handshake input), and the maximum output delay is the
period less the output budget (2,100 ps and 1,500 ps). A path from an input
straight to an output would then be left with less than nothing, so every
such path carries a path delay limit instead (``set_max_delay``), which is
the through budget plus the delays of both ports, because the port delays
count in a path delay constraint. A connection that passes through no other
unit has 350 ps to spare. A chain that passes combinationally through two
units or more is not covered by the budgets and is timed only by
``make synth-top``.

A path through a unit may spend what the unit that drives its input and the
unit that takes its output leave of the period, so its budget depends on
the classes of its two ports. Between two ports of one class it is the
250 ps of the table. From a forward input to a handshake output it is
850 ps, because the driving unit spends at most 400 ps and the taking unit
1,050 ps (a ready that depends on the request on offer, such as
``s_rd_ready`` of ``mkb_pbuf``). From a handshake input to a forward output
it is less than nothing, so such a path must not exist, and the constraint
gives it a limit that every such path fails.

.. list-table:: Through budgets by port class
   :header-rows: 1
   :widths: 40 30 30

   * - Input port
     - Forward output
     - Handshake output
   * - Forward input
     - 250 ps
     - 850 ps
   * - Handshake input
     - none, -350 ps
     - 250 ps

The split was chosen from the port paths of every unit in ``make synth``
on ``256061c``, before the changes listed under Results. Most forward outputs leave a register through
at most a buffer and take 100 to 300 ps, while the deepest inputs take 1.2
to 1.7 ns to their register, hence the uneven forward split. Handshake
outputs take up to about 950 ps outside ``mkb_pbuf``, and handshake inputs
up to about 950 ps outside ``mkb_tx``. The through budget covers the paths by which a
link-down or flush gates a valid or a ready (100 to 240 ps). Every output
of ``mkb_db`` leaves a register (at most 111 ps), and so do the forward
outputs of ``mkb_rx``, ``mkb_xlat``, ``mkb_split``, ``mkb_edit``,
``mkb_order`` and ``mkb_err`` (at most 300 ps), so the 400 ps forward
output budget holds for them with margin.

.. list-table:: Other constraints
   :header-rows: 1
   :widths: 40 30 30

   * - Constraint
     - Maximum
     - Minimum
   * - Clock ``clk`` period
     - 2500 ps
     -
   * - Input delay, every input except ``clk``
     - 850 ps or 1,450 ps
     - 150 ps
   * - Output delay, every output
     - 2,100 ps or 1,500 ps
     - 0 ps
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
     -
   * - Output load
     - 3.898 fF
     -

The minimum delays bound hold and are the same for both classes. The
minimum input delay stands for a register of a neighbouring unit on the
same clock tree. After clock tree synthesis every register of the unit
captures about 110 ps after the clock edge at the slow corner (three buffer
levels in the ``mkb_err`` layout), and the launching register of the
neighbour is that late as well, plus its clock-to-output delay. With the
50 ps used before, the first layout found 442 hold violations of about
-90 ps on input paths and stopped at the hold buffer limit.

Before placement only data paths are timed. The reset net feeds every
register and is buffered only during placement, so paths from ``rst_n`` are
declared false while ``MKB_BEFORE_PLACEMENT`` is set in the environment.
``scripts/synth.sh`` sets it for its timing run. A layout run leaves it unset,
so there ``rst_n`` is timed like any other input.

Results
-------

Every unit meets its port budgets. The table gives each unit netlist of
``scripts/synth.sh`` timed by the timing step of that script with the
constraints of this tree, at the slow corner and before placement. Slack
and TNS are in picoseconds, and the last three columns give the time in
picoseconds that the worst path of each kind takes (input to register,
register to output, input to output). The rows of ``mkb_tag``,
``mkb_xlat`` and ``mkb_pbuf`` come from ``scripts/synth.sh OUT mkb_tag
mkb_xlat mkb_pbuf`` on the RTL of this tree (``mkb_pbuf`` on ``ea2c6d7``,
before its free counts for rx became separate outputs), and every other
row from one ``make synth`` of an earlier tree whose RTL of that unit is
the same. ``mkb_tag`` is synthesized at its full 256 tags. At the 64 tags
of its layout configuration the layout's own synthesis gave the tracker
44,568 cells after routing; the figure of
``VERILOG_TOP_PARAMS="TAGS 64" scripts/synth.sh build/synth64 mkb_tag``
(47,683 cells and +158.413 ps) is of the tracker before this tree's flush
change.

.. list-table:: Units against their port budgets
   :header-rows: 1
   :widths: 14 10 12 10 10 14 12 18

   * - Unit
     - Cells
     - Worst setup slack
     - TNS
     - Failing endpoints
     - Input to register
     - Register to output
     - Input to output
   * - mkb_rx
     - 47,871
     - +133.881
     - 0.000
     - 0
     - 1,265.5
     - 266.1
     - 131.2
   * - mkb_xlat
     - 23,582
     - +103.445
     - 0.000
     - 0
     - 432.9
     - 296.6
     - 120.1
   * - mkb_pbuf
     - 55,572
     - +133.414
     - 0.000
     - 0
     - 707.8
     - 266.6
     - 700.0
   * - mkb_split
     - 12,931
     - +50.212
     - 0.000
     - 0
     - 999.8
     - 327.9
     - 148.3
   * - mkb_tag
     - 133,458
     - +153.683
     - 0.000
     - 0
     - 1,133.2
     - 246.3
     - 161.8
   * - mkb_cplbuf
     - 78,863
     - +66.141
     - 0.000
     - 0
     - 891.4
     - 333.9
     - 121.7
   * - mkb_edit
     - 5,942
     - +27.578
     - 0.000
     - 0
     - 417.1
     - 197.9
     - 222.4
   * - mkb_order
     - 30,321
     - +68.645
     - 0.000
     - 0
     - 981.4
     - 190.9
     - 107.7
   * - mkb_tx
     - 56,453
     - +83.945
     - 0.000
     - 0
     - 876.7
     - 257.1
     - 166.1
   * - mkb_cfg
     - 37,729
     - +196.007
     - 0.000
     - 0
     - 263.6
     - 204.0
     - none
   * - mkb_err
     - 2,459
     - +60.728
     - 0.000
     - 0
     - 238.0
     - 303.7
     - 189.3
   * - mkb_db
     - 27,067
     - +291.408
     - 0.000
     - 0
     - 611.4
     - 108.6
     - none

The table comes from one ``make synth`` of an earlier tree. The units that
changed later were synthesized again on this tree's RTL by
``NUM_CORES=2 scripts/synth.sh <out> mkb_rx mkb_pbuf mkb_tx mkb_cplbuf``,
which is the flow of ``make synth``, and each meets its budgets with no
failing endpoint: ``mkb_rx`` 48,247 cells at +71.072 ps, ``mkb_pbuf``
56,917 at +104.800 ps and ``mkb_cplbuf`` 79,125 at +100.231 ps. ``mkb_tx``,
which gates its transmit valid and its head read with ``rst_n``, gave
56,399 cells at +95.457 ps, with 154.5 ps of the through budget used.
``mkb_tag`` at 256 tags gave +153.683 ps again after its last change.

``mkb_pbuf`` admits a read from the free head of its ring instead of the
slot start. Every live slot lies within the 4,096 DWs after the head, so a
DW is written when it lies between the head and the write position. Whether
that window is empty, full or wraps past DW 0 is registered a cycle ahead,
which leaves two compares between ``s_rd_line`` and ``s_rd_last_dw`` and
``s_rd_ready``, with no slot multiplexer and no subtraction. A read is
admitted in the same cycle as before, which the checker ``a_rd_written``
compares with the slot-start rule on every request. The slot offer
(``m_slot_*``) is built a cycle ahead and leaves registers, except the slot
record (``m_slot_desc``), which is selected between the descriptor RAM and
its bypass register. The bypass flag is copied once per 32 bits of the
record, so no copy drives more than 32 selects, and each copy is written in
an always block of its own with the ``keep`` attribute, because Yosys merges
identical registers otherwise (a ``keep`` on the register declaration alone
does not stop it). The ring's RAM read address is gated by one gate per bit
while the ring is cleared after reset, and ``m_fc_load_*`` leaves the owed
register, whose advertisement is recomputed only while the side is down (see
Receive credits in ``doc/interface.rst``).

Every through path of the units in the table is between ports of one
class and within 250 ps, or from a forward input to a handshake output and
within 850 ps. No unit has a path from a handshake input to a forward
output.

To meet the budgets, the ports below were moved behind registers or
computed from registered state, each without a cycle more on the posted
write path (top/latency still measures 16 cycles).

.. list-table:: Port paths taken off the budgets
   :header-rows: 1
   :widths: 14 40 46

   * - Unit
     - Path before
     - Change
   * - mkb_xlat
     - ``fcfg`` and ``down`` to ``s_req_ready`` and ``s_tbl_ready``
     - The BAR match uses a copy of ``fcfg`` registered at the input, and
       the last stage retires from its registered old flag
   * - mkb_pbuf
     - The flush from ``mkb_err`` through ``mkb_xlat`` and ``mkb_pbuf`` to
       ``m_rxfc_*_ret`` (``make synth-top``)
     - Posted credit returns leave straight from their register
   * - mkb_pbuf
     - ``s_rd_slot`` to ``s_rd_ready`` and the ring read enables,
       ``s_pa_valid`` and ``free_units_reg`` to ``m_fc_load_*``, the slot
       records to ``m_slot_*``
     - Reads are admitted against a registered written window from the
       free head, the credit load leaves the owed register, and the slot
       offer is built a cycle ahead
   * - mkb_split
     - ``s_slot_desc`` to ``s_slot_pop``
     - A head slot whose end is pending is taken into the piece stage and
       popped from flags registered at the take, with a skid register
       behind the output register
   * - mkb_tag
     - ``ready_head_reg`` to ``s_alloc_tag``, ``state_reg`` to
       ``cancel_vec``, ``flush_busy``, ``m_em_rec``
     - Each is a register loaded from the next-state values, so it changes
       in the same cycle as before
   * - mkb_cplbuf
     - ``u_out.skid_head_reg`` to ``m_cp_rec``, ``ingress_down`` to the
       emitter's output stage, ``m_hold``, ``m_pl_valid``, ``m_pl_last``
     - Records leave from an output register that refills in the cycle
       they are taken, the emitter's output stage learns of a down from
       ``out_dead_reg``, and the hold, line count and last flag are
       registered
   * - mkb_edit
     - ``usable`` and ``down`` to ``s_pi_ready``
     - ``usable`` is registered where it enters, and ``down`` no longer
       gates the posted ready
   * - mkb_cfg
     - ``psel`` to ``s_reg_*_ready``, ``exec_addr_reg`` to
       ``m_aer_*_valid``, ``m_tbl_*_addr``
     - Each register port takes its access into a holding register, APB
       requests are registered, and the outputs have registers of their own
   * - mkb_tx
     - ``s_tx_rec`` to ``s_tx_ready``, ``head_index_reg`` to ``m_dep_tag``
       and ``m_tx_*``, ``m_tx_ready`` into the packer
     - The readies come from registered occupancy, every ``m_tx_*`` output
       and departure report leaves a register, and ``m_tx_ready`` drives
       only the last select in front of the packer registers

``mkb_split`` gained about 1,200 cells for its skid register and ``mkb_tx``
about 2,900, both within the 60,000-cell budget. ``mkb_cplbuf`` (78,863)
and ``mkb_tag`` (140,219 at 256 tags, 46,915 at the 64 tags of its layout
configuration) stay above it, as before.

The completion buffer parts meet these budgets on their own since the cuts
between them were registered (see Completion buffer by parts). The change
cost the unit 1,000 cells, from 77,863. The fill path holds the merged
granules in 1,536 new flip-flops, and the columns no longer compare their
older queued writes with the row being read.

The figures in the rest of this section were measured with the earlier
constraints, which gave every port a 500 ps input and output delay, and
describe paths inside the units.

The posted buffer meets the 60,000-cell budget since its payload lines are
written through to the RAM. It keeps one line in a tail register and one in
a spill register instead of a three-line write queue, and reads have no
bypass.

``mkb_tx`` meets the budget since the data of its nine-beat queue moved into
two banks of 16 ``fakeregfile_64x64`` macros, one bank for even and one for
odd beats. With the data in flops it had 89,411 cells, because every entry
needed 1,024 flops with a write enable and a share of the 9:1 output mux.
Three beats of data remain in flops (the beat being filled, the beat on the
wire and the next beat), and the nine entries of the queue keep only their
start, end, nullify and poison flags. Both RAM rows at the frontier are
written in every cycle, and the unpack decision is made for both outcomes of
``m_tx_ready`` and picked last, so the late handshake input only selects.
On the tree with the dispatch queue and the read stages in
``mkb_tx_disp``, the worst path runs inside ``mkb_tx_pack``, from the
frontier register (``resolved_reg``) to the address of a beat RAM bank. The
row above was measured after review finding R41 removed the closing beat of
an open TLP. Before it the unit had 54,880 cells and +784.0 ps, and about
535 ps of the new worst path is one unsized inverter that drives 16 RAM
address pins, on a path whose logic the change did not touch.

The tracker keeps only its per-tag state and flags in flops and the rest
of each tag's context in 26 ``fakeregfile_128x64`` macros (RAM copies of 256
rows in two banks). Its ``make synth`` run on the tree before the changes
below took 35 minutes and gave 111,645 cells. It missed 2.5 ns by 25.6 ps at
411 endpoints, on the path from the chain follower of the emitter
(``u_emit.follow_tag_reg``) through the state update into the quarantine
generation flops (``gen_reg``), and its constraint check reported one
unconstrained endpoint, ``u_sweep.read_valid_reg``.

The generation of a quarantined tag is now taken one cycle after the tag
enters quarantine, from the registered state, so the state update no longer
ends in ``gen_reg``. The sweep ignores the entry in that cycle. The
unconstrained endpoint was a flop that only marked the end of reset: its
input came from ``rst_n`` alone, which is a false path before placement, so
it had no timed path at all. It was removed, and the sweep's read registers
now load during reset instead. The tracker RAM words now carry SECDED, which
adds no macro, because every copy still fits the same number of 64-bit
tiles.

The next ``make synth`` run, with the new generation stage, the removed flop
and SECDED on every RAM word, gave 116,638 cells and missed 2.5 ns by
134.6 ps at 1,481 endpoints. That path ran from a completion lane copy of
the context RAM (``u_lanes.g_read[0].g_write[1].u_lane``) through the SECDED
correction of its word and the completion lane's state update into the
``freed_reg`` flags.

The lane and count copies of ``u_lanes`` are now read one cycle earlier,
straight from the completion header at the port, and each copy registers its
corrected word. A write in the cycle between the read and the use is
forwarded into that register, so the completion lane sees the same word as
before and its verdict latency stays at three cycles. The ``make synth`` run
of the tracker with this change took 94 minutes on a loaded machine and
gave 117,143 cells with +87.9 ps worst setup slack and no failing endpoint.
Its worst path ran from ``state_reg`` through the completion lane's commit
into ``freed_reg``.

Allocations and emitter records in the cycle after an originator link-down
are now treated as down, which adds one term to the allocation cancel and
the emitter's drop marking. The ``make synth`` run after that change took 1,400 s
of synthesis and gave 117,671 cells and -49.1 ps worst setup slack, with
-10,679.4 ps TNS at 434 endpoints. Every failing path started at
``state_reg``: 256 ended in ``freed_reg`` (worst -49.1 ps), 818 in
``state_reg`` itself (worst -31 ps) and 146 in ``flushed_reg`` (worst
-2 ps). These paths read an entry's state through the tag multiplexer of a
port, ran through the serial steps of ``mkb_tag_entry`` and spread the
result back to every entry. Neither earlier fix (the quarantine generation
stage and the registered lane words) had touched them, so the state update
was rebuilt.

Every entry now has its own step logic, one ``mkb_tag_entry`` per tag in
``mkb_tag_state``. The tags of the emitter pick, the abort walk, the two
departures, the queue drop, the slot free and the sweep visit are decoded
into one-hot hits, and each entry steps its own state with the hits that
name it. Inside the state update, no entry's state or flags pass through a
tag multiplexer, and each step reads only the state of its own entry.

The completion lanes settle their state late in the cycle, after the
completion check. Each lane therefore steps its tag in advance for all 16
state codes, together with the other operations that name the same tag and
the link-down flush, which steps every entry at once, and the state that
the lane leaves only selects one of these results. Every entry settles its
own flushed flag from the set and clear terms of its step. The order in which the operations of
one cycle are applied is the same as before, so nothing changes at the
ports.

The ``make synth`` run of the tracker with the per-entry steps
(``scripts/synth.sh build/synth mkb_tag``, 256 tags) took 2,689 s of
synthesis on a loaded machine and gives 138,418 cells and +514.5 ps worst
setup slack with no failing endpoint. It was made before one function
argument in ``mkb_tag_state`` was renamed for slang, which leaves the logic
as it is. The per-entry steps cost 20,747 cells (18 %) over the 117,671 of
the run before. The worst paths now run from the chain follower of the
emitter (``u_emit.follow_tag_reg``) through its read of the ready flag of
that tag, the emitter pick and the pick decode into the entry steps and
``freed_reg``. The worst path from ``state_reg`` takes the same route and
has +524.4 ps. Paths from the completion lanes (``u_lanes``) have at least
+656.8 ps, and paths into ``flushed_reg`` at least +676.8 ps. These three
figures were read from the netlist of the run with OpenSTA, outside
``make synth``.

Two reads through a tag multiplexer remain inside the state loop, both
outside the state update. The emitter reads the ready flag of its follow
tag (``mkb_tag_emit``), and each completion lane reads the state of its tag
for the completion check (``mkb_tag_cpl``). Either read is the first step
to move a cycle earlier should the tracker lose its margin.

At 64 tags (``VERILOG_TOP_PARAMS="TAGS 64" scripts/synth.sh build/synth64
mkb_tag``, the script of ``make synth`` at the tag count of the layout),
the same change takes the unit from 41,860 cells and +385.7 ps to 46,532
cells and +905.0 ps. Before the change, the worst path at that size ran
from the header register of a completion lane through the lane's state
read and commit into ``freed_reg``.

Nothing was changed to reduce the cell count, so the tracker stays above
the 60,000-cell budget. ``syn/pnr/mkb_tag/config.mk`` sets 64 tags
(``VERILOG_TOP_PARAMS``) for its layout, because the RAM wrapper has no
128-row tiling for the tracker's word widths. At 64 tags the unit has
46,532 cells with the per-entry steps, so that size is still within the
budget. The synthesis and floorplan stages of ``make pnr UNIT=mkb_tag``
were run at 64 tags on the tree before the per-entry steps: the tracker
had 43,103 cells and +326.2 ps worst setup slack with no failing endpoint
after the floorplan's timing repair. Neither these stages nor placement and
routing have been run with the per-entry steps.

The completion buffer keeps every store of payload width in
``mkb_ram_1r1w`` wrappers, each mapped onto ``fakeregfile_64x64`` tiles: the
two lane banks of each column write queue, the four staging banks and the
staging piece fields of the emitter, the emitter record queue, the payload
line queue and the delay ring of the fill path. Together with the record
store this makes 140 register file tiles next to the 12 column macros. Every
column write is queued and fetched a cycle ahead, reads of other slots no
longer wait for an empty queue, and the emitter rotates a whole slot into
line order in three four-way steps instead of placing granules in flip-flop
staging entries. Its ``make synth`` run took 32 minutes with two flow
threads and gave 76,465 cells and +254.3 ps, so the logic inside the unit
meets the clock, but the unit is still about 16,500 cells over the budget. A run on the tree just
before the fill wrote its merged granules straight into the queue banks
(2,048 flip-flops more) gave 78,928 cells and +187.7 ps. The worst path runs
from the staging head pointer of the emitter (``u_emit.stg_head_reg``)
through the ready check into the output stage.

In that netlist about 13,000 cells are XOR gates of the error-correcting
code (eight encoders and eight decoders per column and the record copies)
and 8,200 are buffers that the flow inserts on wide selects. The next
candidates are fewer column decoders (reading at most two columns per cycle
and sharing two decoder sets) and a smaller emitter rotation.

Cell counts outside the make target come from a quicker run: ``yosys`` with
``synth -flatten``, ``dfflibmap`` and ``abc`` with the slow-corner ASAP7
libraries and no timing constraint. It takes a few minutes per submodule,
against more than half an hour for the unit in the flow, and it counts about
a quarter fewer cells than the flow, mostly because it inserts no buffers. Such
estimates put the unit before the rework at about 212,000 cells (fill
16,600, each column 25,800, emitter 52,300, output queues 42,200) and the
reworked unit at 61,048 cells as a whole, with the fill, one column, the
emitter and the output queues at about 16,700, 6,700, 12,100 and 4,300.
Writing the merged granules straight into the queue banks brings the fill
estimate down to 14,500 cells.

The ordering unit keeps its local completion and non-posted queues in
``fakeregfile_64x64`` macros (four and three per instance), so most of its
cells are the posted queue, the forwarded completion queue and the output
register. Its worst path runs from ``s_pq_rec`` through the bypass of an
empty posted queue, the credit check and the selection into the credit
ledgers.


Layout
------

``make pnr`` lays out every block, one after another, with the stock
OpenROAD flow for ASAP7 through routing and the final report, and then times
each routed design with its extracted parasitics at both corners. The
blocks are the units, with ``mkb_tag`` at the 64 tags of its layout
configuration and ``mkb_cplbuf`` replaced by its four parts (see Completion
buffer by parts). ``make pnr UNIT="<unit> ..."`` lays out the blocks you
name. A block that misses does not stop the run. The summary at the end
gives each block's verdict and figures, and the target fails if any block
failed a flow stage, has a router DRC violation or an unrouted signal net,
or has negative setup or hold slack or TNS at either corner. Each unit has its own flow
configuration and constraint file in ``syn/pnr/<unit>/``, which take the
shared settings of ``syn/config.mk`` and the constraints of
``syn/constraint.sdc`` and set the floorplan (40 % core utilization, 0.60
placement density). The results go to ``build/pnr/<unit>/``.

Every layout constraint file times the ports from the clock at one sink of
the unit's own tree instead of the ``clk`` port (``-reference_pin``),
because a neighbouring register on the same balanced tree launches and
captures as late as that sink. In ``mkb_order`` the sink is the write clock
of the first non-posted queue macro
(``u_np.u_ram.g_rf64.g_tile[0].u_macro/wclk``), and ``mkb_pbuf``, ``mkb_tx``
and the completion buffer parts use a RAM macro write clock too. In
``mkb_cfg`` it is the register ``select_target_reg[1]`` and in ``mkb_rx``
the register ``s1_last_reg[0]``, each near the early end of its tree. The
other units take the first register clock pin that OpenSTA lists. These
files call ``set_port_budgets`` of ``syn/constraint.sdc`` with the reference
sink, so the maximum delays follow the shared budgets. The minimum input
delay is 40 ps, which is the clock-to-output delay of the neighbour's
register without the 110 ps of clock tree that the shared value contains.
These budgets assume that the clock tree of the whole design clocks the
launching register of a neighbour no earlier than the reference sink.
Before clock tree synthesis the sink is on the ideal clock, so only the
minimum input delay differs from the shared constraints.

An input delay set from a reference sink starts at that sink's clock
arrival, but the required time of a path delay limit does not move with
it. The limit of a path from an input straight to an output therefore gets
the sink's clock latency added. Each layout constraint file names the
latency it expects (``reference_latency``: 350 ps in ``mkb_rx``, 300 ps in
``mkb_order`` and 100 ps elsewhere), which the flow uses during the layout.
``scripts/pnr_report.sh`` then reads the unit's own constraint file, measures
the latency at the reference sink of the routed tree, prints it and applies
the budgets again with it, so the reported through paths get exactly their
250 ps. A unit whose real latency is above its estimate was laid out
against a tighter limit than it is signed off with.

These units have deeper clock trees than ``mkb_err``, so an input timed
from the ``clk`` port arrives well before the registers capture. The table
gives the clock trees that OpenROAD builds with the flow's settings on the
placed designs of their earlier attempts, and the hold endpoints left
before repair when the ports are timed with the shared constraints.

.. list-table:: Unit clock trees, arrival times in picoseconds
   :header-rows: 1
   :widths: 14 12 20 20 34

   * - Unit
     - Buffer levels
     - Register clock, WC
     - Register clock, BC
     - Hold endpoints before repair (WC)
   * - mkb_order
     - 5
     - 316 to 362
     - 195 to 233
     - 4,330, worst -187.3
   * - mkb_cfg
     - 6
     - 352 to 422
     - 219 to 274
     - 1,476, worst -265.6
   * - mkb_rx
     - 5
     - 348 to 417
     - 222 to 279
     - 2,170, worst -190.5

``scripts/pnr_report.sh`` reads the results and prints the logic cell count
(without fill, tap and decap cells), the area and utilization, the router's
violation count after its last iteration, and the worst slack and total
negative slack for setup and hold at the slow (``WC``) and fast (``BC``)
corners, each slack to three decimals with the number of failing
endpoints. It fails when a result file, a report line or a value is
missing, when a worst slack or TNS is negative (a value printed as -0.000
counts), when any endpoint fails, when the router leaves a violation, or
when a signal net with two or more pins has no routed wire.

The table below gives the last routed layout of each unit. Those of
``mkb_rx`` and ``mkb_tx`` were made on RTL before the changes that address
their misses, and ``mkb_tag`` before its verdict accept
register was cleared with reset. The layouts of those changes are
described after the table.

.. list-table:: Unit layouts with the port budgets that add up, slack and TNS in picoseconds
   :header-rows: 1
   :widths: 12 10 10 8 15 15 15 15

   * - Unit
     - Cells
     - Utilization
     - DRC
     - Setup WC (WNS, TNS)
     - Hold WC (WNS, TNS)
     - Setup BC (WNS, TNS)
     - Hold BC (WNS, TNS)
   * - mkb_err
     - 2,578
     - 43 %
     - 0
     - +14.598, 0.000
     - +27.898, 0.000
     - +140.445, 0.000
     - +34.707, 0.000
   * - mkb_db
     - 25,490
     - 41 %
     - 0
     - +35.293, 0.000
     - +53.304, 0.000
     - +308.516, 0.000
     - +42.474, 0.000
   * - mkb_edit
     - 6,410
     - 28 %
     - 0
     - +77.379, 0.000
     - +84.425, 0.000
     - +164.857, 0.000
     - +46.887, 0.000
   * - mkb_split
     - 14,630
     - 43 %
     - 0
     - +18.858, 0.000
     - +48.874, 0.000
     - +196.616, 0.000
     - +16.676, 0.000
   * - mkb_order
     - 31,202
     - 42 %
     - 0
     - +9.002, 0.000
     - +46.480, 0.000
     - +161.625, 0.000
     - +40.147, 0.000
   * - mkb_xlat
     - 23,889
     - 42 %
     - 0
     - +11.117, 0.000
     - +30.461, 0.000
     - +110.987, 0.000
     - +18.120, 0.000
   * - mkb_cfg
     - 41,037
     - 26 %
     - 0
     - +75.351, 0.000
     - +47.540, 0.000
     - +142.968, 0.000
     - +33.952, 0.000
   * - mkb_pbuf
     - 61,520
     - 43 %
     - 0
     - +61.458, 0.000
     - +11.818, 0.000
     - +218.172, 0.000
     - +17.598, 0.000
   * - mkb_tag (64 tags)
     - 44,568
     - 41 %
     - 0
     - +38.649, 0.000
     - +25.079, 0.000
     - +137.178, 0.000
     - +21.151, 0.000
   * - mkb_tx
     - 70,608
     - 44 %
     - 0
     - -46.032, -309.171
     - -9.135, -52.782
     - +168.378, 0.000
     - +6.946, 0.000
   * - mkb_rx
     - 50,314
     - 43 %
     - 0
     - -51.543, -301.706
     - +31.368, 0.000
     - +73.452, 0.000
     - +0.916, 0.000

The ``mkb_err`` layout was made by ``make pnr UNIT=mkb_err`` on ``6142405``,
whose ``mkb_err`` RTL is that of this tree, with its ports timed from the
first register clock pin and no latency in the through path limit, and read
by ``scripts/pnr_report.sh`` of this tree, which measured 145.768 ps of
clock latency at that pin at the slow corner. Its worst setup path at the
slow corner runs from ``s_reject`` straight to ``m_status_fatal``. An
earlier run timed from the ``clk`` port missed setup by 45.106 ps at the
slow corner, from a register to ``m_status_fatal``, because the unit's own
clock tree was charged to the 400 ps output budget.

The ``mkb_db`` layout was made on the RTL of this tree by the stages of
``make pnr UNIT=mkb_db``: synthesis to global routing with one flow thread,
and detailed routing and the final stage with four, which took 2,592 s and
peaked at 10.2 GB. Its report measured 206.166 ps of clock latency at its
reference pin at the slow corner.

The ``mkb_edit`` layout was made by ``make pnr UNIT=mkb_edit`` on the RTL
of this tree with two flow threads, and took 1,153 s. Its report measured
170.729 ps of clock latency at its reference pin at the slow corner.

The ``mkb_cfg`` layout was made by ``make pnr UNIT=mkb_cfg`` on ``d9c9c1e``,
whose ``mkb_cfg`` RTL is that of this tree, with three flow threads, and
took 5,656 s. Detailed routing peaked at 17.4 GB. Its report measured
303.609 ps of clock latency at its reference pin at the slow corner.

The ``mkb_tag`` layout, at the 64 tags of its layout configuration, was
made on the RTL of this tree (commit ``4cf0ad4``, whose tracker is that of
this tree) by the stages of ``make pnr UNIT=mkb_tag``: synthesis to global
routing with two flow threads, and detailed routing and the final stage
with six, which took 4,087 s.

The ``mkb_pbuf`` layout was made on the RTL and configuration of this tree
by the stages of ``make pnr UNIT=mkb_pbuf``: synthesis to global routing
with four flow threads, and detailed routing and the final stage with six.
Global routing ended with no overflow, and detailed routing took 5,088 s
and peaked at 23.9 GB, all but the whole memory of a 24 GiB machine. Its
report measured 446.558 ps of clock latency at its reference pin at the
slow corner and 271.694 ps at the fast one. Its worst setup paths at the
slow corner end at the outputs ``room_units`` and ``free_units``, and its
worst hold path at a ring pointer register.

The ``mkb_split`` layout was made by ``make pnr UNIT=mkb_split`` on
``d60f5e0``, whose RTL is that of this tree, with one flow thread, and took
2,800 s. Detailed routing peaked at 5.4 GB. Its report measured 212.888 ps
of clock latency at its reference pin at the slow corner.

The ``mkb_order`` layout was made on the RTL of this tree by the stages of
``make pnr UNIT=mkb_order``: synthesis to global routing with one flow
thread, and detailed routing and the final stage with three, which took
4,174 s and peaked at 10.4 GB. Its configuration sets a hold margin of
40 ps (``HOLD_SLACK_MARGIN``), because the flow repairs hold at the slow
corner only and the layout before it missed hold at the fast corner by
4.480 ps at a queue macro's write address, with 23 ps of hold slack at the
slow corner. Its report measured 259.831 ps of clock latency at its
reference pin at the slow corner.

The ``mkb_xlat`` layout was made by ``make pnr UNIT=mkb_xlat`` on
``c34d9b0``, whose ``mkb_xlat`` RTL is that of this tree, with three flow
threads, and took 3,156 s on a loaded machine.

The ``mkb_rx`` layout was made by ``make pnr UNIT=mkb_rx`` on ``fc1872e``,
whose ``mkb_rx`` RTL is that of this tree, with three flow threads on a
heavily loaded machine, and took 14,346 s. Detailed routing peaked at about
18 GB. It was read by ``scripts/pnr_report.sh`` of this tree, which
measured 248.629 ps of clock latency at its reference pin at the slow
corner. It misses setup at the slow corner by 51.543 ps at 9 endpoints,
each a path from ``rst_n`` straight to an output that ``rst_n`` gates
(``m_evt``, ``m_req_valid`` and others). In the layout ``rst_n`` passes
through its buffer tree (about 160 ps) before the gate, which the 250 ps
through budget does not leave room for. Before placement these paths are
not timed (see Constraints). Taking the outputs from registers that reset
clears, without the gate, would remove them. This is the third layout of
``mkb_rx``, after two that stopped in detailed routing, so it is its best
figure.

The ``mkb_tx`` layout was made on the RTL of this tree by the stages of
``make pnr UNIT=mkb_tx``: synthesis to global routing with three flow
threads, and detailed routing and the final stage with three, on a machine
whose memory was shared with other layouts. Detailed routing took 12,558 s,
about 25 minutes of which it was stopped to leave memory to another layout,
and peaked at 21.2 GB with a swap file. Its report measured 297.809 ps of
clock latency at its reference pin at the slow corner. It is routed with 0
DRC violations and passes at the fast corner, and misses at the slow
corner. Setup misses by up to 46.032 ps at 16 endpoints, each a path from
``down`` through the packer to the write data of a packer RAM tile
(``u_pack.g_bank[0].u_ram.g_rf64.g_tile[14]``). The clock reaches that
tile 207 ps later than the reference tile, so hold repair put about 20
buffers on these paths for the minimum input delay, and they then miss
setup. Hold misses by up to 9.135 ps at 13 endpoints, each a bit of
``s_pl_data`` into the first dispatch stage register, whose clock comes
about 110 ps after the reference pin. A clock tree that balances the packer
RAM tiles with the reference tile, and the 40 ps hold margin of
``mkb_order``, would close them. Its earlier two attempts, on older RTL,
stopped in global and detailed routing, so this is its best figure.

Layouts of the latest RTL changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these was made by the stages of ``make pnr UNIT=<unit>`` with two
flow threads up to global routing and four to six in detailed routing, on
a machine whose 24 GiB of memory was shared with other layouts and tests.

``mkb_rx`` drives its forward valids (``m_req_valid``, ``m_pa_valid``,
``m_evt`` and the others) straight from registers that reset clears, so
``rst_n`` no longer passes its buffer tree on the way to an output, and its
configuration sets the 40 ps hold margin. Its layout of commit ``dc08466``
ended global routing with no overflow and a worst hold slack of +40.2 ps at
the slow corner. Its detailed routing had not ended when this was written.

``mkb_tx`` lays out its packer lanes from the slot valid alone, so ``down``
no longer reaches the write data of a packer RAM tile, and its
configuration sets the 40 ps hold margin. Its layout of commit ``825110b``
had 68,959 instances at 43 % utilization after clock tree synthesis, which
repaired 3,399 hold endpoints with 6,741 buffers and left +36.4 ps of hold
slack at the slow corner. Global routing ended after 30 extra iterations
with 3 overflowed gcells on M6, where ``m_tx_data``, ``s_rd_data`` and
``s_pl_data`` pass through the 4 um gaps between RAM tiles that the macro
placer puts along the die edges, so the layout was not routed.

``mkb_tx`` now gates ``m_tx_valid`` and ``m_rd_valid`` with ``rst_n``, so
``rst_n`` and ``down`` each reach both outputs through one gate, within the
250 ps through budget. Its RTL of this tree was laid out with a trial
floorplan that is not kept in the tree: the packer banks placed by hand in
the middle of the die as four groups of facing tile columns, the payload
bus pins on the top and bottom edges, the ``rst_n``, ``down`` and valid
pins side by side, small macro clock clusters and a reference latency of
450 ps. After clock tree synthesis it had 74,530 instances and, timed with
the 477.1 ps measured at its reference pin at the slow corner, every path
from ``rst_n`` and ``down`` met (+44.1 ps to ``m_tx_valid`` and +15.9 ps to
``m_rd_valid``), hold met with +42.6 ps, and one path missed setup by
16.1 ps, from the dispatch head register (``u_disp.disp_head_reg``), whose
clock arrives 152 ps after the reference pin's, to ``m_rd_valid``. At the
fast corner (326.7 ps measured) setup met with +136.2 ps, and hold missed
by 22.4 ps at 2 endpoints inside the dispatch stage
(``u_disp.slot_payload_high``), which the flow does not repair at that
corner. Global
routing with eight threads then ended with 682 overflowed gcells spread
over M2 to M7, so the layout was not routed. These are the best figures of
``mkb_tx`` on this tree's RTL.

``mkb_cplbuf_fill`` copies its cross select register per 32 output bits.
Its layout of commit ``4172bf5`` is routed with 25,628 cells and 1 DRC
violation (M3 spacing). It misses setup at the slow corner by 24.975 ps at
81 endpoints (TNS -522.0 ps) and passes at the fast corner (+177.6 ps),
with hold slack of +48.8 ps and +4.9 ps. The worst path starts at a copy
of the select (``g_lane[1].g_cross[13].cross_reg``) whose clock arrives
70 ps after the reference macro's, and runs through a buffer and two
gates to ``m_wr_data[940]``. A clock tree that balances the copies with the
delay ring macros, or the copies clocked from the macros' branch, is the
next step. Detailed routing peaked at 11.5 GB.

``mkb_cplbuf_column`` is laid out on a fixed die of 174.96 by 139.32 um
with its macros placed by ``syn/pnr/mkb_cplbuf_column/floorplan.tcl``: the
granule RAMs face the left and right edges with each ``m_rd_word`` pin
level with its RAM pin, and the other pins go to the top and bottom edges.
Small macro clock clusters keep the macro and register trees within about
40 ps, and hold is repaired with a 25 ps margin. The layout of the
configuration of commit ``4b453c6`` passes at both corners with 7,379 cells
and 0 DRC violations, setup +82.3 ps (slow) and +170.2 ps (fast), hold
+38.6 ps and +20.5 ps.

``mkb_cplbuf_emit`` issues its column reads from flops, so
``wr_read_match`` no longer reaches ``rd_valid``, keeps the fields that
steer the output stage in flops, and places its macros by hand
(``syn/pnr/mkb_cplbuf_emit/macros.tcl``). Its layout of commit ``c172792``
stopped in clock tree synthesis, when hold repair reached the flow's
buffer limit (``RSZ-0060``), so it has no routed result.

The layouts below were made with the earlier port budgets of 500 ps at
every input and output, which do not add up to the period, so none of them
bounds a path that crosses a unit boundary.

.. list-table:: Unit layouts with the earlier budgets, slack and TNS in picoseconds
   :header-rows: 1
   :widths: 12 10 10 8 15 15 15 15

   * - Unit
     - Cells
     - Utilization
     - DRC
     - Setup WC (WNS, TNS)
     - Hold WC (WNS, TNS)
     - Setup BC (WNS, TNS)
     - Hold BC (WNS, TNS)
   * - mkb_err
     - 2,279
     - 45 %
     - 0
     - +858.5, 0.0
     - +8.9, 0.0
     - +1390.7, 0.0
     - +51.5, 0.0
   * - mkb_edit
     - 6,552
     - 28 %
     - 0
     - +1156.4, 0.0
     - +33.7, 0.0
     - +1331.3, 0.0
     - +50.8, 0.0
   * - mkb_split
     - 11,749
     - 44 %
     - 0
     - +612.4, 0.0
     - +31.7, 0.0
     - +1074.3, 0.0
     - +2.4, 0.0
   * - mkb_xlat
     - 25,199
     - 43 %
     - 0
     - +554.5, 0.0
     - +11.7, 0.0
     - +1063.6, 0.0
     - +33.9, 0.0
   * - mkb_db
     - 26,175
     - 41 %
     - 0
     - +688.3, 0.0
     - +36.8, 0.0
     - +1311.0, 0.0
     - +50.9, 0.0
   * - mkb_order
     - 30,597
     - 42 %
     - 0
     - +276.0, 0.0
     - +43.6, 0.0
     - +1123.3, 0.0
     - +9.6, 0.0

The ``mkb_err`` layout was made with ``make pnr UNIT=mkb_err`` on the tree
before the AER changes (advisory errors, Unsupported Request Reporting
Enable and the BAR0 write of a wrong size), which added logic to the unit,
so it is one run behind the unit as it stands. It took 28 minutes with two
flow threads on a loaded machine.

The ``mkb_edit`` layout was made with ``make pnr UNIT=mkb_edit`` on the
unit as it stands in this tree, with two flow threads on a loaded machine,
and took 4,553 s. Its core utilization is set to 25 % because the unit has
2,448 pins, which do not fit the edge of a die at 40 %.

The ``mkb_split`` layout was made with ``make pnr UNIT=mkb_split`` with
three flow threads on a heavily loaded machine and took 9,524 s. Global
routing needed extra iterations to remove overflow, and detailed routing
started from 2,933 violations (mostly end-of-line keep-out on M2) and
cleared them all. It was made on the tree before the read queue records
of the splitter were protected by SECDED, which added about 1,500 cells
(``make synth``), so it is one change behind the unit as it stands. An
earlier attempt had been stopped in detailed routing.

The ``mkb_xlat`` layout was made with ``make pnr UNIT=mkb_xlat`` with three
flow threads on a heavily loaded machine and took 11,359 s, most of it in
detailed routing. It was made on the tree before the function reset left
the unit from a flop, which adds one flop and moves one gate, so it is one
change behind the unit as it stands. An earlier attempt had been stopped in
detailed routing.

The ``mkb_db`` layout was made with ``make pnr UNIT=mkb_db`` with two flow
threads on a heavily loaded machine, on the unit as it stands in this tree,
and took 8,054 s. Its core area is 3,711 um2.

The first ``make pnr UNIT=mkb_order`` attempt stopped in clock tree
synthesis. Hold repair inserted 6,448 buffers, reached the flow's buffer
limit at -94.4 ps and failed the step. The write-data pins of the
``fakeregfile_64x64`` macros were its worst endpoints, but the macros were
not the cause. The flow balances the macro clock pins with the registers
(306 to 341 ps at the slow corner), and every failing endpoint was fed from
an input port. At the slow corner 3,987 register inputs and 343 macro write
pins failed, and at the fast corner 3,220 and 344, with 14 macro address
pins fed from registers besides. These counts come from clock tree synthesis
of the placed design of that attempt, run in OpenROAD with the flow's
settings and timed without repair.

The second attempt times the ports from the macro clock as described above.
It ran the stages of ``make pnr`` with the unit's configuration in two
calls of the flow on one work area, synthesis to clock tree synthesis
first (1,028 s) and then routing and the final report. Clock tree synthesis
found 393 endpoints short of hold, inserted 568 hold buffers (0.7 % more
area) and ended with +0.03 ps hold slack and no setup violation. Routing
and the final report took 4,910 s more, so the layout took 5,938 s with
three flow threads on a loaded machine. Detailed routing started from
7,646 violations, cleared them in five iterations and peaked at 11.1 GB.
The layout was made on the unit as it stands in this tree, and its cells
take 5,945 um2. The figures in the table were read with
``scripts/pnr_report.sh``.

The first ``make pnr UNIT=mkb_cfg`` attempt stopped in placement of its
pins. The unit has 5,924 pins, and at 40 % core utilization the die edge has
4,676 pin positions (a perimeter of 454.8 um where 568.7 um is needed). At
24 % utilization, as ``mkb_edit`` uses for the same reason, the second
attempt placed its pins and stopped in clock tree synthesis after 981 s,
for the reason found in the first ``mkb_order`` attempt. Hold repair
stopped at the buffer limit after 8,510 buffers at -75.0 ps, and that is
the best figure of ``mkb_cfg``. Its constraint file now times the ports
from a register. Clock tree synthesis of the placed design of the second
attempt, timed with those budgets and without repair, leaves 12 endpoints
short of hold at the slow corner (worst -37.4 ps) and 15 at the fast corner
(worst -28.0 ps).

The third ``make pnr UNIT=mkb_cfg`` attempt, with these budgets, 24 %
utilization and four flow threads, on the tree before the last changes to
``mkb_cfg``, passed synthesis,
floorplan, placement and clock tree synthesis. Hold repair found 14
endpoints short of hold and inserted 22 buffers (8,510 in the second
attempt), and no setup violation was found. The design area after clock
tree synthesis is 5,531 um2 at 26 % utilization. Global routing ended with
no overflow and no setup or hold violation after its repair, and the
estimated worst setup slack at the slow corner was +784.9 ps. Detailed
routing was then stopped after 2,575 s of the run. The kernel ended the
router when the shared machine ran out of memory, at 20 % of its first
iteration with 11.4 GB in use and no violation reported so far.

The flow's ``route`` and ``finish`` stages were then run again on the same
work area with two flow threads, followed by ``scripts/pnr_report.sh``, so
the layout continues from the global route of that attempt. Detailed
routing took 6,096 s, peaked at about 16 GB and ended with no violation
after its fifth iteration. The results at both corners are below.

.. list-table:: mkb_cfg layout, slack in picoseconds
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Slow corner (WC)
     - Fast corner (BC)
   * - Setup worst slack, TNS
     - +805.0, 0.0
     - +1,172.9, 0.0
   * - Hold worst slack, TNS
     - +27.3, 0.0
     - +22.7, 0.0

The unit has 40,096 cells after layout, 5,532 um2 at 26 % utilization, and
the router reports no DRC violation.

The ``mkb_rx`` layout was stopped in detailed routing before it finished.
Its clock tree synthesis had found 2,171 endpoints short of hold and
inserted 9,378 hold buffers, with the ports timed from the ``clk`` port.
Clock tree synthesis of its placed design, timed without repair, shows the
cause found in ``mkb_order``. Each of the 2,170 endpoints that fail at the
slow corner is a register fed from an input port. With the ports timed
from a register, the same run leaves no endpoint short of hold at either
corner. A new ``make pnr UNIT=mkb_rx`` run with these budgets found no
hold or setup violation after clock tree synthesis and inserted no hold
buffer. It had not finished routing when this was written.

``mkb_tag`` at the 64 tags of its layout configuration, ``mkb_tx`` and
``mkb_pbuf`` were laid out once each, up to clock tree synthesis, as the
flow's stages on one work area per unit with the configurations of
``syn/pnr/``. The three ran side by side with two or three flow threads each
on a shared machine, and none has been routed. The ``mkb_tx`` layout was
made on the tree before review finding R41, whose change to ``mkb_tx_pack``
removed 1,314 cells in ``make synth``.

The first clock tree synthesis of ``mkb_pbuf`` and ``mkb_tx``, with the
ports timed from the ``clk`` port, found 3,765 and 3,808 endpoints short of
hold. Repair stopped ``mkb_pbuf`` at the flow's buffer limit after 12,589
buffers, and ``mkb_tx`` was stopped. Their constraint files now time the
ports from the write clock of a RAM macro of their own tree, as
``mkb_order`` does: ``u_ring.u_ram.g_rf128.g_tile[0].u_macro/wclk`` in
``mkb_pbuf`` and ``u_pack.g_bank[0].u_ram.g_rf64.g_tile[0].u_macro/wclk`` in
``mkb_tx``. Clock tree synthesis was then run again on their placed designs
with these budgets. The placement of both had been made with the budgets
from the ``clk`` port, whose maximum delays are the same. ``mkb_tag`` keeps
the shared constraints.

.. list-table:: Unit layouts up to clock tree synthesis, slow corner
   :header-rows: 1
   :widths: 14 12 12 10 22 14 16

   * - Unit
     - Cells (synthesis)
     - Instances placed
     - Macros
     - Hold repair in clock tree synthesis
     - Utilization after it
     - Setup slack after it
   * - mkb_tag (64 tags)
     - 45,808
     - 47,089
     - 13
     - 1,265 endpoints, 5,354 buffers
     - 43 %
     - +120.1 ps
   * - mkb_tx
     - 54,880
     - 57,000
     - 32
     - 1,068 endpoints, 2,262 buffers
     - 42 %
     - +277.9 ps
   * - mkb_pbuf
     - 57,606
     - 59,066
     - 22
     - 1,779 endpoints, 8,251 buffers
     - 43 %
     - +74.6 ps

Each of the three ends clock tree synthesis with no setup and no hold
violation at the slow corner and TNS 0. The figures come from the flow's
``4_cts_final`` report and log. The router needs about 18 GB for 60,000
cells, so only one of them can be routed at a time on these machines.

Completion buffer by parts
~~~~~~~~~~~~~~~~~~~~~~~~~~

``mkb_cplbuf`` has 79,125 on this tree cells, more than the 60,000
cells that a layout may take on these machines, so ``make pnr`` lays it out
by its parts. ``make synth`` still synthesizes and times the unit whole.
Each part is one submodule of ``rtl/mkb_cplbuf.v`` with its own
configuration and constraint file in ``syn/pnr/<part>/``, built like those
of the units, and you lay it out with::

   make pnr UNIT=mkb_cplbuf_column

Every part is well within the budget on its own, so each one is a run of
its own. The four granule columns are identical instances of
``mkb_cplbuf_column``, because the fill path decodes the column of each
write, so one layout of the module stands for all four.

A part synthesized or laid out alone gets the parameters that
``rtl/mkb_cplbuf.v`` sets on its instance. ``syn/config.mk`` passes them
as ``VERILOG_TOP_PARAMS`` for the three parts that have parameters, because
the defaults of the emitter and the output stage (``PL_DEPTH`` 8) differ
from the unit's (12). These values must be kept in step with
``rtl/mkb_cplbuf.v``. A unit layout sets none of them.

.. list-table:: Completion buffer parts
   :header-rows: 1
   :widths: 22 48 30

   * - Part
     - Contents
     - Ports timed from
   * - mkb_cplbuf_fill
     - Completion lanes, granule merge, the delay ring and the registered
       granule writes
     - ``u_delay.g_rf64.g_tile[0].u_macro/wclk``
   * - mkb_cplbuf_column
     - One granule column with its write queue, SECDED encoders and RAM
       macros (four instances)
     - ``u_queue_a.g_rf64.g_tile[0].u_macro/wclk``
   * - mkb_cplbuf_emit
     - Emitter with record queue, SECDED decoders of the granules read,
       staging and the read admission
     - ``u_records.g_rf64.g_tile[0].u_macro/wclk``
   * - mkb_cplbuf_out
     - Line rotation, payload line queue and completion record store
     - ``u_lines.g_rf64.g_tile[0].u_macro/wclk``

The constraint files time the ports from the write clock of a queue macro
of the part, as the ``mkb_order`` layout does. Every port of a part is a
port of ``mkb_cplbuf`` or a net between two parts, and both ends of such a
net are on the same balanced clock tree. A net between two parts gets the
same budgets as a net between two units, which add up to the period, so a
part that meets its own budgets also meets them against its neighbours.

Every part meets its budgets. The table gives each part as
``scripts/synth.sh build/synth <part>`` synthesizes it, timed at the slow
corner before placement by ``syn/timing.tcl`` with the part's own
constraint file (``syn/pnr/<part>/constraint.sdc``, with
``MKB_BEFORE_PLACEMENT`` set), which is how the layout report applies its
budgets. Slack and TNS are in picoseconds. The netlists also meet the
constraints of ``syn/constraint.sdc`` that ``scripts/synth.sh`` applies
itself.

.. list-table:: Parts against the port budgets, slow corner, unplaced
   :header-rows: 1
   :widths: 18 10 12 10 10 12 28

   * - Part
     - Cells
     - Setup slack
     - TNS
     - Failing endpoints
     - Hold slack
     - Worst path
   * - mkb_cplbuf_fill
     - 22,962
     - +68.099
     - 0.000
     - 0
     - +25.910
     - ``w_cross_reg`` to ``m_wr_data``, output
   * - mkb_cplbuf_column
     - 4,786
     - +102.572
     - 0.000
     - 0
     - +5.131
     - the write flag of the queue to ``busy``, output
   * - mkb_cplbuf_emit
     - 15,989
     - +24.863
     - 0.000
     - 0
     - +5.131
     - record RAM read data (``u_info``) to ``push_line_rot``, output
   * - mkb_cplbuf_out
     - 23,485
     - +62.843
     - 0.000
     - 0
     - +43.889
     - ``m_pl_ready`` to ``pl_head_reg``, input

Together with four columns the parts have 81,580 cells, 2,717 more than the
unit, because a part keeps its checker ports and the logic that the unit's
synthesis shares or removes across part boundaries. Before the changes below, the fill, the column and the emitter
missed by up to 551 ps at 2,060, 517 and 1,028 endpoints, all at ports
between parts, and the output stage met its budgets by 7.9 ps.

The parts were laid out on the RTL of this tree by the stages of
``make pnr UNIT=<part>`` with one or two flow threads, side by side with
the ``mkb_tx`` and ``mkb_pbuf`` layouts on a machine whose memory they
shared. The column and the emitter did not legalize at 40 % utilization
(``DPL-0036``, cells beside the queue and record macros), so their
configurations set 25 % and 30 %. At those sizes the pins of the column's
queue macros left a few gcells over capacity after global routing (77 in
all at 9.9 % use), so the column and emitter configurations let global
routing end with that overflow (``-allow_congestion``), and detailed
routing must still end with none. The fill was laid out with the same
setting, which it did not use, because its global routing ended without
overflow.

.. list-table:: Part layouts, slack and TNS in picoseconds
   :header-rows: 1
   :widths: 16 9 9 6 15 15 15 15

   * - Part
     - Cells
     - Utilization
     - DRC
     - Setup WC (WNS, TNS)
     - Hold WC (WNS, TNS)
     - Setup BC (WNS, TNS)
     - Hold BC (WNS, TNS)
   * - mkb_cplbuf_out
     - 26,312
     - 42 %
     - 0
     - +44.576, 0.000
     - +77.365, 0.000
     - +98.234, 0.000
     - +18.979, 0.000
   * - mkb_cplbuf_column
     - 8,880
     - 26 %
     - 0
     - -254.701, -1,941.961
     - +38.271, 0.000
     - -228.853, -1,497.071
     - -58.186, -58.793
   * - mkb_cplbuf_fill
     - 25,429
     - 43 %
     - 0
     - -107.273, -129,536.148
     - +5.570, 0.000
     - +114.030, 0.000
     - +22.457, 0.000

The output stage passes at both corners. Its detailed routing took 8,704 s
and peaked at 11.4 GB, and its report measured 255.508 ps of clock latency
at its reference pin at the slow corner.

The column is routed with 0 DRC violations and misses. Setup misses at 28
endpoints at the slow corner and 25 at the fast corner, each a bit of
``m_rd_word`` that leaves a granule RAM macro
(``u_ram.g_ram256.g_wide[1]``) unregistered: 218 ps from the macro clock
to its data, then an output buffer and a wire of up to about 460 ps to a
pin at the edge of a die that its 25 % utilization makes large, against
the 400 ps of an output. The macro models have one timing for both
corners, so the fast corner misses as well. Hold misses at the fast corner
by up to 58.186 ps at 2 endpoints, bits of ``s_wr_data`` into a queue macro
whose clock arrives about 170 ps after the reference macro's. In the unit
the emitter that takes ``m_rd_word`` sits beside the column, so the miss
comes mostly from the part's own die, but a register on the read word,
or pins placed beside the macros, would be needed to close it alone. Its
detailed routing took 5,459 s and peaked at 7.0 GB. This is the second
layout of the column on this RTL, after the one that stopped in detailed
placement, so it is its best figure.

The fill is routed with 0 DRC violations and passes at the fast corner. At
the slow corner it misses setup by up to 107.273 ps at 2,043 endpoints,
each a bit of ``m_wr_data`` selected by ``w_cross_reg``. That register
reaches more than 2,000 output muxes through a buffer tree of about 200 ps, and
its clock comes 56 ps after the reference macro's. Copies of the register
per group of output bits, as ``mkb_pbuf`` has for its slot record select,
would remove the tree. Its detailed routing took 9,652 s, about 50 minutes
of which it was stopped to leave memory to the ``mkb_tx`` layout, and
peaked at 9.8 GB. Its report measured 221.991 ps of clock latency at its
reference pin at the slow corner. This is the first layout of the fill on
this RTL, and the two on older RTL passed with the earlier budgets.

The emitter has no routed result on this RTL. At 40 % utilization its
clock tree synthesis stopped in detailed placement (``DPL-0036``). At 30 %
clock tree synthesis finished with the through path from
``wr_read_match`` to ``rd_valid`` over its limit by about 209 ps once the
measured clock latency at its reference pin (464.8 ps) replaces the 100 ps
that the layout assumes, and global routing had not converged after more
than two hours and 72 extra iterations when it was stopped to leave the
machine to the other layouts. Those two attempts are its best figure.

.. list-table:: Cuts between the parts
   :header-rows: 1
   :widths: 30 70

   * - Path before
     - Change
   * - Merge of the lanes in ``mkb_cplbuf_fill`` to the queue RAM banks of
       the columns, a cycle ahead of the write
     - The merged granules are registered with their writes, and a column
       stores the data in the cycle it queues the write. A half's second
       granule is its open granule, which half 1 already keeps in
       ``open_data_reg``, so three granules get new registers. The write
       reaches the column in the same cycle as before.
   * - Column RAM read data through the SECDED decoders to ``m_rd_*``
     - A column returns the raw word, and the emitter corrects it and
       recognizes the poison pattern on its way into the staging banks.
   * - ``rd_row`` through the queued and arriving row compares to ``busy``
     - A write that was queued before the cycle before has been fetched,
       so the column writes and is busy anyway. A column therefore compares
       only the writes it queues, as they arrive, with both rows that the
       emitter can read in the next cycle (``rd_row`` and
       ``rd_row_next``) and registers both results, and ``rd_row_new``
       picks one. The writes that arrive in the cycle of the read are
       compared in the fill, before their register, with the same two
       rows, and the emitter picks that result too. The write flag of the
       column is registered from its next count.
   * - Read admission of the emitter (queue levels, staging tail) to
       ``rd_valid``
     - The queue space claims are registered a cycle ahead from the levels
       of the output queues and the lines and records taken in that cycle,
       and the staging tail flag and the issue enable are registered from
       their next state, so ``rd_valid`` is a few gates from flops.
   * - Staging banks through the line rotation to ``push_line``
     - The emitter sends the four banks and the rotation, and
       ``mkb_cplbuf_out`` rotates them as it writes its line queue.
   * - ``wr_n_reg`` to ``cp_count`` and ``pl_head_reg`` to ``m_pl_valid``
       in ``mkb_cplbuf_out``
     - The record count and the skip flag of the head line are registered
       from their next state.

No cycle was added to the completion path. ``top/read_throughput``,
``top/completion_columns`` and the timeout window tests give the same
figures as before the change. Each register loaded from the next state
has a checker in the bound assertions that compares it with the state it
stands for.

The layouts below were made on the RTL before these changes.

The fill, column and output stage layouts were started with ``make pnr
UNIT=<part>`` and two flow threads each, at the same time, on a heavily loaded machine. They got through synthesis, floorplan,
placement, clock tree synthesis and global routing. The macro placement of
the floorplan stage alone took up to 25 minutes on the shared cores. The
emitter was started later as the flow's stages from synthesis to placement
on its own work area, with the same configuration.

.. list-table:: Part layouts up to global routing, slack in picoseconds
   :header-rows: 1
   :widths: 20 12 12 20 18 18

   * - Part
     - Area
     - Utilization
     - Hold repair after clock tree synthesis
     - Hold repair after global routing
     - Setup slack after global routing (WC)
   * - mkb_cplbuf_fill
     - 6,262 um2
     - 42 %
     - 23 endpoints, 40 buffers
     - 11 endpoints, 16 buffers
     - +20.8
   * - mkb_cplbuf_column
     - 11,337 um2
     - 41 %
     - 486 endpoints, 1,302 buffers
     - 32 endpoints, 34 buffers
     - +363.9
   * - mkb_cplbuf_out
     - 6,622 um2
     - 42 %
     - 83 endpoints, 83 buffers
     - 14 endpoints, 14 buffers
     - +264.7

Global routing left no overflow in any part, although each needed extra
iterations around the macros. The worst setup path of the fill runs from
the input ``s_cv_valid`` through the lane decode to the output
``m_wr_ahead_data``. These layouts were timed with the earlier budgets of
500 ps at every port, which left such a path 1,500 ps. It is now a through
path and is held to 250 ps. Inside the unit the same path goes on into a
column, and ``make synth`` times it whole.

In detailed routing the router of the column grew to 6.8 GB at a fifth of
its first iteration and that of the output stage to 4.9 GB, while the
machine had less than 4 GB left. The column and fill layouts were stopped
in detailed routing, so that the machine would not run out of memory as it
did in the ``mkb_cfg`` attempt, and the output stage went on alone.

The second attempts of the fill, the column and the emitter ran the flow's
stages from synthesis on new work areas, on a later tree with the same
parts, the fill and the emitter with two flow threads and the column with
one. Their results up to global routing repeat those of the first
attempts. The kernel ended the router of the fill at 9.4 GB, in its second
iteration, when the shared machine ran out of memory. The fill's detailed
routing was then run a third time from its global route with four threads,
followed by the final stage. It took 38 minutes, peaked at 10.4 GB and
cleared the 10,795 violations of its first iteration by its sixth. The fill
and the column were routed, and their reports are in the table below. Its
fast corner leaves one hold endpoint 0.033 ps short, at a data pin of a
write queue macro (``u_queue_b.g_rf64.g_tile[5].u_macro/wdata_in[56]``),
so the column misses the layout requirement by that much. Global routing of
the emitter could not remove the overflow around its 36 macros at 42 %
utilization in the extra iterations the flow allows, and stopped after
116 minutes with 4,776 tracks of overflow, mostly on M5 and M6, so the
emitter has no routed result after two attempts. A lower utilization or a
macro placement that leaves channels between its record and staging
macros is the next step. Its clock
tree synthesis ended with no setup or hold violation and +610.1 ps of setup
slack at the slow corner, which is its best figure.

.. list-table:: Completion buffer part layouts, slack and TNS in picoseconds
   :header-rows: 1
   :widths: 16 9 10 7 14 14 15 15

   * - Part
     - Cells
     - Utilization
     - DRC
     - Setup WC (WNS, TNS)
     - Hold WC (WNS, TNS)
     - Setup BC (WNS, TNS)
     - Hold BC (WNS, TNS)
   * - mkb_cplbuf_out
     - 7,713
     - 42 %
     - 0
     - +281.0, 0.0
     - +40.3, 0.0
     - +1161.9, 0.0
     - +3.6, 0.0
   * - mkb_cplbuf_fill
     - 20,711
     - 42 %
     - 0
     - +40.6, 0.0
     - +0.3, 0.0
     - +733.3, 0.0
     - +4.4, 0.0
   * - mkb_cplbuf_column
     - 10,480
     - 41 %
     - 0
     - +486.8, 0.0
     - +33.3, 0.0
     - +1083.3, 0.0
     - -0.033, -0.033

The output stage layout was made with ``make pnr UNIT=mkb_cplbuf_out`` and
took 7,770 s, of which detailed routing took 62 minutes. The first
iteration of the router left 2,876 violations, which the later iterations
cleared, and the router peaked at 6.7 GB. Its cells take 6,622 um2. The
column's detailed routing took 103 minutes with one thread, cleared the
282 violations left after its second iteration by its fourth, and peaked at
9.3 GB. Its figures were read with ``scripts/pnr_report.sh``, which now
prints slack to three decimals and fails on any negative TNS, because with
one decimal this hold slack read -0.0 and passed. ``mkb_cplbuf`` as a whole
does not meet the layout requirement, because the column misses hold at
the fast corner by 0.033 ps and the emitter has no routed result. The
output stage and the fill pass.

Whole design
------------

``make synth-top`` synthesizes ``mkb_top`` with the flow's hierarchical
synthesis, so the units stay apart and their cells can be counted, and times
the netlist at the slow corner. The ports of ``mkb_top`` get the budgets of
the Constraints section, like the ports of a unit. The timing report adds one
line per top-level instance with its leaf cells, and a section
(``== boundary paths``) with the worst paths that leave a register of one
unit and end in a register of another. ``scripts/synth.sh`` prints the worst
slack of that section as the boundary worst slack and fails when it is
negative.

The last run was made by ``make synth-top`` on the RTL of this tree, with
its constraints. Its synthesis took 3,199 s with two flow threads on a
machine whose memory was shared with two layouts.

.. list-table:: Whole design, slow corner, before placement
   :header-rows: 1
   :widths: 60 40

   * - Result
     - Value
   * - Cells
     - 1,061,955
   * - Worst setup slack
     - +70.699 ps
   * - TNS
     - 0.000 ps
   * - Failing endpoints
     - 0
   * - Worst slack from a register of one unit to a register of another
     - +461.550 ps

The whole design meets the clock. Its worst path runs from the chip port
``m_tx_a_ready`` into the packer of ``u_tx_a`` and on to its drop count
register, and takes 979.3 ps of the 1,050 ps of a handshake input. The
worst output path runs from the down register of ``u_err_b`` to
``m_tx_b_valid`` (273.2 ps of 400 ps), and no path runs from a chip input
straight to a chip output. The worst path between units runs from the
packer of ``u_tx_a`` into the retire count of the posted queue of
``u_order_a``.

The cell count is above the architecture's estimate of about 900,000 cells
for the whole bridge, mainly because each tracker instance has about
150,000 cells with its per-entry step logic.

.. list-table:: Cells per instance
   :header-rows: 1
   :widths: 40 30

   * - Instance
     - Cells
   * - u_rx_a, u_rx_b
     - 46,949, 47,296
   * - u_xlat_a, u_xlat_b
     - 27,087, 27,072
   * - u_pbuf_a2b, u_pbuf_b2a
     - 62,107, 61,119
   * - u_split_a2b, u_split_b2a
     - 13,851, 13,830
   * - u_tag_a2b, u_tag_b2a
     - 151,291, 152,490
   * - u_cplbuf_a2b, u_cplbuf_b2a
     - 86,653, 86,295
   * - u_edit_a, u_edit_b
     - 5,999, 5,955
   * - u_order_a, u_order_b
     - 30,447, 30,326
   * - u_tx_a, u_tx_b
     - 56,633, 56,799
   * - u_err_a, u_err_b
     - 2,988, 2,988
   * - u_db_a, u_db_b
     - 26,994, 27,078
   * - u_cfg
     - 39,615
   * - top-level glue
     - 93

Netlist simulation
------------------

A unit netlist is the flattened ``1_2_yosys.v`` that ``scripts/synth.sh``
leaves in ``<unit>/results/asap7/<unit>/base/`` of its output folder. The
make targets read it from ``$(BUILD)/synth``, where ``make synth`` puts it,
and the scripts called alone read it from ``MKB_SYNTH_OUT`` (``build/synth``
when unset). It is simulated
with the ASAP7 cell models of the flow
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the ``*RVT*.v`` files and
``empty.v``, read where they lie) and the macro models in ``dv/gls/``. The
platform's own macro files do not match the pins of the register file
macros, so ``dv/gls/`` has models written from the LEF and Liberty pin lists.
A whole-design netlist has about two million cells, which is too large for
the simulators here, so every netlist run is made unit by unit.

Two make targets run the netlists outside CI. Both take the units from
``GLS_UNITS``, whose default is ``mkb_err mkb_edit mkb_split``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Runs
   * - ``make netlist-check``
     - The reset run from X in Icarus and the unit testbench in Verilator,
       per unit. A unit is synthesized first unless its netlist is newer than
       its own sources, the shared modules and ``syn/``.
   * - ``make netlist-top``
     - The top-level smoke test in Verilator with one unit netlist in place
       of that unit's RTL, one unit per build. A missing netlist, or one older
       than its sources, fails the unit.

Reset from X
~~~~~~~~~~~~

Icarus starts the netlist from X, holds every input at zero and reset low for
16 cycles, and samples every output for the 256 cycles after reset. Every
control output must be known in every one of them. An output with a sibling
``<group>_valid`` is payload and must be known only while that valid is high.
An output that is handed out with a sibling ``<group>_ready`` and has no
valid of its own (``s_alloc_tag``) must be known while that ready is high.
Read data with no valid of its own (``m_aer_rdata``) is not checked. With
every input at zero no valid rises, so the payload outputs are checked only
in name. The run shows that the control state leaves reset known.

Unit testbench on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator runs the unit testbench of ``dv/unit/<unit>`` on seed 1 with the
netlist in place of the RTL and without the bound checkers, which bind to
signals that synthesis renames or removes. The unit's own files are taken
out of the testbench's file list, and the RTL of any other unit that the
testbench instances stays in (``mkb_pbuf`` is also tested behind an
``mkb_rx``). Verilator has no X, so this run checks function only. A unit
named in ``MKB_GLS_RESET_ONLY`` gets the reset run only, and the target then
fails as well.

The script defines ``MKB_NETLIST`` for this build. The testbenches of
``mkb_order``, ``mkb_split``, ``mkb_pbuf``, ``mkb_cplbuf`` and ``mkb_tag``
read signals inside the unit or inject bit errors through the RAM wrapper
models, and under that define they leave exactly those parts out, so their
checks at the ports run on the netlist. Without the define the testbench is
the same as before. The parts left out are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Testbench
     - Left out in a netlist build
   * - ``mkb_order``
     - The comparison of the consumed credit counters with the model, the
       phase with a bit flipped in the read queue RAM, and the drain wait on
       the internal busy flags, which is replaced by a wait for 200 quiet
       cycles at the ports
   * - ``mkb_split``
     - The phase with single and double bit errors in queued read records
   * - ``mkb_pbuf``
     - Bit errors in the payload RAM, the spill register and pending tail
       counts and their checks, and the owed credit counters in the hold
       check, which then waits until the partner's credits have been
       steady for eight cycles
   * - ``mkb_cplbuf``
     - Bit errors in the granule columns and piece records (the record
       error phase among them), the column write queue depths and their
       checks, and the check that no freed slot is written
   * - ``mkb_tag``
     - The cases that time their stimulus by the sweep index or read the
       completion lanes (timeout under allocations, idle reuse, down pulse
       at a record, walker race, departure after re-arm, back to back,
       context bypass) and the tracker RAM errors

Top-level test with a unit netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make netlist-top`` builds the cocotb top level as ``dv/run_top.py`` does,
from a file list that ``scripts/netlist_top.sh`` writes per unit:
``rtl/mkb.f`` without the unit's own top file, the checkers of
``rtl/sva.f`` without those bound to the unit itself, the netlist, the cell
models and the macro models. The unit's submodules stay in the list but are
not instanced. Every other unit keeps its RTL and its checkers. The test is
``test_netlist_smoke`` in ``dv/gls/test_netlist_top.py``. It brings both
sides up through APB and enumeration, sends posted writes of 64 and 512
bytes from A and of 64 and 128 bytes from B through both direct windows,
reads the peer host through both windows from each side (64 and 512 bytes
from A, 64 and 256 bytes from B), and checks every egress TLP, completion,
counter and credit against the reference model.

The netlist has no parameters left. ``mkb_top`` sets ``SIDE`` on
``mkb_err`` and ``mkb_db``, which Verilator reports and ignores
(``-Wno-PINNOTFOUND``). ``mkb_err`` does not use ``SIDE``. ``mkb_db`` uses it
only to compare it with ``s_acc_func``, so ``dv/gls/side_wrapper.py`` wraps
the ``SIDE`` 0 netlist and inverts ``s_acc_func`` for the ``SIDE`` 1
instance. The unit testbench of ``mkb_db``, which has one instance per side,
gets the same wrapper.

Verilator compiles the netlist's C++ at ``-O0`` (``MAKEFLAGS`` carries
``OPT_FAST``, set by ``MKB_NETLIST_OPT_FAST``), because the optimizer takes
most of the build time on a netlist. The ``--x-initial unique`` and
``--x-assign unique`` settings of ``dv/run_top.py`` stay, so the netlist
starts from random flip-flop values like the RTL. More Verilator options can
be given in ``MKB_NETLIST_VFLAGS``. The test can be changed with
``MKB_NETLIST_TEST`` and the seed with ``MKB_GLS_SEED``.

To run one unit::

   make netlist-top GLS_UNITS=mkb_edit

The script prints the build time, the test result and a summary line per
unit, and the logs are in ``build/gls-top/<unit>/``.

Flip-flops in Verilator
~~~~~~~~~~~~~~~~~~~~~~~

Verilator evaluates the UDP flip-flops of the ASAP7 library ahead of the
nonblocking assignments of the RTL. A flip-flop of the RTL that reads a
netlist output therefore captures the value of the next cycle. A
two-flip-flop test shows this (a ``DFFHQx4_ASAP7_75t_R`` output captured by
an RTL register was one cycle early, while a second cell captured it on
time). Every Verilator run therefore uses the plain clocked models of
``dv/gls/asap7_dff.v`` in place of the library's sequential file. The
netlists of ``mkb_err``, ``mkb_edit``, ``mkb_split``, ``mkb_xlat``,
``mkb_cplbuf`` and ``mkb_tag`` use no other sequential cell than
``DFFHQx4_ASAP7_75t_R``. A netlist with a latch, a clock gate or a scan flop
stops the build, because those cells then have no model. Icarus keeps the library models, because the reset run needs their X.

Results
~~~~~~~

Every run below was made on seed 1, on a heavily loaded 8-core machine, with
the netlist that ``scripts/synth.sh`` gave on the tree named in the last
column. Build is the Verilator build of the whole top level with the netlist
in place, and Test is the simulation of ``test_netlist_smoke``.

.. list-table:: Top-level smoke test with one unit netlist (``make netlist-top``)
   :header-rows: 1
   :widths: 14 11 11 11 11 14 28

   * - Unit
     - Cells
     - Result
     - Build
     - Test
     - Tree
     - Note
   * - mkb_err
     - 2,359
     - passed
     - 594 s
     - 144 s
     - before ``82c6cf5``
     - unit changed since
   * - mkb_edit
     - 6,034
     - passed
     - 678 s
     - 152 s
     - before ``82c6cf5``
     -
   * - mkb_split
     - 11,326
     - passed
     - 945 s
     - 187 s
     - before ``82c6cf5``
     -
   * - mkb_xlat
     - 23,403
     - passed
     - 1,339 s
     - 136 s
     - before ``7f4caab``
     - unit changed since
   * - mkb_db
     - 27,607
     - passed
     - 2,622 s
     - 249 s
     - ``8617e46``
     - ``SIDE`` wrapper
   * - mkb_order
     - 30,042
     - passed
     - 4,244 s
     - 329 s
     - ``8617e46``
     -
   * - mkb_cfg
     - 37,114
     - passed
     - 1,895 s
     - 169 s
     - ``8617e46``
     -
   * - mkb_rx
     - 47,404
     - passed
     - 5,575 s
     - 237 s
     - ``8617e46``
     -
   * - mkb_tx
     - 54,319
     - passed
     - 3,027 s
     - 292 s
     - ``8617e46``
     - before the ``PEER_DROP`` count of writes in the queue
   * - mkb_pbuf
     - 57,282
     - passed
     - 2,166 s
     - 191 s
     - ``8617e46``
     - before the old-link error change
   * - mkb_cplbuf
     - 76,465
     - passed
     - 2,932 s
     - 153 s
     - ``e70ad71``
     -
   * - none (RTL only)
     -
     - passed
     - about 450 s
     - 154 s
     - before ``82c6cf5``
     -

The ``mkb_err``, ``mkb_edit`` and ``mkb_split`` rows come from a tree before
the commit that first described this test, and the ``mkb_xlat`` row from a
tree shortly after it. Two of those units have changed since. ``mkb_err``
now holds its error messages toward a side from a down event until the
function reset has taken effect, and ``mkb_xlat`` registers the function
reset where it leaves the unit, so their rows are one change behind. The
``mkb_db``, ``mkb_order`` and ``mkb_cfg`` netlists were synthesized on
``8617e46`` (27,607 cells in 438 s, 30,042 cells in 259 s and 37,114 cells
in 308 s). Their builds took longer
than the earlier ones mainly because the three cores they were pinned to
were shared with two other Verilator builds. Note that the smoke test
reaches ``mkb_db`` only through the register writes of bring-up and four
MSI-X vectors that are dropped while MSI-X is disabled, so its doorbells,
scratchpads and MSI-X table are not exercised with its netlist in place.

The ``mkb_rx`` netlist was synthesized on ``8617e46`` (47,404 cells in
367 s), the same unit as in the final tree, and its build took over an hour
and a half on the shared cores. The ``mkb_cplbuf`` netlist was synthesized
on ``e70ad71`` (76,465 cells in 272 s), the same unit as in the final tree.
Of its build, Verilator took about 10 minutes, the two precompiled headers
of the top level about 30 minutes, and the other 528 C++ files about
11 minutes on two jobs.
The test with the netlist of ``mkb_tag`` in place has not been run. Its
netlist (138,418 cells, synthesized on ``e70ad71`` in 3,502 s) is almost
twice that of ``mkb_cplbuf``, so its build would need well over the
50 minutes that one took, and no such build has been started. The
``mkb_pbuf`` netlist was synthesized before the old-link error change of that unit
and the copies of its slot bypass flag. The ``mkb_tx`` netlist was
synthesized before ``mkb_tx`` counted the writes that a link-down finds in
its queue, so that row is one change behind. Verilator reports one ``UNOPTFLAT`` warning
on ``m_cd_first`` of the ``mkb_rx`` netlist, where some bits of the output
vector feed the logic of others. It is a warning about simulation speed.
Yosys ``check`` on that netlist, with the cells read from the slow-corner
Liberty files and flattened, finds no combinational loop.

Each unit was run with ``make netlist-top GLS_UNITS=<unit>`` or with several
units named in one call, ``mkb_cplbuf`` alone on a machine with a load
average of about 20. The RTL-only row is the same test built by
``dv/run_top.py --module dv/gls/test_netlist_top.py`` with the same C++
level, for comparison. In every passing run the model matched 68 egress TLPs
on side A and 72 on side B, and no error counter moved.

Before the flip-flop models were replaced, ``mkb_edit`` failed this test. The
checker ``a_retire_step`` of ``u_order_b.u_posted`` fired at 6,326 ns, in the
cycle the first posted write from the edit netlist reached the posted queue,
because the RTL of ``mkb_order`` took the record one cycle early. The same
netlist passes with ``dv/gls/asap7_dff.v``. ``mkb_err`` passed with either
model.

.. list-table:: Reset from X and unit testbench (``make netlist-check``)
   :header-rows: 1
   :widths: 14 10 30 46

   * - Unit
     - Tree
     - Reset from X (Icarus)
     - Unit testbench on the netlist (Verilator)
   * - mkb_rx
     - this tree
     - passed, 33 outputs checked
     - passed, 180,977 checks (built in 313 s)
   * - mkb_xlat
     - this tree
     - passed, 38 outputs checked
     - passed, 480,479 checks (built in 192 s)
   * - mkb_pbuf
     - this tree
     - passed, 22 outputs checked
     - passed, 672,315 checks (built in 165 s), without its payload bit
       errors and ring register counts
   * - mkb_split
     - this tree
     - passed, 15 outputs checked
     - passed, 1,052,995 checks (built in 49 s), without its bit error phase
   * - mkb_cplbuf
     - this tree
     - passed, 10 outputs checked
     - passed, 89,657 checks (built in 304 s), without its bit errors and
       column queue checks
   * - mkb_edit
     - this tree
     - passed, 20 outputs checked
     - passed, 44,524 checks (built in 64 s)
   * - mkb_order
     - this tree
     - passed, 19 outputs checked
     - passed, 463,629 checks (built in 49 s), without its counter checks
       and queue RAM phase
   * - mkb_db
     - this tree
     - passed, 5 outputs checked (``m_acc_rdata`` is read data)
     - passed, 186,849 checks (built in 533 s), with the ``SIDE`` wrapper
   * - mkb_err
     - this tree
     - passed, 10 outputs checked (``m_aer_rdata`` is read data)
     - passed, 175,614 checks (built in 52 s, the testbench sets ``SIDE``
       1, which the unit does not use)
   * - mkb_tag
     - this tree
     - failed, 17 of 19 outputs known, ``busy_count`` and ``free_count``
       unknown from 20 and 21 cycles after reset (see below)
     - not run. The testbench elaborates against the netlist
       (``verilator --lint-only`` with ``MKB_NETLIST``, 346 s, 2.6 GB), but
       the build was not started because the shared machine had only 3 to
       5 GB of memory free while its layouts ran
   * - mkb_tx
     - this tree
     - passed, 28 outputs checked
     - failed, does not build, because the testbench reads
       ``u_pack.out_valid_reg`` inside the unit (on the tree before the
       last ``mkb_tx_pack`` change it passed, 73,698 checks)
   * - mkb_cfg
     - this tree
     - passed, 60 outputs checked (APB ready and error among them)
     - passed, 7,637 checks (built in 154 s)

The rows marked this tree were measured by ``make netlist-check`` on a
heavily loaded machine, on netlists that ``scripts/synth.sh`` gave with two
flow threads. Eight units were synthesized before the last changes to
``mkb_cfg``, ``mkb_err``, ``mkb_tag`` and ``mkb_tx`` arrived, and they ran
in five calls with ``GLS_UNITS`` set to ``mkb_rx``, ``mkb_xlat``,
``mkb_edit mkb_split mkb_order mkb_pbuf``, ``mkb_db`` and ``mkb_cplbuf``.
Those changes add defines to ``rtl/mkb_defs.vh`` that the eight units do
not use and touch none of their files. ``mkb_err``, ``mkb_cfg`` and
``mkb_tx`` were synthesized by the target itself after those changes.
``mkb_split``, ``mkb_order``, ``mkb_pbuf``, ``mkb_cplbuf`` and ``mkb_tag``
were synthesized again on ``e70ad71``, the final RTL, and gave the same cell
counts and slack as before (``mkb_tag`` in the table of units above). Their reset runs and unit testbenches ran in the calls
``GLS_UNITS=mkb_cplbuf``, ``GLS_UNITS="mkb_split mkb_order mkb_pbuf"`` and,
for the reset run alone, ``MKB_GLS_RESET_ONLY=mkb_tag`` with
``GLS_UNITS=mkb_tag``. The netlists had the cell counts and slack of the
table below. Every unit but ``mkb_tag`` leaves reset from X with every
control output known. The unit testbench ran on the netlists of
``mkb_rx``, ``mkb_xlat``, ``mkb_edit``, ``mkb_db``, ``mkb_err``, ``mkb_cfg``,
``mkb_split``, ``mkb_order``, ``mkb_pbuf`` and ``mkb_cplbuf``, with
``dv/gls/asap7_dff.v`` in place of the library's flip-flops, and passed.
The testbench of ``mkb_tx`` still reaches inside its unit, so it cannot be
built against a flat netlist, and the target fails on it.
The ``mkb_pbuf`` row was measured again with ``GLS_UNITS=mkb_pbuf`` after
the copies of its slot bypass flag, on the 55,469-cell netlist of Results
(synthesized in 159 s), so its row in the table below is of the netlist
before them.

.. list-table:: Netlists of the rows marked this tree (``scripts/synth.sh``)
   :header-rows: 1
   :widths: 20 20 20 20

   * - Unit
     - Cells
     - Setup slack
     - Synthesis
   * - mkb_rx
     - 47,404
     - +801.7
     - 265 s
   * - mkb_xlat
     - 24,638
     - +781.2
     - 244 s
   * - mkb_pbuf
     - 57,606
     - +279.2
     - 394 s
   * - mkb_split
     - 11,486
     - +580.7
     - 83 s
   * - mkb_cplbuf
     - 76,465
     - +254.3
     - 590 s
   * - mkb_edit
     - 6,034
     - +1260.7
     - 34 s
   * - mkb_order
     - 30,042
     - +645.5
     - 152 s
   * - mkb_db
     - 27,607
     - +1288.2
     - 321 s
   * - mkb_err
     - 2,081
     - +1287.0
     - 36 s
   * - mkb_cfg
     - 36,747
     - +1034.3
     - not logged
   * - mkb_tx
     - 54,880
     - +784.0
     - 120 s

The tracker's netlist with one step logic per entry does not leave reset
from X known. With every input at zero, ``busy_count`` has an unknown bit
from the 20th cycle after reset and ``free_count`` from the 21st, while the
other 17 outputs stay known. A dump of the first 24 cycles shows the first
flip-flop that turns unknown after reset to be one bit of ``state_reg``,
about 15 cycles after reset. Its input cone reaches the sweep's
``visit_expired``, which has no reset and is computed from the unwritten
stamp RAM, and the completion lanes' RAM read data and error flags, which
are unknown because the lane RAMs are unwritten. The same netlist was then
run twice more in Icarus with every flip-flop and RAM word given a random
value instead of X (the second run with every value inverted). In both,
``busy_count`` stayed 0, ``free_count`` 256 and ``quarantine_count`` 0 for
all 256 cycles, and no event was raised. That points at X pessimism of the
gate-level simulation in the per-entry logic rather than at state that
really depends on the RAM contents, but two random fills prove nothing, and
the check fails until the tracker keeps those unknowns out of the entry
state. Those two runs used copies of the flip-flop and RAM models that are
not part of the repository.

The earlier run that passed was made on a netlist from before the per-entry
step logic (117,143 cells). In it the tracker's ``s_alloc_tag``, the head of
its ready-tag FIFO, which is not reset, was X for the first three cycles
after reset, while ``s_alloc_ready`` was low, and known in all 253 cycles in
which the ready was high. The reset testbench therefore treats an output
with a sibling ``<group>_ready`` and no valid of its own as payload of that
ready.

What was not run
----------------

The following has not been run, so its results are not known:

* a routed layout of ``mkb_cplbuf_emit`` on the RTL of this tree (see
  Completion buffer by parts)
* netlist simulation of the whole design, the top-level smoke test with the
  netlist of ``mkb_tag`` in place, and the unit testbenches of ``mkb_tag``
  (not started for lack of memory) and ``mkb_tx`` on their netlists (see
  Netlist simulation). The ``mkb_tx`` testbench now reads its ports only,
  but ``make netlist-check`` has not been run on this tree
