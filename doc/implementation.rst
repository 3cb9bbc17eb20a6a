Implementation
==============

roller-sccc is taken from RTL to layout with open-source tools. You check the RTL with Verilator and slang
(``make lint``), Yosys (``make elab``), simulation against the reference model (``make test``), SymbiYosys proofs
(``make formal``) and mutants (``make mutants``). Yosys with the slang frontend then maps each build to IHP SG13G2
standard cells and SRAM macros, and OpenROAD buffers and times the netlist at the slow corner (``make synth``). Each
build is laid out one unit at a time with the OpenROAD flow (``make pnr``), and the netlist of the small build is
simulated with the top-level testbench (``make gate``).

``make lint`` also compiles ``sw/rsc_regs.h`` with gcc and g++ against values taken from the Interface specification
(``dv/sw/rsc_regs_check.c``), and it tests the input stamps and the results table of the layouts on fake work folders
(``scripts/pnr_scripts_test.py``, see Layout). ``make test BUILD=large COVERAGE=1`` compiles the same tests with line and cover-point
coverage, and each test leaves ``coverage.dat`` in its output folder. ``make coverage`` reads that data and gives the
line, branch and cover-point figures of both builds, with the exclusions of ``dv/coverage/exclusions.tsv``.
``make elab`` has Yosys read the whole design and fails on any latch, combinational loop, undriven or multiply driven
net. Both targets also check the layout tops named in ``LINT_UNITS``, for a unit that the decoder does not instance
yet. The list is empty, because the decoder instances every unit.

Outputs go to ``build/`` unless you set ``OUT``. A test leaves its compile and run logs in ``build/<BUILD>/<test>/``.

Tools
-----

You need GNU make, gcc and g++, Verilator 5.052 with ``verilator_coverage``, slang, Yosys with the slang frontend,
SymbiYosys with the ABC ``pdr`` engine (``make formal``), eqy with Bitwuzla (``make mutants``), Python 3 with NumPy,
``shuf`` from coreutils (``dv/mutants/draw_mutants.py``) and git. ccache is used when it is installed. The physical
targets also need OpenROAD, the OpenROAD flow (``FLOW_HOME``), the IHP SG13G2 PDK (``PDK_ROOT``) and GNU time
(``/usr/bin/time``), and ``make gate-reset`` needs Icarus Verilog.

``bash .ci/run`` installs make, gcc, g++, ccache, coreutils and git from Debian packages and NumPy with pip when they
are missing, and it stops when Verilator, slang, Yosys or Python 3 is not on the path.

Synthesis and timing
--------------------

``make synth`` keeps the hierarchy, so that each unit gets its own figure and the large build fits in memory. The slang
frontend gives every instance its own module, and ``syn/merge_modules.py`` merges the modules whose bodies are the
same, so the eight SISO engines of the large build are mapped once. ABC maps each module with the flow's speed script up
to its mapping step. The script's own buffering and sizing are left out, because they work from a wire-load guess and
cannot see a net that crosses a module boundary. OpenROAD then buffers the high-fanout nets of the netlist without
placement (``repair_design -pre_placement``), which changes no logic, and times it at the slow corner (1.08 V, 125 C)
against ``syn/rsc.sdc`` with its 0.25 ns uncertainty. The reset is false-pathed until placement, where the flow buffers
it. Wire delay is not counted, so the slack is an upper bound for the layout. The buffering adds buffers that the cell
counts below leave out.

``make synth`` runs ``make synth-netlist`` (Yosys) and then ``make synth-timing`` (OpenROAD and the summary), which you
can repeat on its own on the same netlist. The timing step runs under an address-space limit of ``STA_MEMORY_GB``
(12 GB unless you set it), so that on a shared machine it fails rather than pushing other runs out of memory. The small
build is mapped and timed whole, in one Yosys and one OpenROAD run.

The large build at two steps a clock holds eight SOVA engines and eight max-log-MAP engines, about four million cells,
which would need an estimated 15 GB in one OpenROAD run, more than a shared machine leaves free. ``make synth
BUILD=large`` therefore splits it by ``SPLIT_ENGINES`` (``rsc_siso_engine`` and ``rsc_map_engine`` in the large build,
none in the small one):

