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
wrappers. Units run one after another, each in a few minutes at most.

The script prints its progress and one result line per unit with the cell
count, the worst setup slack and the total negative slack, then repeats the
lines as a summary. It exits non-zero when a flow step fails, a report section
is missing, the constraint check finds an unclocked or unconstrained pin, or a
unit has negative slack. Each unit leaves these files in its own folder:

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
     - Constraint check, cell count, the 20 worst setup paths and the slack
       summary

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

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constraint
     - Maximum
     - Minimum
   * - Clock ``clk`` period
     - 2500 ps
     -
   * - Input delay, every input except ``clk``
     - 500 ps
     - 50 ps
   * - Output delay, every output
     - 500 ps
     - 0 ps
   * - Input drive
     - ``BUFx2_ASAP7_75t_R``
     -
   * - Output load
     - 3.898 fF
     -

Before placement only data paths are timed. The reset net feeds every
register and is buffered only during placement, so paths from ``rst_n`` are
declared false while ``MKB_BEFORE_PLACEMENT`` is set in the environment.
``scripts/synth.sh`` sets it for its timing run. A layout run leaves it unset,
so there ``rst_n`` is timed like any other input.

Results
-------

Every number below was measured by ``make synth`` on the unit sources as they
stand in this tree, with the constraints above, at the slow corner and on the
unplaced netlist. Slack and TNS are in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 16 12 22 14 36

   * - Unit
     - Cells
     - Worst setup slack
     - TNS
     - Measured by
   * - mkb_rx
     - 37,756
     - 883.5
     - 0.0
     - ``make synth``
   * - mkb_xlat
     - 24,319
     - 782.0
     - 0.0
     - ``make synth``
   * - mkb_pbuf
     - 79,329
     - 353.0
     - 0.0
     - ``make synth``
   * - mkb_split
     - 2,361
     - 820.7
     - 0.0
     - ``make synth``
   * - mkb_edit
     - 1,598
     - 1385.2
     - 0.0
     - ``make synth``
   * - mkb_order
     - 52,973
     - 710.7
     - 0.0
     - ``make synth``
   * - mkb_tx
     - 73,521
     - 625.3
     - 0.0
     - ``make synth``
   * - mkb_cfg
     - 33,691
     - 1137.2
     - 0.0
     - ``make synth``

Every unit meets the 2.5 ns clock at the slow corner before placement. The
posted buffer has the least margin, on the path from ``s_rd_slot`` through
the read admission compare to ``s_rd_ready``.

What was not run
----------------

The following has not been run, so its results are not known:

* place and route of any unit (``make pnr``), so no wire parasitics, clock
  tree or reset buffering enters the numbers above
* hold checks, and setup checks at the fast corner
* synthesis of ``mkb_top`` as a whole
* gate-level simulation of the netlists
