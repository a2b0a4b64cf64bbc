Synthesis and timing
====================

Flow
----

``make synth`` synthesizes the full-size design for ASAP7 and times it at the
slow corner. Yosys reads the files of ``rtl/shm.f`` with ``read_slang`` and
the ``SYNTHESIS`` define, with no size define, so the sketch and blacklist
have their full sizes. The macro models in ``rtl/models`` are not read.
Instead the Liberty views of ``fakeram7_2048x39``, ``fakeram7_256x256`` and
``fakeregfile_128x64`` are loaded as black-box cells, so the netlist
instantiates the macros and the timing run sees their arcs.

The script ``syn/synth.tcl`` follows the synthesis steps of the
OpenROAD flow scripts:

1. Generic synthesis with flattening, with the Kogge-Stone adder map of the
   flow. Memories are mapped to flops because the RAM wrappers already
   instantiate the macros for every array above 4,096 bits.
2. Flop mapping with ``dfflibmap`` onto the sequential library.
3. Logic mapping with ``abc`` and the flow's speed script, at the clock
   period read from ``syn/shm.sdc``.
4. Tie cells, buffers on feed-through nets, and ``check -assert -mapped``.

The libraries are the RVT SS NLDM files of the platform (AO, INVBUF, OA,
SEQ and SIMPLE), which are unpacked into ``build/synth/lib``. The
platform's dont-use list applies (``*x1p*``, ``*xp*``, ``SDF*`` and
``ICG*``).

OpenSTA then reads the netlist, the same Liberty files and ``syn/shm.sdc``
through ``syn/sta.tcl``. The target fails when any of the following holds:

- ``check_setup`` reports a missing clock, a loop or a multiply clocked
  register.
- An endpoint is unconstrained, other than a flop whose only input is
  ``i_rst_n``.
- The setup slack is negative, or no path is timed.

Every output is written to ``build/synth``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``shm_top.v``
     - mapped netlist
   * - ``stat.txt``, ``check.txt``, ``yosys.log``
     - cell statistics with area, structural check, synthesis log
   * - ``summary.txt``
     - clock, cell count, area, macro count, WNS, TNS and the ten worst
       endpoints
   * - ``paths.txt``
     - full reports of the ten worst setup paths
   * - ``failing.txt``
     - every endpoint with negative setup slack, with its startpoint
   * - ``hold.txt``
     - the five worst hold paths, for information only
   * - ``sta.log``
     - timing log with the pass or fail line

Constraints
-----------

The Liberty time unit of the standard cells is 1 ps, and they are read
before the macro libraries, so every number in ``syn/shm.sdc`` is in
picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``core_clk`` on ``i_clk``
     - 3,000 ps (333 MHz)
     - the stated clock, ideal until clock tree synthesis
   * - input delay on every data input
     - 600 ps
     - 20% of the period for the launching flop and the wire of the
       neighbouring block (parser, time base, collector, CPU port)
   * - output delay on every output
     - 600 ps
     - 20% of the period for the wire and the capturing flop of the
       neighbouring block
   * - driving cell on data inputs
     - ``BUFx2_ASAP7_75t_R``
     - a realistic input slew
   * - false path from ``i_rst_n``
     - every path
     - the reset is one unbuffered net to every flop until placement builds
       its tree, so only data pins are timed in synthesis

No other exception is set.

Results
-------

The figures below were measured by ``make synth`` on the full-size design. A
run takes about 7 minutes, most of it in ``abc``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock
     - 3,000 ps
   * - cells (including macros)
     - 135,254
   * - macros
     - 105 (72 ``fakeram7_2048x39``, 32 ``fakeram7_256x256``, 1
       ``fakeregfile_128x64``)
   * - area
     - 348,334 µm²
   * - worst negative slack (setup)
     - 0.0 ps (no failing endpoint)
   * - worst slack
     - +1,032.7 ps
   * - total negative slack (setup)
     - 0.0 ps

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +1,032.7 ps
     - ``i_time_ns`` through the millisecond compare of ``shm_age`` into
       ``ms_r``, the boundary, the epoch, and the bank and salt registers of
       ``shm_cfg`` that change at a millisecond tick
   * - +1,338.3 ps
     - the S9 sketch write register through the S8 decision into the
       blacklist record register
   * - +1,391.4 ps
     - the S8 loop, from the S9 sketch write register back to itself through
       the last-hop forwarding, the way choice and the count compare