1. ``make synth-engines`` maps and times each engine once from its layout top (``rsc_siso_engine_pnr`` and
   ``rsc_map_engine_pnr`` at the build's ``STEPS``) into ``build/synth/large/<top>/``, with its own summary.
2. ``make synth-model``, which that target calls for each engine, links the engine module of the same netlist in
   OpenROAD, buffers it as the timing step does and writes a timing model of it (``write_timing_model``), with every
   port launched and captured at the clock edge. ``scripts/model_lef.py`` writes a LEF of the model's pins, because
   OpenROAD links a cell only with a LEF view.
3. ``make synth-netlist`` maps the rest of the build with both engine modules left as black boxes, and ``make
   synth-timing`` times it with the models in place of the 16 engines. The paths between an engine and the units
   around it are therefore timed through the model, with the logic on both sides.

The summary of the large build adds each engine's cells, area and macros once per instance, and takes the engine loop
groups from the engine runs. The worst setup slack of the build is the lower of the run of the rest and the paths
inside each engine (groups ``clk``, ``macro_read``, ``macro_write`` and the loops). The engine runs' ``in2reg`` and
``reg2out`` groups time the engine ports against the port budgets of ``syn/rsc.sdc``, which do not hold inside the
build, so they are left out of that figure. The buffering of an engine does not see the load of the units around it.

``scripts/synth_report.py`` writes the summary to ``build/synth/<BUILD>/summary.rpt`` and fails the target on a
missing, cut or unreadable report. It lists the cells and area of each unit, the macros, the worst setup slack of each
path group, the ten worst paths and the worst setup slack into each unit. The worst path into each unit is in
``unit_paths.rpt`` next to it. Pass the top's parameters in ``TOP_PARAMS``, which the report also reads to know which
units the build must hold (``rsc_acs_radix4`` and the dual-port macro at ``STEPS`` = 2 only).

The engine loops have path groups of their own, each with the paths from any flop into the flops of one unit:
``metric_acs`` (the SOVA metric manager with its add-compare-select), ``htu`` and ``rtu`` (the register exchange),
``output_calc`` and ``map_recursion`` (the forward recursion and the two backward recursions of the max-log-MAP
engine). The report gives the worst path of each with its logic levels, and it fails the whole design when a group
has no paths.

Every script reads the single-port macro views from the platform and the dual-port macro views
(``RM_IHPSG13_2P_1024x16_c2_bm_bist``) from the PDK, as ``syn/config.mk`` does, through ``syn/macro_views.tcl``. The
PDK's liberty files of the dual-port macro give ``max_capacitance`` in pF already, so ``syn/sta.tcl`` reads them as
they are.

You can synthesize and time one unit on its own from its layout top, whose file in ``syn/units/`` the target adds to
the file list, into ``build/synth/<BUILD>/<top>/``. For example ``make synth BUILD=large TOP=rsc_siso_engine_pnr
TOP_PARAMS="STEPS=2"`` maps the SOVA engine at two steps a clock, as the first step of the large build does, and
``TOP=rsc_map_engine_pnr`` the max-log-MAP engine. The report then lists the units that the top holds and leaves out
the units of ``rsc_top``.

Both builds meet timing with no failing path. The small build (``make synth BUILD=small``) has 5.100 ns of worst setup
slack, 509,859 cells and 22 macros. Its closest paths run from the LLR store macros into the store's read registers, and
its loops have 7.984 ns (add-compare-select), 9.545 ns and 10.380 ns (reliability update and hard decisions) and 7.729
ns (max-log-MAP recursions). The large build at two steps a clock (``make synth BUILD=large``) has 2.634 ns of worst
setup slack, 4,285,935 cells and 50 macros. Its closest path is in the max-log-MAP engine, from the engine's registered
trellis memory (``nu``) into the forward recursion's metrics, through 73 levels of logic. The SOVA engine has 5.974 ns
on the radix-4 add-compare-select loop of its metric manager (52 levels), 7.082 ns and 8.487 ns into the reliability
update and the hard decisions, and 9.617 ns into the output calculation. In the rest of the build the closest paths run
from the LLR store macros into the store's read registers (6.236 ns), and every path into an engine port has at least
12.834 ns. The large build's engine runs are from commit aeba0d2, whose ``rtl/`` differs from this tree's only in
``rsc_sync_fsm.sv``, ``rsc_sync_writer.sv`` and ``rsc_waivers.vlt``, none of them in an engine.

The run times below were measured on an 8-core machine shared with CI, a layout and the gate-level compile, at a load
average of up to 34. The engine runs of the large build ran one after the other with ``make synth-engines``, the SOVA
engine first, and the rest of the build was mapped beside them.

.. list-table::
   :header-rows: 1
   :widths: 36 14 14 12 24

   * - Step
     - Build
     - Peak memory
     - Time
     - Measured by
   * - ``make synth-netlist`` (Yosys)
     - small
     - 1.2 GB
     - 25 min
     - ``make synth BUILD=small``
   * - ``make synth-timing`` (OpenROAD)
     - small
     - 2.7 GB
     - 11 min
     - ``make synth BUILD=small``
   * - ``make synth-netlist``, SOVA engine
     - large
     - 1.5 GB
     - 26 min
     - ``make synth BUILD=large``
   * - ``make synth-timing``, SOVA engine
     - large
     - 1.8 GB
     - 41 min
     - ``make synth BUILD=large``
   * - ``make synth-model``, SOVA engine
     - large
     - 1.5 GB
     - 60 min
     - ``make synth BUILD=large``
   * - ``make synth-netlist``, max-log-MAP engine
     - large
     - 0.3 GB
     - 3 min
     - ``make synth BUILD=large``
   * - ``make synth-timing``, max-log-MAP engine
     - large
     - 1.1 GB
     - 2 min
     - ``make synth BUILD=large``
   * - ``make synth-model``, max-log-MAP engine
     - large
     - 0.9 GB
     - 3 min
     - ``make synth BUILD=large``
   * - ``make synth-netlist``, the rest
     - large
     - 1.6 GB
     - 57 min, of which about 30 min held stopped while CI compiled
     - ``make synth BUILD=large``
   * - ``make synth-timing``, the rest
     - large
     - 1.1 GB
     - 2 min
     - ``make synth BUILD=large``

The table below gives the standard cells after mapping and before buffering, counted once per instance with everything
below it, from ``make synth BUILD=small`` and ``make synth BUILD=large``. The large build's figures are the sums of
its split runs, with the engines from commit aeba0d2. At two steps a clock the max-log-MAP engine holds each window bank, the alpha buffer and
the output buffer as two buffers of 16 entries, one for each index within a group of two steps, so the large build's
rows of these buffers give one of the two.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Unit
     - Small build cells
     - Small build area (mm^2)
     - Large build cells
     - Large build area (mm^2)
   * - SISO engine, one of S
     - 129,052
     - 1.74
     - 325,854
     - 3.83
   * - metric manager
     - 7,642
     - 0.09
     - 45,639
     - 0.57
   * - radix-4 add-compare-select, one a state
     -
     -
     - 1,476
     - 0.02
   * - hard decision traceback
     - 9,222
     - 0.16
     - 17,153
     - 0.25
   * - reliability update
     - 107,551
     - 1.37
     - 253,335
     - 2.83
   * - output calculation
     - 1,958
     - 0.03
     - 4,157
     - 0.06
   * - max-log-MAP engine, one of S
     - 71,190
     - 1.37
     - 186,222
     - 2.80
   * - recursion, backward form (acquisition and backward pass in turn), each
     - 8,084
     - 0.09
     - 40,873
     - 0.49
   * - recursion, forward form
     - 7,415
     - 0.09
     - 39,839
     - 0.47
   * - LLR stage
     - 17,697
     - 0.23
     - 18,063
     - 0.23
   * - window bank, each
     - 3,629
     - 0.10
     - 1,588
     - 0.05
   * - alpha buffer, each
     - 10,745
     - 0.33
     - 5,218
     - 0.17
   * - output buffer, each
     - 3,302
     - 0.10
     - 1,549
     - 0.05
   * - extrinsic array, each of two
     - 489
     - 0.01
     - 2,852
     - 0.06
   * - decoder, all engines
     - 425,998
     - 6.62
     - 4,196,201
     - 54.51
   * - receive path
     - 25,196
     - 0.40
     - 28,694
     - 0.48
   * - job engine
     - 14,531
     - 0.27
     - 14,524
     - 0.27
   * - AXI manager
     - 2,008
     - 0.04
     - 2,008
     - 0.04
   * - register file
     - 29,505
     - 0.53
     - 31,780
     - 0.64
   * - encoder
     - 12,621
     - 0.20
     - 12,728
     - 0.20
   * - whole design
     - 509,859
     - 8.06
     - 4,285,935
     - 56.14
   * - SRAM macros
     - 22
     - 2.93
     - 50
     - 5.93

At two steps a clock the SOVA engine grows from 129,052 to 325,854 cells, most of it in the reliability update
(253,335 cells), whose exchange applies two updates a clock. The max-log-MAP engine grows from 71,190 to 186,222 cells,
most of it in its three recursions. The large build at one step a clock, with both engines, had 1,739,648 cells
(28.16 mm^2) and 66 macros (3.82 mm^2) on commit 1566027. At two steps its frame and extrinsic banks are 32 dual-port
macros in place of 48 single-port ones, beside the 16 macros of the decision memory and the 2 of the encoder.

``rsc_ram`` maps an array of more than 4,096 stored bits (data and parity) to SRAM macros and a smaller one to flops,
unless its instance sets ``MAPPING`` to ``"macro"``, which asks for macros at any size. ``rsc_ram_macro`` then picks the
macro type and arrangement of least area from its table of macro areas. Words past the last full row of macros can go to
flops, and in an array mapped on request so can the bits past the last full column of macros. The large build's decision
memory is mapped on request, so each of its 16 banks of 33 words is one 64x64 macro with the data bits and a column of
33 parity flops. Its 16 macros take 0.81 mm^2 in ``make synth BUILD=large``, where the flops of commit 4a0fef0 took
140,963 cells (3.13 mm^2).

At two steps a clock every bank of the frame buffers and of the two extrinsic arrays has two ports, port A for the
first step of a clock and port B for the second. ``rsc_ram`` with ``PORTS`` = 2 builds such a bank from the dual-port
1024x16 macro (``RM_IHPSG13_2P_1024x16_c2_bm_bist``) and puts the words past the macro rows into a dual-port row of
flops, so a bank of the large build (1,025 words of 14 bits with parity) is one macro and one flop row. Parity is kept
per lane on both ports. The macro has no conflict handling, so two writes to one word in one clock would corrupt it. The
S writes of one step go to S different banks, and the two steps of a clock never share an offset, but two lanes of one
pair word can be written in the same clock, one by each step. ``rsc_ext_mem`` therefore compares the two ports'
addresses of each bank and merges such a pair into one port A write with both lane masks. The bound checker of the
wrapper asserts that no two writes to one word and no write and read of one word on the two ports meet in a clock.

Units at two steps a clock
~~~~~~~~~~~~~~~~~~~~~~~~~~

``STEPS`` is a parameter of ``rsc_top``, passed to the register file for ``ID.STEPS`` and to every unit between the
memories and the engines: the LLR store and its read interface, the extrinsic arrays, the inner schedule and correction
pass, the QPP generators, the outer reader and both gearboxes, and the SOVA and max-log-MAP engines. Each of these
units holds one port or one set of step signals per step of a clock, the earlier step at index 0, and a clock may carry
either step alone. The register file takes it only for ``ID``. The receive path ahead of the store, the job engine,
the AXI manager, the iteration control, the decision memory, the encoder and the output packer do not depend on it.

The add-compare-select of one state is ``rsc_acs`` for one step and ``rsc_acs_radix4`` for two. The metric manager
keeps a loop register that holds the metrics after the clock's last step before that step's minimum is subtracted. The
subtraction is deferred to the next clock, where it joins the clip limits of ``rsc_acs_radix4``, so no minimum tree
sits on the loop. The minima of the next clock are found beside the loop from the smallest edge cost out of every
state. A clock with one step, or whose second step starts a window, takes one step in the loop. The side results of the
first step of a pair (its decisions, differences and best state) come from a row of ``rsc_acs`` beside the loop,
which starts from the stored metrics. ``rsc_metric_radix4_chk``, bound to every metric manager, checks each of these
subtractions.

The hard decision and reliability exchanges apply the updates of a clock in step order, each on the rows that the
previous one left. The exit column that the first update pushes out is registered beside the rows, so the output
calculator reads both steps of a full clock in the next clock, the first from that register and the second from the
last stage of the rows. The tags and priors move beside the exchange by the updates of each clock.

Every lane must deliver the results of one clock's steps together, because the inner schedule writes the extrinsics of
all lanes in the clock they arrive, on the port of each step, and two lanes of different steps could meet on one bank
port. The SOVA engine therefore stamps each step with its slot and the clock it entered, and the output calculator
holds an exit read one clock early until its step's turn, so every result leaves 22 clocks after its step in that
step's slot. This holds whenever step ``X + 31`` enters within 16 clocks of step ``X`` or the flush reaches ``X`` in
time, which the inner half always gives for every phase of a lane's start and end. With sparser input a result leaves
later, still in step order. The max-log-MAP engine delivers every result of a stream without gaps 74 clocks after its
step, in its slot.

The max-log-MAP recursions take both steps from the stored metrics in the base of two single steps. The metrics
after the first step, which the LLR stage needs, are formed beside the loop, and their minimum is taken from the first
step's survivors. The engine splits each window bank, the alpha buffer and the output buffer into one
``rsc_map_buffer`` per index within a group of two steps, each 16 entries deep, so each index has at most one write per
clock. A backward pass takes the second step of a group first.

The QPP generator runs one recurrence per step of a clock with a stride of two positions. Step ``k`` starts at
``pi(x + k)`` with the stride ``2 delta(x + k) + dd``, and the stride grows by ``4 dd`` every clock, so an advance is
still one add and one compare against ``W`` per step. Only the start values, sums of up to five offsets, need a wider
reduction at the load.

The outer reader reads two words of a bank row per clock, the next word on port B, and hands each lane up to four
values, never past the end of the row. The outer gearbox of each lane assembles up to two engine steps a clock from
those values by the puncture pattern, and each of its flush clocks is worth two flush steps. The output gearbox takes
up to two results per clock, writes their four extrinsics as whole words of its own ``E_o2i`` bank, port A first, and
collects up to two decisions per clock into the decision words.

Layout
------

``make pnr`` lays out every unit of the large build with the OpenROAD flow at 64 MHz, and ``make pnr BUILD=small``
every unit of the small build. Each layout is timed at the slow corner (1.08 V, 125 C) and the fast corner against
``syn/rsc.sdc``, which gives every port a maximum delay of 4.0 ns and a minimum delay of 0.5 ns. The fast corner takes
the standard cells at 1.32 V and -40 C (``sg13g2_stdcell_fast_1p32V_m40C``) and the SRAM macros at 1.32 V and -55 C,
because the PDK has no standard-cell library at -55 C and no macro views at -40 C.

The full design is far past 40,000 cells (about 326,000 cells per SISO engine and 4.3 million for the large build at
two steps a clock, see the section Synthesis and timing), so ``make pnr`` lays it out one unit at a time from the one config in
``syn/config.mk`` and the one SDC in ``syn/rsc.sdc``. ``DESIGN`` names the unit's layout top in ``syn/units/``, such
as ``rsc_frame_sync_pnr``. Each layout top has flat ports, because the flow's frontend refuses interface ports at the
top, and it sets the large build's parameters (S = 8) unless this section says otherwise. ``DESIGN_PARAMS`` overrides
them, and a unit with flat ports of its own (such as ``rsc_ram``) can be named directly. The SISO engine is laid out by
its sub-units (``rsc_output_calc``, ``rsc_metric_manager``, ``rsc_htu`` and ``rsc_rtu_pnr``), and so is the
max-log-MAP engine (see Max-log-MAP engine below). The units of the decoder's inner and outer halves are laid out
from their own modules (see Decoder halves below). At the end of each run
``syn/final_checks.tcl`` writes the worst setup and hold slack of each corner and the routed net count to
``reports/.../6_final_checks.rpt``, which ``scripts/pnr_table.py`` reads with the flow's own reports.

The layouts of each build are listed in ``syn/pnr_large.list`` and ``syn/pnr_small.list``, and ``make pnr`` takes the
list of ``BUILD`` (large unless you set it), or the file that ``PNR_LIST`` names. Each line holds a layout top and the
``DESIGN_PARAMS`` that give it the build's parameters, such as ``rsc_dec_mem S 8 DEPTH 33``, and ``#`` starts a
comment. Every line of a top with a ``STEPS`` parameter gives ``STEPS``, 2 in the large build's list and 1 in the small
build's, because the value picks the unit's settings (see below). The iteration controller keeps
the S = 2 of its reduced top there, and the large build's decision memory has a line of its own. In the small build's
list the tops with an S parameter get S = 2, the output gearbox gets the small build's decision memory depth, and the
decision memory is laid out inside the iteration controller.

Each layout runs in a work folder named after its top and parameters, such as ``build/pnr/rsc_metric_manager-STEPS2``,
or ``build/pnr/<top>`` when it has none, and the flow's output goes to a log beside it
(``build/pnr/rsc_metric_manager-STEPS2.log``). The terminal shows when each layout starts and ends, whether its flow
passed and how long it took. ``PNR_JOBS`` layouts run at a time (1 unless you set it), each with ``NUM_CORES``
threads, which is the machine's core count divided by ``PNR_JOBS`` unless you set it. A layout whose flow fails does
not stop the others. ``scripts/pnr_table.py`` then prints the results table of the list (see Layout results), and
``make pnr`` fails when a flow failed or when the table fails a layout. Run it again to resume, because the flow skips
the steps that have finished. ``make pnr-table`` prints the table alone.

The flow redoes a step only when a file that it tracks is newer than the step's result. It tracks the RTL, the SDC and
some of the floorplan and routing scripts, but not the settings in ``syn/config.mk``, and it misses a change that
leaves a file older than the result, such as a file restored with its old time. Before the flow starts, ``make pnr``
therefore writes a stamp of the layout's inputs to ``layout.stamp`` in the work folder. It holds the ``DESIGN_PARAMS``,
every setting that ``syn/config.mk`` exports to the flow for this top with the value that make gives it, and the
SHA-256 hash of every file of this tree that the layout depends on. Those files are the RTL files of the top's
hierarchy (every RTL file holds the module, package or interface of its name, so the hierarchy follows from the names
that each file uses), the SDC and hook scripts that the settings name, and the top's own files in ``syn/units/`` with
the scripts that they source. A setting of another unit, a comment in ``syn/config.mk`` or an RTL file outside the
hierarchy therefore leaves the stamp as it is, while a change to ``rsc_pkg`` changes the stamp of every layout. A
setting on the make command line, such as ``PLACE_DENSITY=0.5``, takes precedence over ``syn/config.mk`` in the flow,
so the stamp also holds every such setting apart from ``DESIGN``, ``DESIGN_PARAMS``, ``BUILD``, ``OUT``,
``NUM_CORES``, ``FLOW_HOME`` and the ``PNR_`` variables, and the results table fails a layout that has one. When the
work folder holds a layout whose stamp is missing or differs, ``make pnr`` removes the flow's results and starts that
layout over, and it names the files and settings that changed. Note that the flow itself synthesizes a layout again
after a change to any file of the RTL list, because it reads the whole list for each top, and the result is then the
same netlist.
``scripts/pnr_stamp.py`` computes the stamp for ``make pnr`` and for the results table alike, and
``python3 scripts/pnr_stamp.py check --work build/pnr/rsc_htu-STEPS2 rsc_htu STEPS 2`` compares one work folder with
the tree.

``make pnr DESIGN=<top> DESIGN_PARAMS="..."`` runs one layout in the same work folder, with the flow's output on the
terminal, and ``PNR_STEP=place`` stops it after placement. ``PNR_STEP`` without ``DESIGN`` stops every layout of the
list at that step and leaves out the table. ``syn/config.mk`` has no default top, so the flow stops with an error
when it is started without one.

A setting that differs between units is given in ``syn/config.mk`` by a variable named after the layout top, such as
``DIE_SIDE_rsc_encoder_pnr``. Where a unit needs another setting at two steps a clock, a variable that also ends in the
top's ``STEPS`` value, such as ``DIE_SIDE_rsc_llr_store_pnr_steps2``, takes precedence in a run at that value. The
value is the one in ``DESIGN_PARAMS``, not the top's own default, so ``syn/config.mk`` stops the flow when a top
with a ``STEPS`` parameter is started without it, or a top without one with it.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Variable
     - Default
     - Use
   * - ``DIE_SIDE_<unit>``
     - none, the die follows from the utilization
     - fixed square die, for a core under 100 um, a unit with many port bits or a unit with macros
   * - ``CORE_UTILIZATION_<unit>``
     - 35 %
     - cell area over core area
   * - ``PLACE_DENSITY_<unit>``
     - 0.6
     - target density of global placement
   * - ``GRT_LAYER_ADJUSTMENT_<unit>``
     - ``Metal2-Metal5 0.05``
     - share of each routing layer that global routing leaves free
   * - ``HOLD_SLACK_MARGIN_<unit>``
     - 0.2 ns
     - margin of hold repair
   * - ``REPAIR_BUFFER_PERCENT_<unit>``
     - 20 % of the instances
     - buffer limit of timing repair
   * - ``MACRO_PLACE_HALO_<unit>``
     - 40 um
     - keep-out around each SRAM macro placed by the macro placer
   * - ``SETUP_SLACK_MARGIN_<unit>``
     - 0 ns
     - setup slack that timing repair keeps, also while it repairs hold
   * - ``CELL_PAD_GLOBAL_<unit>``, ``CELL_PAD_DETAIL_<unit>``
     - 0 sites
     - free sites beside each cell in global and detailed placement

The flow places the pins two tracks apart, on Metal2 along the top and bottom edges and on Metal3 along the left and
right, which gives about 4.4 pins per micron of die side. A unit with many port bits therefore gets a die sized by its
pins. The output packer's 2,673 port bits would fit a 600 um die, but its die is 800 um, to keep its 14,638 cells (commit c81bf11) near
35 % utilization. At 77 % in a 200 um die the QPP generator's detailed routing stalled on commit c81bf11, so its die is
280 um. The core
is 20 um inside the die, because the power ring ends 16.5 um outside the core and its Metal3 vias must stay clear of
the edge pins.

Detailed routing starts from many Metal2 shorts where cells are packed, while Metal4 and Metal5 carry less than a tenth
of the wire. The output packer's first detailed routing pass ended with 22,882 violations at a placement density of
0.6. At 0.4, and with 30 % of Metal2 and 20 % of Metal3 left free in global routing, the same pass ended with 14,159
(both on commit 4096e81).

After clock tree synthesis a flop or macro input that takes its data straight from an input port misses hold, because
the clock latency and the 0.25 ns uncertainty exceed the 0.5 ns minimum input delay. It misses by up to 0.06 ns in the
AXI manager and 0.24 ns in the output packer (commit c81bf11), and 1.67 ns at the SRAM macro inputs of the iteration
controller (commit 4096e81), and each
such input needs one or more delay buffers. At a 0.2 ns margin and the default buffer limit, hold repair stopped with
RSZ-0060 in the AXI manager, the hard decision traceback and the iteration controller (commits c81bf11 and 4096e81), so such units are repaired to a
0.1 ns margin, and most of them get a buffer limit of 100 %, which ``syn/repair_limits.tcl`` passes to the resizer.
The large build's decision memory stops in the same way, after 2,602 hold buffers at the 0.2 ns margin (commit
c7a9d16), so it gets the same settings. The encoder is repaired to 0.3 ns, because at a 0.1 ns margin the routed wires
took more than the margin at an SRAM macro address pin (commit df8ddae). In its passing layout (commit f426f43) the
routed wires take 0.29 ns of the margin at a macro data pin, so the margin stays. It costs setup time, because the ``job_crc_cols`` ports feed the CRC column sum directly: the hold
repair puts delay cells on that sum, six of them (3.9 ns) on the worst path after clock tree synthesis. The results
table at the end of this section checks the hold slack of the routed layout at both corners.

