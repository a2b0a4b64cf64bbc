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
     - none
     - the reset is one unbuffered net to every flop until placement builds
       its tree, so only data pins are timed in synthesis

No other exception is set.

Results
-------

The figures below were measured by ``make synth``. A run takes about 7
minutes, most of it in ``abc``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock
     - 3,000 ps
   * - cells (including macros)
     - 116,854
   * - flops
     - 17,023
   * - macros
     - 89 (72 ``fakeram7_2048x39``, 16 ``fakeram7_256x256``, 1
       ``fakeregfile_128x64``)
   * - area
     - 301,322 µm² (285,783 µm² macros, 15,539 µm² standard cells)
   * - worst negative slack (setup)
     - −962.2 ps
   * - total negative slack (setup)
     - −299,418.7 ps
   * - failing endpoints
     - 414

``make synth`` therefore fails at present.

Worst paths
-----------

Every failing endpoint is an address or chip-enable pin of a sketch table
macro, and every failing path starts at the live-copy register file of the
sketch table (``u_sketch.u_ram``, an ``shm_ram_1r1w`` with the live table in
a ``fakeregfile_128x64``).

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Worst slack
     - Path
   * - 396 ``addr_in`` pins
     - −962.2 ps
     - live row read (218 ps clock to output), live bit select
       (``copy_rd_sel``), write copy select (``copy_wr_sel``), address
       multiplexer of each copy (``g_copy[k].addr``) into 36 macros
   * - 18 ``ce_in`` pins
     - −115.2 ps
     - the same select into the bank enables (``bank_ce``)

The select is ready after 446 ps. The rest of the path is two unbuffered
nets, one with 70 loads (1,072 ps) and one with 36 macro pins (1,180 ps at a
2.5 ns slew), because ``abc`` does not buffer nets that end on macro pins.
Placement will buffer these nets, but the late select still has to reach
more than 800 macro pins in the same cycle. The fix belongs in ``shm_ram_1r1w``: the
live bit is looked up one cycle earlier and the copy select is registered,
with one copy of the register per macro bank, so that the macro pins are
driven from flops. A write in the lookup cycle to the same row is taken
into the registered select from registered operands.

The next group passes with 1,008 ps of slack. It runs from ``i_time_ns``
through the millisecond compare in ``shm_age`` into ``ms_r``,
``boundary_r``, the epoch, and the bank and salt registers of ``shm_cfg``
that change at a millisecond tick. No endpoint of the S8 decision in
``shm_sketch`` or ``shm_bl`` has less than 1,200 ps of slack.

Limits
------

The timing is taken before placement. It has no wire parasitics, an ideal
clock and no buffering of high-fanout nets other than what ``abc`` inserts.
Only the slow corner is run. Hold is reported but not judged, because it
depends on the clock tree. The layout flow times the design again with all
of these.