The first row is the worst path of the run. The other two are the worst
paths between the named registers, queried with OpenSTA on the same
netlist.

An earlier run failed by 962 ps on 414 sketch macro pins. The live bit of the
sketch table came out of its register file and selected, in the same cycle,
the copy read and the copy written through the address multiplexers of 36
macros per copy. The sketch read now takes three cycles: the live bit is
looked up at S4, the copy select is registered per macro bank and copy, and
the macros are read at S6 with every pin driven from flops. A second run then
found one gate driving all 64 data pins of the live register file, which
masking the write data removed. The two blacklist copies of the other-key
lookup add 16 ``fakeram7_256x256`` macros.

Limits
------

The timing is taken before placement. It has no wire parasitics, an ideal
clock and no buffering of high-fanout nets other than what ``abc`` inserts.
Only the slow corner is run. Hold is reported but not judged, because it
depends on the clock tree. The layout flow times the design again with all
of these.

Volumetric meter
----------------

``make vol-synth`` runs the same flow and constraints on ``shm_vol_top`` at
full size from ``rtl/shm_vol.f``, with results in ``build/vol_synth``. The
figures below were measured on the final RTL of the meter. The run took
about 25 minutes on a shared machine.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock
     - 3,000 ps
   * - cells (including macros)
     - 277,627
   * - macros
     - 22 (16 ``fakeram7_2048x39`` for the four sketch rows, 6
       ``fakeram7_256x256`` for the policer)
   * - area
     - 107,008.7 µm²
   * - worst negative slack (setup)
     - 0.0 ps (no failing endpoint)
   * - worst slack
     - +407.1 ps
   * - total negative slack (setup)
     - 0.0 ps

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +407.1 ps
     - ``i_time_ns`` through the step check and the add of the monotonic
       nanosecond clock into ``now_r`` of ``shm_vol_age``, within the 2,400 ps
       that the input delay leaves
   * - +703.7 ps
     - the policer loop at S8, from the S9 row register through the
       last-hop select, the liveness and key flags, the profile select, the
       bucket compares and add into the S9 row register (2,289 ps of logic),
       the worst path between registers

The second row was queried with OpenSTA on the same netlist from every
register clock pin to every register data pin. Most of the cells are flops
and their enables: the live tables of the four sketch rows are 16,384 flops,
because the RAM wrapper keeps tables of up to 4,096 bits in flops, and the
bucket cost unit carries the figures of eight profiles from S2 to S8.

Gate-level run
--------------

``make gls`` simulates a synthesized netlist of the top level. The netlist is
made by ``syn/synth.tcl`` with the ``SHM_SIZE_LAYOUT`` define, which gives
2,048 sketch sets and 256 blacklist sets, and is written to
``build/gls/synth/shm_top.v``. At this size the live bits of the sketch sit in
flops, so the netlist contains ``fakeram7_2048x39`` and ``fakeram7_256x256``
but no ``fakeregfile_128x64``. The netlist is not timed.

Both simulations read the platform's cell models (``*RVT*.v`` and
``empty.v`` in ``platforms/asap7/verilog/stdcell`` of the flow) where they
lie, together with the behavioural macro models of ``rtl/models``. Both run
with zero delay.

The first run builds the top-level testbench ``tb_top`` in Verilator on the
netlist instead of the RTL. The property binds are left out because they
need the RTL hierarchy. The testbench runs the scenario
``sw_interleave_layout`` from ``dv/tests/cases/gls`` against the files that
the model writes, as ``make test`` runs a scenario, with every flop and
memory word starting from a random value. The scenario interleaves software
insert, delete and read of both tables with traffic on the same keys. It
contains a threshold crossing, a delete while the key's insert is in flight,
insert and release records, and counter reads. It is kept in its own folder
because ``make test`` has no layout-size build.