Macro floorplans
~~~~~~~~~~~~~~~~

The units with SRAM macros have their macros fixed by ``syn/units/<unit>_macros.tcl``, which the flow sources before
its macro placer. Every macro faces a channel of standard cells with its pins, and no macro sits within 17 um of the
core edge, so the port pins are routed past them. The LLR store's 32 macros stand in four rows of eight, one column per
bank, and the two rows of each buffer face each other across a 47 um channel. The encoder's two macros sit side by side
in the middle of its die. The iteration controller's extrinsic array macros stand in two rows on the left of its core,
with their pins toward a 359 um band of cells between the rows. Its decision memory macros fill a column on the right,
where the two buffers of each bank and column face each other across a 146 um band, and a 117 um spine of cells
separates the two blocks. Every band runs out to a core edge, and ``syn/units/rsc_iter_ctrl_pnr_pins.tcl`` places the
port pins only where an edge meets a band or the spine, so that no port wire has to pass a macro on its way to the
cells.

At two steps a clock both units have dual-port macros (``RM_IHPSG13_2P_1024x16_c2_bm_bist``, 403 um wide and 385 um
high, with every pin along one long edge), and a floorplan file whose name ends in ``_steps2_macros.tcl`` replaces the
one above. Each of the LLR store's 16 banks is one such macro. They stand in four rows of four on a 1,900 um die, the
two rows of each buffer face each other across a 109 um channel, and the buffers sit back to back. Each of the
iteration controller's extrinsic array banks is four of them, where one 4096x16 macro holds it at one step a clock. The
16 stand in a grid of four by four on the left of a 2,600 um die, and the two rows of each array face a 459 um band of
cells. The decision memory column is placed as at one step a clock, behind a 124 um spine, and the same pin file
applies. In both grids the column pitch is 12 strap pitches (453.6 um), so that every column clears the TopMetal1
straps as the first one does. The macro grid of the power network (``syn/pdn.tcl``) straps the dual-port macros as it
does the single-port ones.

The large build's decision memory (``rsc_dec_mem``) has its 16 macros in two columns, one for each buffer. Banks 2k
and 2k + 1 face each other with their pins across a 200 um channel, and the pairs sit back to back with a 20 um gap
that is a placement blockage. The 64x64 macro is 784 um wide and 64 um high, with all of its pins along one long edge,
and it blocks Metal2 and Metal3 and 94 % of Metal4 over its full height. Every vertical wire between the channels, such
as the read select over the 16 banks, therefore runs in the 236 um spine between the columns or in the 75 um and 80 um
margins beside them, which sets the die at 2,000 um. On an 1,800 um die with a 47 um spine, global routing ended with
two Metal3 overflows where the pin rows meet the column edges (commit 7c4aa78). With each macro facing a channel of its
own and an 85 um spine, it still had 672 overflowed edges after 10 of its 30 extra iterations, most of them wires that
crossed a macro row (commit f426f43).

On commit 0641c46 the macro placer (``rtl_macro_placer``) needed a 1,700 um die for the LLR store, spread each bank over the die and
turned some macro pins toward the core edge. A macro edge is kept clear of the TopMetal1 straps, because a strap within
the halo of the macro power grid loses its vias to the Metal1 rails (PDN-0110). The dies of the LLR store and the
iteration controller are set by their macros, so their cells fill only a small part of the core between them. At
800 um the encoder's cells filled 57 % of the core left by its macros after global placement on the same commit, so its
die is 940 um.

The floorplans below are from runs stopped after placement, apart from those of the iteration controller and the
decision memory, which are read from the placement of their full runs. Cells are counted after synthesis, and the cell
area after global placement includes the tie cells and buffers that the flow adds.

.. list-table::
   :header-rows: 1
   :widths: 15 7 13 8 9 11 11 17 9

   * - Unit
     - Die (um)
     - Macros
     - Macro area (mm^2)
     - Cells after synthesis
     - Cell area after global placement (um^2)
     - Utilization of the core left by the macros
     - Measured by
     - Measured on
   * - rsc_llr_store_pnr
     - 1,560
     - 32 of 1024x8
     - 1.581
     - 2,220
     - 60,483
     - 8.4 %
     - ``make pnr DESIGN=rsc_llr_store_pnr PNR_STEP=place``
     - 0641c46
   * - rsc_encoder_pnr
     - 940
     - 2 of 1024x16
     - 0.159
     - 14,137
     - 236,166
     - 36.5 %
     - ``make pnr DESIGN=rsc_encoder_pnr PNR_STEP=place``
     - 0641c46
   * - rsc_iter_ctrl_pnr
     - 1,700
     - 4 of 4096x16, 8 of 256x48
     - 1.597
     - 3,554
     - 86,692
     - 7.5 %
     - ``make pnr DESIGN=rsc_iter_ctrl_pnr``
     - 9c8ec76
   * - rsc_dec_mem
     - 2,000
     - 16 of 64x64
     - 0.808
     - 5,968
     - 157,814
     - 5.2 %
     - ``make pnr DESIGN=rsc_dec_mem DESIGN_PARAMS="S 8 DEPTH 33"``
     - f426f43

Layout tops of reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three units have a layout top of reduced size:

- The reliability update is 106,943 cells in the large build at one step a clock (commit df8ddae), so ``rsc_rtu_pnr`` keeps 4 of the 32 stages of each
  reliability row (the unit's ``DEPTH`` parameter, which the engine leaves at the traceback depth ``TB_DEPTH``), about
  an eighth of its cells. Each of the 2 x 16 rows is a chain of identical stages. A stage adds the exchange delta to
  the previous stage of the survivor and competitor rows, compares, keeps the smaller value in a 6-bit register and
  feeds only the next stage, so the reduced layout holds the same register-to-register path. What does not scale down
  is the fan-out of ``xchg_delta`` and ``xchg_win``, each bit of which drives every stage of its state (8 here against
  64 in the engine).
- The iteration controller was 249,357 cells at S = 8 (commit 50b1795) when the large build's decision memory was flops, so its layout
  top sets the small build's S = 2. There each decision memory bank holds 129 words in two 256x48 macros and each
  extrinsic array bank is one 4096x16 macro. The controller logic is the same apart from its lane flags. The large
  build's decision memory of 16 macros and its read select over 16 banks is laid out on its own
  (``make pnr DESIGN=rsc_dec_mem DESIGN_PARAMS="S 8 DEPTH 33"``) with the floorplan given under Macro floorplans.
- The register file's ``SLOTS`` parameter, ``NUM_SLOTS`` (4) unless set, sizes its slot registers, and
  ``rsc_regfile_pnr`` keeps one slot. The slots are identical copies that take the shared write data and the one
  commit engine's result and feed the same read-out, commit, receive and job engine selections, so one slot holds their
  register-to-register paths. The full unit adds two levels of 2-to-1 selection on those outputs and four loads on
  each write data and commit result bit. In the reduced unit the registers of slots 1 to 3 read 0 and end with
  PSLVERR, an ``RX_SLOT`` write that names one of them is refused with PSLVERR, and the job engine's selection reports
  them as not committed. The slots hold the CRC length and polynomial but no CRC matrix, which the job engine derives
  for each job, so the configuration port carries one slot and the layout top has 1,378 port bits. The synthesis step
  of ``make pnr DESIGN=rsc_regfile_pnr`` gives 33,391 cells with one slot on commit c074434, under the 40,000-cell limit.
  Commit 46c3e46 gave 32,906 cells (8,704 of them buffers from the flow's ABC script) with one slot and 44,955
  (12,418 buffers) with all four (``DESIGN_PARAMS="SLOTS 4"``), above it, because each slot adds about 4,000 cells of
  registers, selection and buffers.

The tops of the LLR store, the QPP generator, the iteration controller, the register file, the SOVA engine and its
reliability update, and the max-log-MAP engine, recursion and buffer have a ``STEPS`` parameter, and so do the SISO
sub-units and the units of the decoder halves that are laid out from their own modules. ``make pnr`` lays them out
with the ``STEPS`` that ``DESIGN_PARAMS`` gives, and the section Two steps a clock below gives their layouts at
``STEPS`` = 2.

The job engine's layout top has 5,575 port bits, which are the selected slot's configuration, the two job ports and one
port for the CRC column matrix that the decoder and the encoder share. Two tracks apart they would need a 1,270 um die,
so they are placed one track apart on Metal2 and Metal3, which needs about 640 um. The die is a 900 um square, set by
the cells, which fill about 36 % of its core after synthesis (commit 47a6879). It takes the output packer's placement
density of 0.4 and layer settings, because at a density of 0.6 its first detailed routing pass ended with 39,242
violations, most of them Metal2 shorts and spacing, against 15,390 with those settings (both on commit 46c3e46).

Max-log-MAP engine
~~~~~~~~~~~~~~~~~~

The max-log-MAP engine's layout top ``rsc_map_engine_pnr`` has the ports of the step interface that the engine uses,
but the engine is too big for one layout. It is laid out by its sub-units, each from a layout top that passes the
module's ports out and sets the engine's parameters. The cell counts below are from the flow's own synthesis step
(``make pnr DESIGN=<top> PNR_STEP=synth``), which adds the buffers of its ABC script, at ``STEPS`` = 1.

.. list-table::
   :header-rows: 1
   :widths: 24 30 20 14 12

   * - Layout top
     - Module and parameters
     - Instances in the engine
     - Cells after synthesis
     - Measured on
   * - ``rsc_map_recursion_pnr``
     - ``rsc_map_recursion``, ``BACKWARD`` = 1
     - 2 (acquisition and backward pass in turn)
     - 6,885
     - 6d30a50
   * - ``rsc_map_llr_pnr``
     - ``rsc_map_llr``
     - 1
     - 22,084
     - 214b08a
   * - ``rsc_map_buffer_pnr``
     - ``rsc_map_buffer``, ``WIDTH`` = 131 (``map_alpha_t``), ``DEPTH`` = 32 at ``STEPS`` = 1
     - 1 (alpha buffer)
     - 12,231
     - this tree

The forward pass runs the same recursion with ``BACKWARD`` = 0 (6,117 cells with ``DESIGN_PARAMS="BACKWARD 0"`` on commit 6d30a50). The
two forms have the same add-compare-select loop and differ in the selects over the trellis memory. The backward
form reads the successors of a state and looks up its edge labels by the memory, which takes the larger selects, and
in ``make synth BUILD=small`` on commit 214b08a it had 6.846 ns of setup slack before placement against 6.943 ns for
the forward form. Only the backward form is laid out.

``rsc_map_buffer`` is a flop array with one write and one read address, and the engine uses it for every store of
steps. At ``STEPS`` = 1 the four window banks are instances of 40 bits (``map_step_t``, 4,597 cells with
``DESIGN_PARAMS="WIDTH 40 STEPS 1"``) and the output buffer one of 39 bits (``map_result_t``, 4,486 cells with
``DESIGN_PARAMS="WIDTH 39 STEPS 1"``, both on commit 6d30a50), all 32 entries deep. They have the paths of the alpha buffer on fewer bits, so only the
alpha buffer is laid out. At ``STEPS`` = 2 each of these stores is split into two instances of 16 entries. The
engine's own control, its bank read select and the wires between its sub-units are in none of these layouts.

The flow's synthesis refuses an array of flops over 4,096 bits. ``rsc_map_buffer`` therefore splits an array above
that size into banks by its upper address bits, with the read select after the banks. The alpha buffer of 32 entries
of 131 bits (4,192 bits, ``STEPS`` = 1) is two banks of 16 entries, and no unit raises the flow's limit. The layout top
``rsc_map_buffer_pnr`` builds the form of 32 entries with ``DESIGN_PARAMS="STEPS 1"``, which synthesizes to 12,231
cells, and the large build's form of 16 entries with ``DESIGN_PARAMS="STEPS 2"``, which synthesizes to 5,811 cells
(flow synthesis step, this tree). Every write data bit of a buffer goes from its port through a write enable select to its
flops, so the buffer is repaired for hold to a 0.1 ns margin with a buffer limit of 100 %, as the other units with flop
inputs. The LLR stage's first detailed routing pass at a placement density of 0.6 ended with 21,883 violations on commit b97b4d6, most of
them Metal2 spacing and shorts, so it gets the output packer's density and layer settings.

Decoder halves
~~~~~~~~~~~~~~

The units that run the inner and outer halves of an iteration have flat ports of their own, with packed structures and
enumerations but no interfaces, so each is laid out from its module and needs no layout top in ``syn/units/``. Their
lines give them the build's ``S`` and ``STEPS``. The output gearbox's ``DEC_DEPTH`` defaults to the large build's
decision memory depth of 33 words, so the small build's line sets it to 129. The only memory that the flow's synthesis
finds in these units is the outer gearbox FIFO of 256 bits at ``STEPS`` = 2, well under its limit of 4,096 bits.

The cells and cell area below are from the flow's synthesis step on this tree, with the buffers of its ABC script, for
example ``make pnr DESIGN=rsc_inner_sched DESIGN_PARAMS="S 8 STEPS 2" PNR_STEP=synth``. None of these units has been
laid out yet.

.. list-table::
   :header-rows: 1
   :widths: 20 14 16 16 11 12 11

   * - Layout top
     - Instances in the decoder
     - ``DESIGN_PARAMS``, large build
     - ``DESIGN_PARAMS``, small build
     - Cells, large build
     - Cell area, large build (um^2)
     - Cells, small build
   * - ``rsc_inner_sched``
     - 1
     - ``S 8 STEPS 2``
     - ``S 2``
     - 27,575
     - 336,207
     - 2,740
   * - ``rsc_inner_pass``
     - 1
     - ``S 8 STEPS 2``
     - ``S 2``
     - 12,150
     - 159,379
     - 1,607
   * - ``rsc_outer_reader``
     - 1
     - ``S 8 STEPS 2``
     - ``S 2``
     - 2,652
     - 37,184
     - 983
   * - ``rsc_outer_gearbox``
     - one per lane
     - ``STEPS 2``
     - none
     - 4,274
     - 64,018
     - 1,527
   * - ``rsc_out_gearbox``
     - one per lane
     - ``STEPS 2``
     - ``DEC_DEPTH 129``
     - 1,144
     - 17,470
     - 820

The inner schedule holds the prior crossbar ``rsc_prior_xbar`` of each step, two in the large build, so the crossbar
has no line of its own. It has no clock and no register, and on its own at S = 8 it synthesizes to 1,081 cells. The
inner schedule and the correction pass also hold a QPP generator each.

The floorplan step of each line of the large build (``PNR_STEP=floorplan``, before placement and without wires) meets
setup at the slow corner. The worst path of the inner schedule, the correction pass and the outer reader runs from an
input port to an output port without a register, so it spends both 4.0 ns port budgets. It goes from ``der`` to
``o2i_req`` in the inner schedule (2.44 ns of slack) and the correction pass (3.07 ns), and from ``w`` to ``i2o_req``
in the outer reader (3.81 ns). In the decoder these inputs come from a register of the job engine, and the requests go
through the port joins of ``rsc_decoder`` to the extrinsic array macros. The outer gearbox has 6.53 ns of slack and the
output gearbox 9.02 ns.

The own logic of ``rsc_decoder`` and of each engine is in no layout. In the decoder it is mostly the selects of the
steps and results of each lane and the joins of the extrinsic array ports. The table gives its cells from a Yosys
mapping with the typical corner cells and ABC's default script, with the units below it as black boxes. The flow's
synthesis step gives about 1.5 times the cells of that mapping (12,150 against 8,108 for the correction pass of the
large build), so every part is well under 40,000 cells. A whole engine is not, because the same mapping gives 61,752
cells for the max-log-MAP engine at ``STEPS`` = 1, and a SISO engine is about 326,000.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Own logic
     - Cells at ``STEPS`` = 1
     - Cells at ``STEPS`` = 2
   * - ``rsc_siso_engine``, without its four sub-units
     - 2,679
     - 4,819
   * - ``rsc_map_engine``, without its recursions, LLR stages and buffers
     - 1,194
     - 1,933
   * - ``rsc_decoder``, small build (S = 2) and large build (S = 8)
     - 1,028
     - 4,592

The decoder's own logic is nearly all selects, with 5 flops in the large build, so a layout of it alone would hold
little more than paths from port to port.

Two steps a clock
~~~~~~~~~~~~~~~~~

The large build takes two steps a clock, so a unit whose RTL took the ``STEPS`` parameter is laid out with
``DESIGN_PARAMS`` setting it to 2, for example ``make pnr DESIGN=rsc_htu DESIGN_PARAMS="STEPS 2"``, and the LLR store
and the QPP generator keep the large build's S = 8. The iteration controller keeps the reduced S = 2 of its layout top,
where its extrinsic banks become four dual-port macros each (see Macro floorplans). These are the lines of
``syn/pnr_large.list``, and each run at ``STEPS`` = 2 has a work folder apart from the run of the same top at one step
a clock, such as ``build/pnr/rsc_htu-STEPS2`` beside ``build/pnr/rsc_htu-STEPS1`` of the small build.

The LLR stage ``rsc_map_llr`` has no ``STEPS`` parameter, and the engine takes one instance per step, so its layout
above holds at two steps a clock. The alpha buffer keeps its 131 bits at ``STEPS`` = 2, where each of its two
instances is 16 entries deep in place of 32, and ``syn/pnr_large.list`` lays out that form.

The cell counts below are from the flow's synthesis step. Those at ``STEPS`` = 1 are from the passing layouts in Layout
results, which are from the tree before the parameter and name their commits there, and those at ``STEPS`` = 2 were
measured on commit 928ee7d unless the table gives another.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Layout top
     - Cells at ``STEPS`` = 1
     - Cells at ``STEPS`` = 2
     - Layout at ``STEPS`` = 2
   * - ``rsc_metric_manager``
     - 7,601
     - 73,360 (this tree)
     - not laid out, see below
   * - ``rsc_rtu_pnr``
     - 14,714
     - 38,459
     - passes on this tree, see Layout results
   * - ``rsc_htu``
     - 12,544
     - 22,393
     - passes, see Layout results
   * - ``rsc_map_recursion_pnr``
     - 7,395
     - 33,686 (commit 4550e98)
     - not laid out since its metric inputs were removed, see below
   * - ``rsc_output_calc``
     - 1,935
     - 5,040
     - passes, see Layout results
   * - ``rsc_llr_store_pnr``, S = 8
     - 2,391
     - 4,888
     - passes, see Layout results
   * - ``rsc_qpp_gen_pnr``, S = 8
     - 1,582
     - 6,709
     - passes, see Layout results
   * - ``rsc_iter_ctrl_pnr``, S = 2
     - 3,554
     - 5,391
     - passes on this tree, see Layout results

The metric manager at ``STEPS`` = 2 is about ten times its size at one step. It holds the radix-4 loop and, beside it,
the first step of each clock, and both select source metrics and edge labels over the run-time trellis for all 16
states. On commit 928ee7d its inputs fed that logic straight from the ports, and the floorplan step of
``make pnr DESIGN=rsc_metric_manager DESIGN_PARAMS="STEPS 2"`` missed setup at the slow corner by 3.994 ns on 365
endpoints, from the ``nu`` port with its 4.0 ns input delay and unbuffered fanout of 353. The unit now registers its
configuration and step input at its own boundary, where the SISO engine registered them one clock earlier, so the
engine's timing at its ports is the same. OpenROAD's ``report_checks`` on the flow's synthesized netlist of this tree
(``1_2_yosys.v``, slow corner, the flow's SDC, no buffering) gives 10.437 ns of slack from the input ports and
0.704 ns to the output ports, and -5.780 ns between registers, most of it in the unbuffered fanout of the ``nu``
register, which placement buffers. The layout of its 73,360 cells passes on commit 4550e98, whose inputs give the
same stamp as this tree's (see Layout results), with 0.765 ns of setup slack at the slow corner and 0.160 ns of hold
slack at the fast corner. Its detailed routing took 4 h 14 min on 4 cores.

The reliability update at ``STEPS`` = 2 has a sparser core than at one step a clock. At 25 % utilization and a
placement density of 0.4 (commit 928ee7d) its first three detailed routing passes ended with 30,545, 17,841 and 16,586
violations, 15,923 of the last in Metal2 spacing and shorts. At 20 % utilization, a density of 0.45 and two sites of
padding beside each cell in global placement and one in detailed placement (``CELL_PAD_GLOBAL_rsc_rtu_pnr_steps2`` and
``CELL_PAD_DETAIL_rsc_rtu_pnr_steps2``), the first pass ended with 25,821 and the second with 10,868, and detailed
routing converged to none.

The iteration controller at ``STEPS`` = 2 has 16 dual-port extrinsic macros on a 2,600 um die, and its ``i2o_addr``
ports feed both the macro address pins across the die and the write merge logic in front of the banks. Hold repair put
delay cells on the shared part of those paths, up to 16 on one path, and setup at the slow corner fell from 0.245 ns
after global routing to -0.563 ns after detailed routing. Its timing repair now keeps 1.5 ns of setup slack
(``SETUP_SLACK_MARGIN_rsc_iter_ctrl_pnr_steps2``), so that hold cells go where they leave it, and the layout passes.

The max-log-MAP recursion at ``STEPS`` = 2 had a path without a register from the ``nu`` port through the selects of
the radix-4 step to the ``read_metric`` port, which missed setup by 2.941 ns at the slow corner in the floorplan step
on commit 928ee7d. The recursion now registers its configuration at its own boundary, as the engine did before it,
and no path from ``nu`` reaches a port. The backward pass then still took the acquisition's metrics through input
ports, and the paths from those ports through the first step, the radix-4 step and the minimum after the first step
into the ``metric`` register and to the ``read_metric`` ports failed. After global routing 134 endpoints missed
setup at the slow corner, 34 ``read_metric`` ports (worst -0.850 ns) and 100 bits of the ``metric`` register (worst
-0.725 ns). The layout of the recursion as on commit 4550e98
missed setup by 0.85 ns at the slow corner after global routing (``make pnr DESIGN=rsc_map_recursion_pnr
DESIGN_PARAMS="STEPS 2"``) and was stopped in its first detailed routing pass. A register on that path would cost a
clock per window, because the acquisition writes its last metrics in the clock before the backward pass starts from
them. The engine therefore runs two recursions of the backward form that swap roles every window period, and the one
that acquired in the last period runs the backward pass from its own stored metrics (Decoding algorithm, section
Timing of the max-log-MAP engine). The recursion has no metric input ports now, so every path from its ports ends at
a register of the first stage. Its layout on this tree (34,986 cells, with repair keeping 1 ns of setup slack,
``SETUP_SLACK_MARGIN_rsc_map_recursion_pnr_steps2``) met setup with 0.50 ns after global routing, on a path between
two bits of the ``metric`` register, and was stopped in its third detailed routing iteration with 341 violations
left, to leave the machine to the CI run.

The output calculation's 5,040 cells need 195 % of the core of its 240 um die at ``STEPS`` = 2, so that run gets a
480 um die (``DIE_SIDE_rsc_output_calc_steps2``). The QPP generator also gets a 480 um die at two steps a clock,
because its 6,709 cells, four times its count at one step, filled 66 % of the core of a 380 um die in global placement,
close to the 77 % at which its detailed routing stalled at one step.

Layout results
~~~~~~~~~~~~~~

``python3 scripts/pnr_table.py --list syn/pnr_large.list --out <OUT>`` reads the reports of each layout of the list
from its work folder under ``<OUT>/pnr`` and prints this table, and ``--out`` can be repeated for runs made in several
folders. Without ``--list`` it reads every work folder and takes the parameters from the folder's name. A layout's
parameters follow its top in the unit column, and the last column gives the command that lays it out. Cells are
counted after synthesis, the cell area and utilization after routing, with the buffers that the flow adds and, for a
unit with macros, the macros. The slack is the worst of each corner after routing, with parasitics extracted from the
routed wires. A layout without a work folder, with a stamp that is missing or differs from the tree (see Layout), with
incomplete reports, or with a negative slack, an unrouted net or a router DRC violation still gets a row, with FAIL and
the reason in its result column, and the script then exits with an error. The reports of a layout of other inputs are
not read, and a layout started before ``make pnr`` wrote stamps has none, so it fails until it is laid out again.

.. list-table::
   :header-rows: 1
   :widths: 10 5 4 7 5 6 5 5 5 5 8 4 8 11 7

   * - Unit
     - Cells
     - Macros
     - Cell area (um^2)
     - Die (mm^2)
     - Utilization
     - Setup slow (ns)
     - Hold slow (ns)
     - Setup fast (ns)
     - Hold fast (ns)
     - Routed nets
     - Router DRC
     - Result
     - Measured by
     - Measured on
   * - rsc_ingress_pnr
     - 111
     - 0
     - 3,721
     - 0.040
     - 15 %
     - 6.408
     - 0.326
     - 6.989
     - 0.206
     - 239 of 239
     - 0
     - pass
     - ``make pnr DESIGN=rsc_ingress_pnr``
     - this tree
   * - rsc_frame_sync_pnr
     - 28,901
     - 0
     - 458,011
     - 1.425
     - 35 %
     - 3.686
     - 0.571
     - 7.205
     - 0.095
     - 30,503 of 30,503
     - 0
     - pass
     - ``make pnr DESIGN=rsc_frame_sync_pnr``
     - this tree
   * - rsc_llr_store_pnr
     - 2,391
     - 32
     - 1,663,050
     - 2.434
     - 72 %
     - 2.017
     - 0.746
     - 8.472
     - 0.132
     - 5,716 of 5,716
     - 0
     - pass
     - ``make pnr DESIGN=rsc_llr_store_pnr``
     - 46c3e46
   * - rsc_qpp_gen_pnr
     - 1,582
     - 0
     - 21,796
     - 0.078
     - 39 %
     - 5.503
     - 0.114
     - 9.040
     - 0.083
     - 1,955 of 1,955
     - 0
     - pass
     - ``make pnr DESIGN=rsc_qpp_gen_pnr``
     - c81bf11
   * - rsc_iter_ctrl_pnr
     - 3,554
     - 12
     - 1,726,170
     - 2.890
     - 63 %
     - 3.981
     - 0.387
     - 8.607
     - 0.083
     - 9,800 of 9,800
     - 0
     - pass
     - ``make pnr DESIGN=rsc_iter_ctrl_pnr``
     - 9c8ec76
   * - rsc_metric_manager
     - 7,601
     - 0
     - 98,174
     - 0.306
     - 37 %
     - 1.450
     - 0.379
     - 6.072
     - 0.131
     - 7,995 of 7,995
     - 0
     - pass
     - ``make pnr DESIGN=rsc_metric_manager``
     - 15fddd0
   * - rsc_htu
     - 12,544
     - 0
     - 236,520
     - 0.589
     - 45 %
     - 2.781
     - 0.361
     - 5.569
     - 0.053
     - 16,368 of 16,368
     - 0
     - pass
     - ``make pnr DESIGN=rsc_htu``
     - 4096e81
   * - rsc_output_calc
     - 1,935
     - 0
     - 29,985
     - 0.058
     - 76 %
     - 6.213
     - 0.392
     - 9.378
     - 0.173
     - 2,672 of 2,672
     - 0
     - pass
     - ``make pnr DESIGN=rsc_output_calc``
     - 58a6070
   * - rsc_rtu_pnr
     - 14,714
     - 0
     - 194,781
     - 0.778
     - 28 %
     - 4.308
     - 0.523
     - 8.617
     - 0.150
     - 15,830 of 15,830
     - 0
     - pass
     - ``make pnr DESIGN=rsc_rtu_pnr``
     - c7a9d16
   * - rsc_out_packer_pnr
     - 14,531
     - 0
     - 243,066
     - 0.640
     - 42 %
     - 0.866
     - 0.401
     - 4.826
     - 0.061
     - 21,465 of 21,465
     - 0
     - pass
     - ``make pnr DESIGN=rsc_out_packer_pnr``
     - 0bbcac5
   * - rsc_encoder_pnr
     - 14,369
     - 2
     - 481,688
     - 0.884
     - 60 %
     - 1.291
     - 0.317
     - 6.614
     - 0.010
     - 25,531 of 25,531
     - 0
     - pass
     - ``make pnr DESIGN=rsc_encoder_pnr``
     - f426f43
   * - rsc_job_engine_pnr
     - 16,616
     - 0
     - 468,738
     - 0.810
     - 64 %
     - 3.825
     - 0.309
     - 5.962
     - 0.062
     - 32,308 of 32,308
     - 0
     - pass
     - ``make pnr DESIGN=rsc_job_engine_pnr``
     - c074434
   * - rsc_metric_manager (STEPS 2)
     - 73,360
     - 0
     - 544,180
     - 2.524
     - 23 %
     - 0.765
     - 0.725
     - 8.322
     - 0.160
     - 43,356 of 43,356
     - 0
     - pass
     - ``make pnr DESIGN=rsc_metric_manager DESIGN_PARAMS="STEPS 2"``
     - 4550e98
   * - rsc_regfile_pnr (STEPS 2)
     - 33,288
     - 0
     - 638,852
     - 1.581
     - 43 %
     - 2.844
     - 0.549
     - 6.341
     - 0.091
     - 40,754 of 40,754
     - 0
     - pass
     - ``make pnr DESIGN=rsc_regfile_pnr DESIGN_PARAMS="STEPS 2"``
     - 4550e98
   * - rsc_regfile_pnr
     - 33,391
     - 0
     - 640,177
     - 1.585
     - 43 %
     - 3.274
     - 0.510
     - 6.702
     - 0.080
     - 40,797 of 40,797
     - 0
     - pass
     - ``make pnr DESIGN=rsc_regfile_pnr``
     - c074434
   * - rsc_axi_mgr_pnr
     - 2,374
     - 0
     - 61,446
     - 0.153
     - 50 %
     - 5.829
     - 0.163
     - 6.767
     - 0.097
     - 4,690 of 4,690
     - 0
     - pass
     - ``make pnr DESIGN=rsc_axi_mgr_pnr``
     - this tree
   * - rsc_dec_mem
     - 5,968
     - 16
     - 1,041,310
     - 4.000
     - 27 %
     - 4.473
     - 0.471
     - 8.684
     - 0.093
     - 17,890 of 17,890
     - 0
     - pass
     - ``make pnr DESIGN=rsc_dec_mem DESIGN_PARAMS="S 8 DEPTH 33"``
     - f426f43
   * - rsc_map_recursion_pnr
     - 7,395
     - 0
     - 88,690
     - 0.291
     - 36 %
     - 1.343
     - 0.319
     - 6.458
     - 0.202
     - 7,811 of 7,811
     - 0
     - pass
     - ``make pnr DESIGN=rsc_map_recursion_pnr``
     - b97b4d6
   * - rsc_map_llr_pnr
     - 22,084
     - 0
     - 289,023
     - 0.841
     - 38 %
     - 5.257
     - 0.624
     - 9.001
     - 0.124
     - 23,483 of 23,483
     - 0
     - pass
     - ``make pnr DESIGN=rsc_map_llr_pnr``
     - c074434
   * - rsc_map_buffer_pnr
     - 12,226
     - 0
     - 470,499
     - 1.133
     - 45 %
     - 2.362
     - 0.498
     - 5.398
     - 0.204
     - 21,970 of 21,970
     - 0
     - pass
     - ``make pnr DESIGN=rsc_map_buffer_pnr``
     - c074434
   * - rsc_output_calc, ``STEPS`` = 2
     - 5,040
     - 0
     - 75,720
     - 0.230
     - 40 %
     - 4.028
     - 0.512
     - 8.475
     - 0.163
     - 6,536 of 6,536
     - 0
     - pass
     - ``make pnr DESIGN=rsc_output_calc DESIGN_PARAMS="STEPS 2"``
     - 928ee7d
   * - rsc_htu, ``STEPS`` = 2
     - 22,393
     - 0
     - 307,759
     - 0.896
     - 38 %
     - 0.670
     - 0.393
     - 4.735
     - 0.074
     - 24,386 of 24,386
     - 0
     - pass
     - ``make pnr DESIGN=rsc_htu DESIGN_PARAMS="STEPS 2"``
     - 928ee7d
   * - rsc_llr_store_pnr, S = 8, ``STEPS`` = 2
     - 4,888
     - 16
     - 2,640,050
     - 3.610
     - 76 %
     - 1.950
     - 0.477
     - 8.272
     - 0.048
     - 10,403 of 10,403
     - 0
     - pass
     - ``make pnr DESIGN=rsc_llr_store_pnr DESIGN_PARAMS="S 8 STEPS 2"``
     - 928ee7d
   * - rsc_qpp_gen_pnr, S = 8, ``STEPS`` = 2
     - 6,709
     - 0
     - 77,631
     - 0.230
     - 41 %
     - 2.700
     - 0.336
     - 7.992
     - 0.084
     - 7,072 of 7,072
     - 0
     - pass
     - ``make pnr DESIGN=rsc_qpp_gen_pnr DESIGN_PARAMS="S 8 STEPS 2"``
     - 928ee7d
   * - rsc_rtu_pnr, ``STEPS`` = 2
     - 38,459
     - 0
     - 370,236
     - 2.306
     - 17 %
     - 0.266
     - 0.768
     - 6.956
     - 0.157
     - 33,320 of 33,320
     - 0
     - pass
     - ``make pnr DESIGN=rsc_rtu_pnr DESIGN_PARAMS="STEPS 2"``
     - this tree
   * - rsc_iter_ctrl_pnr, S = 2, ``STEPS`` = 2
     - 5,391
     - 24
     - 3,269,590
     - 6.760
     - 50 %
     - 0.642
     - 0.427
     - 7.159
     - 0.034
     - 17,419 of 17,419
     - 0
     - pass
     - ``make pnr DESIGN=rsc_iter_ctrl_pnr DESIGN_PARAMS="STEPS 2"``
     - this tree

The table is from ``python3 scripts/pnr_table.py`` on the finished runs, apart from the last column, which names the
commit that each run was made on. The metric manager's figures come from a detailed routing run from its global
route with the flow's ``do-5_2_route`` and ``do-finish`` steps, and its floorplan has the core 17.5 um inside the die
rather than 20 um. The iteration controller passes with the floorplan described above. On a 1,620 um die with three
macro columns it fails in hold repair and in global routing. The output packer and the LLR store register their memory
read data and parity results before they leave the unit. The register file passes with one of its four slots. The reliability update passes with a core at 25 % utilization, a placement
density of 0.4 and the output packer's layer settings, because each bit of ``xchg_delta`` and ``xchg_win`` drives every
stage of its state and crowds Metal2 around those nets. At the defaults its detailed routing still had 7,215
violations after the second pass (commit df8ddae).

The max-log-MAP recursion passes at the defaults. Its detailed routing started from 8,356 violations,
most of them Metal2 spacing and shorts, and ended with none after six passes (commit b97b4d6). Its worst setup path at the slow corner
runs from the ``nu`` port, with its 4.0 ns input budget, through the select of the source states into a metric
register. In the engine ``nu`` comes from a register. This is the recursion at ``STEPS`` = 1 before the parameter, and
the recursion now registers ``nu`` at its own boundary.

The encoder's outer code starts a clock after the job, from a registered start and CRC length, and its inner code
takes registered copies of ``N``, ``delta0`` and ``dd``. No path from a port of ``rsc_encoder_pnr`` then runs through
the CRC column sum or the permutation adds. The reader still starts on the job start, so the first data read keeps its
cycle. On commit f426f43 its worst setup path, with 1.291 ns, runs from the reader's buffer pointer through the word select and the CRC
column sum to the CRC register, and its worst hold slack, 0.010 ns at the fast corner, is at a data pin of an
interleaver macro.

The decision memory is laid out from ``rsc_dec_mem`` itself with ``DESIGN_PARAMS="S 8 DEPTH 33"``. Its global
routing removed the overflow in 9 of its 30 extra iterations, and its detailed routing went from 15,063 violations
after the first pass to none after the eighth (commit f426f43).

The rows that name ``STEPS`` = 2 are the layouts at two steps a clock, each from a worktree of its own. On commit 928ee7d the hard decision
traceback passes at the defaults, and its detailed routing went from 36,784 violations after the first pass to none
after the fifteenth. The output calculation passes on a 480 um die. The LLR store passes with the grid of 16
dual-port macros, and its detailed routing went from 9,313 violations after the first pass to none after the eighth. The section Two steps a clock gives the units that
have no such row, and the known issues give the reasons.

Eighteen layouts pass at one step a clock. They are the ingress, the frame synchronizer, the LLR store, the QPP
generator, the iteration controller, the metric manager, the hard decision traceback, the output calculation, the
reliability update, the output packer, the encoder, the job engine, the register file (one of its four slots), the AXI
manager, the large build's decision memory, and the max-log-MAP recursion in its backward form, LLR stage and alpha
buffer. Their worst setup slack is 0.866 ns (output packer, slow corner, commit 0bbcac5) and their worst hold slack 0.010 ns
(encoder, fast corner, commit f426f43). A layout is not repeated when a unit's RTL changes only in comments or by a
change that eqy proves equivalent. The RTL of the job engine and the AXI manager is that of their layouts on commit
c074434, and the register file's differs only in the constant that ``ID.VERSION`` reads.

Gate level
----------

``make gate-sim`` compiles the netlist of ``make synth BUILD=small`` once in Verilator and runs on it each top-level
test named in ``GATE_TESTS``, by default ``top_desc_err`` and ``top_decode_single``, with that test's plusargs from
``dv/tests/top.list`` and the seed of ``SEED``. ``syn/gate.tcl`` replaces every standard cell by its function from the
Liberty view and keeps the units as modules. Verilator cannot read the sequential UDPs of the IHP cell models, and a
``make gate-sim`` that kept a module per cell was still in Verilator's module inlining step after 39 minutes on the
netlist's 258,824 cell instances (the SISO engine's counted once) on commit 8ee7cdf. Only cells without a load are removed, which are
the inverted flop states (IQN) of the Liberty view. The SRAM macros use the simulation models of RTL simulation in
``dv/models/``.

The testbench is the one of ``make test``, built with ``RSC_GATE_LEVEL`` from ``dv/gate/rsc_gate_tb.f`` and with the
same X handling (every register and memory starts from a random value). It leaves out the bound checkers of
``dv/chk.f`` and the extrinsic monitor, because they bind into the RTL hierarchy, and a decode has no extrinsic trace
check. The tests still check their completions, error log and counters against the expected values and each encoded
frame against the testbench's reference encoder. ``top_decode_single`` checks the status, iteration count, corrected
bit count and data of its decode against the reference model, whose vectors the testbench writes into the test's
folder under ``build/gate/sim/``. A test that reads the RTL hierarchy, such as the parity tests, fails at gate level.
Every test is run and reported, and the target fails when any of them fails.

A test is stopped after ``GATE_TEST_SECONDS`` (3600 s unless you set it). The compile is held to 8 GB of virtual
memory per process (``GATE_SIM_MEMORY_KB``) and three compiler jobs (``GATE_SIM_JOBS``). The figures below were
measured by ``make gate-sim`` of this tree on the netlist of ``make synth BUILD=small``, on a loaded 8-core machine. The time of ``syn/gate.tcl`` was not
recorded in that run.
Both tests pass, each in the same cycle count as in RTL simulation. The large build's netlist was not simulated,
because its split synthesis leaves three netlists and its compile is expected to need more than the 8 GB limit (see
Known issues).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Time
     - Peak memory
     - Cycles
   * - Verilator compile
     - 54 min 6 s, of which about 30 min held stopped while CI compiled
     - 6.6 GB
     -
   * - ``top_desc_err``
     - 36 s
     -
     - 4,518
   * - ``top_decode_single``
     - 113 s
     -
     - 18,065

``make gate-reset`` starts the same netlist from X in Icarus with the IHP cell and SRAM models and fails when any output
port of ``rsc_top`` is X or Z in the 32 clocks after reset. Every port of ``rsc_top`` is known. Both targets take the
netlist from ``GATE_NETLIST``, by default ``$(OUT)/synth/small/rsc_top.v``, and ``make gate`` runs both.

CI time
-------

``bash .ci/run`` runs ``make ci``, which starts lint, test on both builds with coverage, elab, formal and mutants side
by side, and then coverage. The target is half an hour. The large build's tests are the longest chain, so they run
with one slot per core and the small build's with half as many. Lint, elab, formal and the mutants run at a lower
priority (``nice`` 10) and take the cores that the tests leave idle. A testbench compile, a formal task and a mutant
are each stopped after an hour.

The run of commit be87125 passed in 59 min 26 s (3,566 s), with a layout of 4 threads on the machine for its first
16 minutes. Its steps ended after 1,991 s (small build's tests), 3,283 s (lint), 3,333 s (elab), 3,382 s (large
build's tests), 3,473 s (mutants) and 3,566 s (formal), and its CPU time was not measured.

The run of commit e107d4e, with no other build on the 8-core machine, passed in 69 min 51 s and used 486 minutes of
user and 21 minutes of system CPU time. The table gives the time at which each step ended.

========================  ===========  ==================================================================
Step                      Ended (s)    Result
========================  ===========  ==================================================================
test, small build         2,107        188 passed, 1 known failure
lint                      3,601        pass
elab                      3,709        pass
test, large build         3,740        301 passed, 2 known failures
coverage                  3,767        pass, every cover point hit
mutants                   3,933        38 killed, 1 proved equivalent, 2 waived
formal                    4,179        671 of 671 proved in 36 tasks
========================  ===========  ==================================================================

The tests' own run times add up to 20,016 s on the large build, 16,150 s of them in top-level tests, and 5,745 s on
the small build. The table gives each testbench's coverage compile in that run, Verilator and C++, and its largest
generated C++ file. Verilator runs mostly on one core, so its part of the large build's top-level and datapath
compiles sets the start of most of that build's tests.

=================  ============================  ============================  ==================
Testbench          Large build (s)               Small build (s)               Largest file (MB)
=================  ============================  ============================  ==================
top level          1,638 (Verilator 707)         907 (Verilator 192)           2.70 large, 2.09 small
datapath           1,294 (Verilator 684)         491 (Verilator 127)           2.37 large, 1.30 small
SISO engine        400 (Verilator 72)            162 (Verilator 37)            1.56 large, 0.72 small
max-log-MAP        294 (Verilator 42)            156 (Verilator 21)            1.10 large, 0.83 small
register file      273 (Verilator 13)            279 (Verilator 17)            1.88
RAM wrapper        248 (Verilator 50)            79 (Verilator 9)              2.49 large, 0.52 small
control path       167 (Verilator 15)            123 (Verilator 13)            0.81
receive path       130 (Verilator 9)             101 (Verilator 5)             0.39 large, 0.25 small
=================  ============================  ============================  ==================

Adding files and tests
----------------------

Every RTL file is listed in ``rtl/rsc_large.f`` and ``rtl/rsc_small.f``, the package and interfaces first and every
module after the modules it instantiates. Bound checker modules (``*_chk.sv``) are listed in ``dv/chk.f`` instead.
``make lint`` fails when a file under ``rtl/`` is missing from these lists.

You register a test with one line in ``dv/tests/<unit>.list``::

   <test_name> <tb_top> <tb_filelist> <builds> <max_seconds> <gen_cmd> [plusargs...]

The runner compiles ``rtl/rsc_<build>.f``, the SRAM models, the checkers and the testbench list with the build's
``-GS`` and ``-GSTEPS`` (8 and 2 on the large build, 2 and 1 on the small) and ``--x-assign unique --x-initial
unique``, then runs the binary with ``+seed=``, ``+out=``, ``+verilator+rand+reset+2`` and ``+verilator+seed+`` set
from ``SEED``, so every test starts from a random initial state. A ``-G`` token among a line's plusargs sets a
testbench parameter at compile time instead. The runner drops one that the build already sets, such as ``-GSTEPS=2``
on the large build, so that the test shares the build's own model. Every generated C++ file is built at ``-O1``. The runner
fails the compile of a testbench, before GCC starts, when Verilator has written a C++ file over 8 MB (8,000,000
bytes), and it stops a compile after an hour. The runner
starts the compiles first, the top-level testbench's leading, and then the tests with the longest time limits, and it
reuses unchanged objects through ccache when it is installed.

Verilator inlines a module task at every call, so a testbench whose main initial block calls every test builds them all
into one C++ function, which GCC compiles in minutes even at ``-O0``. It keeps a class method as a function of its own.
The top-level and register file testbenches therefore call each test from its own method of a class ``test_runner``
(``dv/tb/rsc_tb_tests.svh`` and ``dv/regfile/tb_regfile.sv``). The steps that the tests take many times are class
methods behind module tasks of the same name, so the tests call them as before. They are the APB transfer of
``rsc_tb_apb_master``, the register accesses, the table, slot, ring and receive path setup, ``post``, ``reap``, the
waits for a fetch or a completion and the error log reads of ``dv/tb/rsc_tb_fw.svh`` (class ``firmware``), and the APB
accesses and commit checks of the register file testbench. A function called inside a loop is inlined into every
unrolled pass of the loop, so the control path testbench derives its expected CRC matrix once before its column loop.

To add a top-level test, you write its task in a test file, add a method that calls it to ``test_runner`` and an arm of
``run_test`` that calls the method, and register the test in ``dv/tests/top.list``. A new test file needs one
``include`` line in ``dv/tb/rsc_tb_tests.svh``. A test that ``run_test`` calls directly still works, but it is inlined
into the main initial block, and the size check fails once enough of them are. A new step that many tests call goes into
``firmware`` in the same way, with a module task of the same name that calls the method. Note that a test which writes a
variable with a blocking assignment while a monitor writes it with a nonblocking one is rejected by Verilator
(``BLKANDNBLK``) once it runs from a class method, so such a test clears the variable with a nonblocking assignment.

A test passes only when it exits with 0, prints a line starting with ``PASS``, and prints no line containing ``FAIL``,
``%Error`` or ``%Fatal``. A test named in ``dv/tests/known_failures.list`` that runs is reported as XFAIL or XPASS and
does not fail the run. When it does not build, times out, crashes or cannot make its vectors, it fails the run like any
other test.

Mutants are one-line faults kept in ``dv/mutants/mutants.tsv``. ``dv/mutants/draw_mutants.py`` adds rows to the table
(``--dry-run`` shows them first), and each row is run against the test it names, drawn as the one that
``dv/mutants/unit_tests.tsv`` names for its unit. A row is enabled once that test passes. A mutant is killed only by a
check of its test or by the testbench's cycle watchdog. A build error, a time-out, a crash or a testbench that cannot
open or make its vectors is reported as an error and fails ``make mutants``. The table holds 41 faults, 24 of them
drawn in control logic and 17 in other logic by the rule of ``dv/mutants/draw_mutants.py``.

Reference model curves
----------------------

The fixed-point loss at K = 2,048 and rate 1/2 is taken from two runs at fixed points with up to 10,000,000 bits each,
one per algorithm::

   make model MODEL_ARGS="--points 1.95,2.00,2.05 --max-bits 1e7 --workers 3"
   make model MODEL_ARGS="--algorithm map --points 1.90,1.95,2.00 --max-bits 1e7 --workers 3"

Both were run on commit 048d8aa. The first (SOVA with the Hagenauer rule) writes ``curves.txt`` and crosses a BER of 1e-4 between 2.00 and 2.05 dB,
with 7 to 16 frame errors per point. The second writes ``curves_map.txt`` and crosses it between 1.95 and 2.00 dB,
with 3 to 6 frame errors per point, so its crossings rest on few frames. A point stops once it holds 1,000,000 bits and
100 errors in both arithmetics, and ``--workers`` sets how many frames a round decodes, so the bit count of a point
depends on it. The slip recovery trials of ``make test BUILD=small TEST=sync_slip SEED=11`` run at Eb/N0 = 2.02 dB, the
fixed-point crossing of a run of the first command with ``--workers 2`` and no fixed points on commit 5c11199.

The curves of the general inner code (1 + D^2)/(1 + D + D^2) at K = 2,048 and rate 1/2 come from commit ab57aae, whose
decoder model is the same. The first run is::

   make model MODEL_ARGS="--inner rec_4_n --whole-frame --points 12.5,13,13.25,13.5,14 --max-bits 1.2e6"

The second run uses ``--points 14.5 --max-bits 1.1e6 --include`` with the first run's ``curves.txt``. The points near a
BER of 1e-4 hold 0 to 4 frame errors in 576 to 672 frames, so the crossing at 14.17 dB and the losses derived from it
rest on few errors (see Known issues).