The second run checks reset from X in Icarus Verilog, where every flop,
memory word and input starts at X. ``dv/gls/run_reset.sh`` installs the apt
package ``iverilog`` when no ``iverilog`` is on the path, and fails unless the
version is 13 or later. Icarus 12, which is the version of the apt package on
Debian 13, leaves the delayed clock and data of the platform flop models
undriven, so every flop would stay X. The testbench ``dv/gls/tb_reset.sv``
drives the inputs as follows.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
     - Inputs
     - Check on every control output
   * - start
     - first half period
     - X, except the clock
     - none
   * - reset
     - 16
     - ``i_rst_n`` low, every valid 0, every ready 1, data and addresses 0
     - 0 from the second reset cycle on
   * - after reset
     - 2,600
     - as in reset, with ``i_rst_n`` high
     - 0 or 1, never X or Z

The control outputs are ``o_s_axis_desc_tready``,
``o_m_axis_verdict_tvalid``, ``o_m_axis_event_tvalid`` and the five AXI4-Lite
handshakes (``o_s_axi_cfg_awready``, ``wready``, ``bvalid``, ``arready`` and
``rvalid``). They are sampled a quarter period before each rising edge.
``i_time_ns`` advances by 10,000 ns a cycle, so the millisecond clock moves
every 100 cycles and the window and scan logic run during the check. The
2,600 cycles cover initialization, which ends at cycle 2,059 at this size.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - netlist at layout size
     - 137,200 cells including 26 macros (18 ``fakeram7_2048x39``, 8
       ``fakeram7_256x256``)
   * - ``sw_interleave_layout`` on the netlist (Verilator)
     - pass
   * - control outputs after reset from X (Icarus)
     - pass, known in all 2,600 cycles

These results were measured by ``make gls`` on the released RTL. A run from
a clean build folder took 24 minutes on an 8-core machine under other load:
9 for synthesis, 12 to build the netlist testbench in Verilator, 40 seconds
for the scenario and 2 minutes for the Icarus run. The run on the released
RTL shared the machine with two layouts and CI and took 50 minutes.

Note that Icarus compiles the macro models with the ``SYNTHESIS`` define,
which drops their assertions, because it cannot parse concurrent
assertions. Verilator ignores the ``specify`` blocks of the cell models, and
neither run checks timing.

Layout
------

Flow
~~~~

``make pnr`` lays the design out with the stock OpenROAD flow scripts on
ASAP7 at 3,000 ps. The flow reads ``syn/config.mk`` and ``syn/pnr.sdc`` and
the files of ``rtl/shm.f`` through its slang front end, with the
``SHM_SIZE_LAYOUT`` define (2,048 sketch sets and 256 blacklist sets). The
make variable ``UNIT`` names the module that is laid out. Without it, every
unit of the table below is laid out in turn, one run at a time on four
cores, and each run is written to ``build/pnr/<unit>``. ``make pnr-cells``
runs only the synthesis step of the flow, for the whole block and for each
unit, and prints the cell counts.

The macros are the platform's LEF and Liberty views of ``fakeram7_2048x39``,
``fakeram7_256x256`` and ``fakeregfile_128x64``. In ``shm_sketch`` and
``shm_bl`` they are placed by ``syn/pnr_macros.tcl`` instead of the macro
placer, which found no legal tiling for the 18 sketch macros. Half of the
macros are placed in a row along the bottom of the core and half, mirrored,
along the top. The pins of these macros are all on their left edge, so every
macro has a routing channel of equal width on that side. The standard cells
fill the band between the rows and the channels. The ports of these two
units are kept to the left and right edges.

Timing is analysed at two corners, WC (SS libraries, 0.63 V, 100 °C) and BC
(FF libraries, 0.77 V, 25 °C). The flow optimizes setup at WC and repairs
hold across both. After the flow, ``syn/pnr_corners.tcl`` loads the final
database with its extracted parasitics and writes ``7_corners.rpt`` with the
worst and total negative slack of setup and hold at each corner and the
number of signal nets that have pins but no wire. It also writes the worst
setup and hold path of each corner to ``7_<corner>_max.rpt`` and
``7_<corner>_min.rpt``. ``syn/pnr_check.py`` then reads, for each unit,
that report, the router's DRC report ``5_route_drc.rpt`` and the flow's final
metrics, and prints one line per unit.

Units
~~~~~

At the layout size the units alone add up to 125,996 cells, far more than
the 60,000 cells that one layout can hold in 24 GB. The design is therefore
laid out unit by unit from the same config and SDC. The units that hold the S8 loops
are laid out on their own: ``shm_sketch`` with its table wrapper and its 18
macros, and ``shm_bl`` with both blacklist copies.

The cell counts below come from the synthesis step of the flow
(``make pnr-cells``) and include the macros. The whole block comes to
130,403 cells with 26 macros and 100,544 µm². The pipeline registers of
``shm_top`` are a packed array, because Yosys inferred the unpacked array as
one memory of 4,640 bits, which stopped the flow at its memory check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (µm²)
     - Laid out by ``make pnr``
   * - ``shm_sketch``
     - 30,413
     - 18 ``fakeram7_2048x39``
     - 64,358
     - yes, on its own
   * - ``shm_bl``
     - 36,298
     - 8 ``fakeram7_256x256``
     - 26,915
     - yes, on its own
   * - ``shm_evt``
     - 36,883
     - none
     - 5,762
     - yes
   * - ``shm_cfg``
     - 8,736
     - none
     - 1,285
     - yes
   * - ``shm_hash``
     - 7,917
     - none
     - 846
     - yes
   * - ``shm_key``
     - 2,629
     - none
     - 368
     - yes
   * - ``shm_age``
     - 3,120
     - none
     - 398
     - yes

The logic of ``shm_top`` itself (pipeline registers, verdict FIFO and the
glue between units) is not laid out as a unit. It comes to about 4,400
cells, the difference between the whole block and the sum of the units,
which is approximate because synthesis optimizes across the unit
boundaries. The event FIFO of
``shm_evt`` is not scaled by the size profiles, so the unit keeps its full
size in the layout build.

The 8,192 bits of the event FIFO are flops, because each of its four banks
(16 records of 128 bits) is below the flow's memory limit. The library has
neither an enable flop nor a multiplexer cell, so every entry bit needs a
hold multiplexer of about two cells, which account for 16,512 cells. The
write data is already selected once per bank, and leaving that selection out
altogether saved only 2,033 cells in a trial synthesis. The head used to be a
64-to-1 multiplexer tree on the binary read pointer, at about 2.2 cells per
entry bit (18,028 cells). It is now an and-or of the entries under one-hot
row and bank selects that are kept beside the read pointer, which takes
6,278 cells and took the unit from 48,103 to 36,883 cells.

Constraints
~~~~~~~~~~~

Every number in ``syn/pnr.sdc`` is in picoseconds. Every input and output
has its own minimum and maximum delay. The reset input is timed like any
other input, because placement has buffered its net.

A unit with a clock port times its inputs and outputs against the virtual
clock ``io_clk``, which stands for the flops of the neighbouring units. Each
unit is laid out with its own clock tree, so a neighbouring flop can see the
clock as early as the earliest flop of any unit tree and as late as the
latest. The latency of ``io_clk`` is therefore the spread of the unit trees
measured so far, and it is the same for every unit.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``core_clk`` on ``i_clk``
     - 3,000 ps (333 MHz)
     - the stated clock, propagated after clock tree synthesis
   * - virtual clock ``io_clk``
     - 3,000 ps
     - reference of every input and output delay of a unit with a clock port
   * - early source latency of ``io_clk``
     - 61.8 ps
     - the earliest flop of the ``shm_age`` tree after clock tree synthesis
       (``report_clock_latency`` on ``4_cts.odb`` of ``make pnr
       UNIT=shm_age``)
   * - late source latency of ``io_clk``
     - 587 ps
     - the capturing flop of the worst hold path of ``shm_sketch`` after clock
       tree synthesis (``4_cts_final.rpt`` of ``make pnr UNIT=shm_sketch``,
       from the layout of the RTL before the admission change)
   * - maximum input delay, every input including ``i_rst_n``
     - 600 ps after ``io_clk``
     - 20% of the period for the launching flop and the wire of the
       neighbouring unit
   * - minimum input delay, every input including ``i_rst_n``
     - 50 ps after ``io_clk``
     - the earliest change of a neighbouring flop, so hold is checked at
       every input
   * - maximum output delay, every output
     - 600 ps before ``io_clk``
     - 20% of the period for the wire and the capturing flop of the
       neighbouring unit
   * - minimum output delay, every output
     - 0 ps
     - a capturing flop with no hold margin of its own
   * - driving cell on every input
     - ``BUFx2_ASAP7_75t_R``
     - a realistic input slew

The latency is set as source latency with ``-early`` and ``-late``, because
the flow propagates every clock after the tree is built and drops the network
latency of a virtual clock. The spread of 525.2 ps applies to every boundary
check. An input must still be held for 50 ps after the early latency, and an
output must not change before the late latency. A path from an input straight
to an output of the same unit is launched at the late latency and captured at
the early latency, so it has 1,274.8 ps. No timing exception is set.

``shm_key`` and ``shm_hash`` have no clock port. They are timed port to
port against a virtual clock ``core_clk`` of the same period with no latency,
so a path through them has 1,800 ps.

Pass criteria
~~~~~~~~~~~~~

``make pnr`` fails a unit when any of the following holds:

- a signal net has pins but no wire,
- the router reports a DRC violation,
- the worst setup or hold slack is negative at WC or at BC,
- a report is missing, or a line of it cannot be parsed.

Results
~~~~~~~

The figures were measured by ``make pnr UNIT=<unit>``. ``shm_key`` and
``shm_hash`` have no clock port, so the boundary constraint is the same for
them as before, and they have completed the flow and pass on the released
RTL. Their figures are read by ``syn/pnr_check.py`` from the final reports,
per corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Area (µm²)
     - Setup WNS / TNS, WC (ps)
     - Hold WNS / TNS, WC (ps)
     - Setup WNS / TNS, BC (ps)
     - Hold WNS / TNS, BC (ps)
     - Router DRC
     - Unrouted nets
   * - ``shm_key``
     - 3,583
     - 406
     - +1,092.4 / 0
     - +123.2 / 0
     - +1,476.7 / 0
     - +84.6 / 0
     - 0
     - 0
   * - ``shm_hash``
     - 8,385
     - 856
     - +558.5 / 0
     - +236.2 / 0
     - +1,192.2 / 0
     - +138.6 / 0
     - 0
     - 0

No unit with a clock port has completed the flow with the present
constraints. The figures below are read from the flow's report or log of
the stage named, on the current RTL. Slack is the worst over both corners.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stage
     - Setup WNS / TNS (ps)
     - Hold WNS / TNS (ps)
     - Worst endpoint
   * - ``shm_sketch``
     - global placement (``3_global_place.rpt``)
     - −72.5 / −108.8
     - not checked before the tree
     - ``i_s8[60]`` to ``o_s8_outcome[1]``
   * - ``shm_sketch``
     - clock tree synthesis, repair (``4_1_cts.log``), stopped in hold
       repair
     - +6.1 / 0
     - −340.8 / −49,101.6 (−395.8 / −126,084.0 at 1,161 endpoints before
       repair)
     - ``o_s8_outcome[1]``
   * - ``shm_bl``
     - global placement (``3_global_place.rpt``), stopped there
     - −267.8 / −305.6
     - not checked before the tree
     - ``i_s4[5]`` to ``o_s4_listed``
   * - ``shm_cfg``
     - clock tree synthesis (``4_cts_final.rpt``)
     - +291.0 / 0
     - −353.8 (−430.9 at 693 endpoints before repair)
     - outputs, for example ``o_s_axi_cfg_awready``
   * - ``shm_cfg``
     - global route, repair (``5_1_grt.log``), stopped by the flow
     - no violation
     - −340.6 / −176,763.7 after 2,758 hold buffers (−358.4 / −208,735.7 at
       614 endpoints before repair)
     - outputs, for example ``o_bsalt[22]``
   * - ``shm_evt``
     - detailed placement (``3_detailed_place.rpt``)
     - 0 / 0 (worst slack +520.2)
     - not checked before the tree
     -
   * - ``shm_evt``
     - clock tree synthesis (``4_cts_final.rpt``)
     - 0 / 0 (worst slack +111.1)
     - −227.2 (−397.2 / −207,865.3 at 6,731 endpoints before repair)
     - ``o_count[3]``
   * - ``shm_evt``
     - global route, repair (``5_1_grt.log``), stopped after the repair
     - no violation
     - −20.0 / −20.0 (−258.8 / −24,966.3 at 139 endpoints before repair)
     - ``o_lost[2]``, from ``i_rec_valid`` port to port

Global route of ``shm_evt`` routed all 38,678 nets with no overflow, at 15.6%
of the routing capacity.

The global route of ``shm_cfg`` stopped with an error when hold repair
reached the flow's limit on inserted buffers (RSZ-0060), so the unit has no
detailed route.

``shm_age`` was run to clock tree synthesis with the earlier constraints
only, to measure its clock latency. Its complete layout with the earlier
constraints passed at both corners, and it has not been laid out with the
present ones.

Known misses
~~~~~~~~~~~~

No unit with a clock port can close hold against the present boundary
constraint, because the spread of 525.2 ps applies to every boundary check:

- An input must hold for 50 ps after the early latency of 61.8 ps, while the
  flops of ``shm_sketch`` see the clock about 500 ps later. Every path from
  an input to a flop still needs about 450 ps of hold buffers.
- An output must not change before the late latency of 587 ps. The flops of
  ``shm_cfg`` see the clock 106.8 to 215.6 ps after the edge, so every output
  needs 350 to 430 ps of buffers. Hold repair reaches the buffer limit of the
  flow at −340.6 ps.
- A path from an input straight to an output must take at least 475.2 ps for
  hold and at most 1,274.8 ps for setup. The longest S8 paths of
  ``shm_sketch`` to ``o_s8_outcome`` and ``o_s8_insert_req`` take about
  1,270 ps, so hold buffers cannot be added to them without breaking setup.
  The S4 lookup of ``shm_bl`` from ``i_s4`` to ``o_s4_listed`` takes about
  1,540 ps and misses setup at global placement, before any hold buffer.

Each of these is a first attempt with the present constraints. The
``shm_bl`` and ``shm_sketch`` runs were stopped once the miss was clear, so
that ``shm_cfg`` and ``shm_evt`` could be laid out within the limit of two
layouts at a time.

Paths between units
~~~~~~~~~~~~~~~~~~~

Several paths leave one unit and end in another within the same cycle. The
S8 loop is the main case. ``shm_bl`` gives the exact blacklist state to the
sketch decision, and ``shm_sketch`` returns its insert request, which
decides the blacklist write and the records. A unit layout sees only its own
half of such a path, against the boundary delays. The whole path is timed
only before placement, by ``make synth`` on the full-size netlist. The
worst path between the registers of each pair of units is given below,
queried with OpenSTA on that netlist. Pairs that are not listed have more
slack than 1,500 ps.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack
     - Path
   * - ``shm_sketch``
     - ``shm_bl``
     - +1,338.3 ps
     - S9 sketch write register (``wr_r``) through the last-hop forwarding
       and the S8 decision into the blacklist record register (``rec_r``)
   * - ``shm_sketch``
     - ``shm_cfg``
     - +1,333.0 ps
     - S9 sketch write register into the result register of a software
       sketch read (``op_bitmap_r``)
   * - ``shm_top``
     - ``shm_cfg``
     - +1,376.0 ps
     - S8 pipeline register into ``op_bitmap_r``
   * - ``shm_top``
     - ``shm_bl``
     - +1,381.3 ps
     - S8 pipeline register through the S8 decision into ``rec_r``
   * - ``shm_bl``
     - ``shm_cfg``
     - +1,371.5 ps
     - S9 blacklist row register into the salt staging register
   * - ``shm_bl``
     - ``shm_top``
     - +1,419.5 ps
     - S9 set register into the carried blacklist row of a younger item
   * - ``shm_top``
     - ``shm_sketch``
     - +1,434.4 ps
     - S8 pipeline register through the S8 decision into ``wr_r``
   * - ``shm_bl``
     - ``shm_sketch``
     - +1,451.2 ps
     - S9 blacklist row register through the exact S8 blacklist state and
       the sketch decision into ``wr_r``

No path between units has negative slack before placement. Wire delay,
clock skew between the unit trees and hold on these paths are not checked
anywhere, because no layout holds both ends.

Limits
~~~~~~

The units are timed against fixed boundary delays and not against their
neighbours, so a path between units is timed in two halves, each against the
budget at its own ports.

The macro libraries have a single corner, which is used at both WC and BC.
At BC, OpenSTA warns (STA-1111) that the arcs of the XOR, XNOR and
half-adder cells in the FF library of the simple cells do not match those
of the SS library, so BC figures of paths through these cells rest on
mismatched arcs.
