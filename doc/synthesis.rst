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
     - clock, cell count, area, macro count, WNS, TNS, the worst path from
       a register to a register and the ten worst endpoints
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
   * - setup clock uncertainty
     - 50 ps
     - clock jitter and on-chip variation, as in the layout constraint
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

The figures below were measured by ``make scan-synth``, the scan detector's
step of ``make synth``, on the full-size design at commit f91e557. They
include the setup clock uncertainty of 50 ps, which moves every capture edge
50 ps earlier. The step took 17 minutes on an 8-core machine shared with a
CI run, and Yosys peaked at 0.6 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock
     - 3,000 ps
   * - cells (including macros)
     - 139,618
   * - macros
     - 105 (72 ``fakeram7_2048x39``, 32 ``fakeram7_256x256``, 1
       ``fakeregfile_128x64``)
   * - area
     - 348,773.3 µm²
   * - worst negative slack (setup)
     - 0.0 ps (no failing endpoint)
   * - worst slack
     - +965.9 ps
   * - worst slack between registers
     - +1,192.4 ps
   * - total negative slack (setup)
     - 0.0 ps

Worst paths
-----------

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +965.9 ps
     - ``i_time_ns[1]`` through the millisecond compare of ``shm_age`` into
       the epoch register ``u_age.u_time.epoch_r[15]``
   * - +1,192.4 ps
     - a bit of the S9 blacklist row register (``u_bl.s9_row_r[102]``) into
       the record register of ``shm_bl`` (``u_bl.rec_r[464]``)
   * - +1,325.1 ps
     - the S8 loop, from a bit of the S9 sketch write register
       (``u_sketch.wr_r[354]``) through the last hop, the replacement rank
       and the way choice into the next write (``u_sketch.wr_r[10]``), with
       an arrival of 1,616.2 ps

The first row is the worst path of the run, and the second is the worst path
between registers that the run reports. The third is the worst path from
``u_sketch.wr_r`` back to ``u_sketch.wr_r``, queried with OpenSTA on a
netlist of commit f1fd48b, whose sketch RTL is that of the present tree.
The ten worst paths of the run all start at ``i_time_ns`` and end in the
epoch and millisecond registers of ``shm_age``, at +965.9 to +1,060.1 ps.

The sketch read takes three cycles. The live bit is looked up at S4, the copy
select is registered per macro bank and copy, and the macros are read at S6
with every pin driven from flops, because a live bit that selected the copy
read and the copy written in its own cycle would pass the address
multiplexers of 36 macros per copy. The write data of the live register file
is masked, so that no gate drives all of its 64 data pins. The two blacklist
copies of the other-key lookup add 16 ``fakeram7_256x256`` macros.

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
figures below were measured by ``make vol-synth``, the meter's step of
``make synth``, at commit f91e557. The live tables of the
sketch are in register files, and the cost unit reads its profile settings at
the stage of use. They include the 50 ps setup uncertainty of
``syn/shm.sdc``. Yosys took 18 minutes on an 8-core machine shared with a
CI run, most of it in ``abc``, and its peak memory was 0.6 GB.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock
     - 3,000 ps
   * - cells (including macros)
     - 152,908
   * - flops
     - 22,629
   * - macros
     - 26 (16 ``fakeram7_2048x39`` for the four sketch rows, 4
       ``fakeregfile_64x64`` for their live tables, 6 ``fakeram7_256x256``
       for the policer)
   * - area
     - 91,930.8 µm²
   * - worst negative slack (setup)
     - 0.0 ps (no failing endpoint)
   * - worst slack
     - +19.4 ps
   * - worst slack between registers
     - +409.5 ps
   * - total negative slack (setup)
     - 0.0 ps

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +19.4 ps
     - ``i_time_ns[4]`` through the millisecond tick into a counter of
       ``shm_vol_cfg`` (``u_cfg.counter_r[287]``), within the 2,350 ps that
       the input delay and the uncertainty leave
   * - +29.6 ps
     - ``i_time_ns[2]`` through the step check and the add of the monotonic
       nanosecond clock into ``now_r`` of ``shm_vol_age``
   * - +409.5 ps
     - an S7 cost register of ``shm_vol_cost`` into an S8 cost register, the
       worst path between registers

The rows come from the summary of the run. At commit 4285d9b the same step
gave +290.1 ps worst slack and +624.4 ps between registers, on the same
``i_time_ns`` and ``shm_vol_age`` paths. The change since then that touches
the meter is the S4 lookup of ``shm_vol_pol``, which is on none of these
paths, so the loss comes from ``abc`` mapping the flattened block
differently. This was not examined further. Before the live tables moved into register files the meter came to
277,627 cells, most of them the 16,384 flops of the live tables and their
enables, and the cost unit carried the settings of all eight profiles from
S3 to S6.

SYN-cookie proxy, early unit synthesis
--------------------------------------

``make syn-unit-synth UNIT=<module>`` synthesizes one unit of the proxy alone
with ``syn/synth.tcl`` and times it with ``syn/sta.tcl`` and
``syn/shm.sdc``, as ``make synth`` does for a whole block. The unit is the
top, read from the files of ``rtl/shm_syn.f`` that exist, at the full size
unless ``SYN_UNIT_DEFINES`` names a size define. ``SYN_UNIT_MACROS`` lists
the macros that the unit must instantiate. Results go to
``build/syn_unit/<module>``, and the target fails on the same conditions as
``make synth``. The figures of this section were measured at commit 1d15ff6,
whose proxy sources are those of the whole-block synthesis at commit
4285d9b, and include the 50 ps setup uncertainty of ``syn/shm.sdc``.

The SipHash engine and the classification unit were synthesized in this way
at 3,000 ps. On a shared machine with a load average of about 15, a run of
the engine took 2.5 minutes and one of the classification unit 1.5. Every
adder of the rounds is the synthesizer's own, mapped onto the Kogge-Stone
carry network of the flow, and the round stage meets the clock with it, so
no parallel-prefix adder has been written out.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``shm_syn_sip``
     - ``shm_syn_class``
   * - cells
     - 69,559
     - 22,580
   * - flops
     - 8,158
     - 1,008
   * - area
     - 10,004.3 µm²
     - 2,756.3 µm²
   * - worst slack
     - +141.1 ps
     - +1,250.6 ps
   * - worst slack between registers
     - +505.4 ps
     - +1,769.5 ps

Neither unit has a failing endpoint. A change of the engine's RTL that only
rearranged its generate blocks has moved its cell count by about 1% and its
slacks by about 70 ps, so differences of that size between runs are noise.

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +141.1 ps
     - ``i_key`` through the initial state and round 1 into the round 1
       register, within the 2,350 ps that the input delay and the
       uncertainty leave
   * - +505.4 ps
     - the round 2 register through the absorb of word 1 and round 3 into
       the round 3 register, the worst round stage
   * - +1,250.6 ps
     - ``i_services`` (a prefix length) through the mask, the prefix compare
       and the lowest-index pick into the S2 item info of
       ``shm_syn_class``
   * - +1,769.5 ps
     - the row of the S2 item info through the choice of the ACK form into
       the slot bytes of the S3 MAC message of ``shm_syn_class``

Every round stage holds two 64-bit additions in series with their XORs and
rotations, and a stage that absorbs a message word or starts finalization
adds one XOR level. Round 1 is the only stage fed from the ports. In the
block, ``i_msg`` comes straight from the S3 register of ``shm_syn_class``
and ``i_key`` from the key register of ``shm_syn_cfg``, so the input delay
of 600 ps is pessimistic for it.

Of the 8,158 flops of the engine, 5,120 hold the four lanes (256 bits)
after every round but the last of each branch (8 shared, 5 flow and 7 MAC
registers), 128 the two hashes, 2,880 the message words carried to their
second round and 30 the valid bits. In the classification
unit the S3 tuple and the first four message words hold the same bits in
another byte order, and synthesis keeps one copy of them.

The flow table (``shm_syn_flow`` with ``shm_syn_flow_commit`` and
``shm_syn_decide``) was synthesized in the same way at 3,000 ps with
``SYN_UNIT_MACROS=fakeram7_256x256``. The run took 6 minutes on the same
shared machine. Each of the four sub-tables is two copies of four by two
``fakeram7_256x256``, so the unit holds 64 macros, and the live bits of the
copies are flops.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``shm_syn_flow``
   * - cells
     - 132,639
   * - flops
     - 13,995
   * - macros
     - 64 ``fakeram7_256x256``
   * - area
     - 191,997.7 µm², of which 15,877.2 µm² standard cells
   * - worst slack
     - +816.7 ps (no failing endpoint)
   * - worst slack between registers
     - +1,185.6 ps
   * - worst slack of the commit stage
     - +1,245.5 ps

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +816.7 ps
     - ``i_idle_ms`` through the add of the idle expiry sum into
       ``s20_expiry_idle_r``, within the 2,350 ps that the input delay and
       the uncertainty leave
   * - +1,185.6 ps
     - the S21 write set through the S19 forward select, the expiry
       difference and the refresh compare into an S20 refresh figure
   * - +1,245.5 ps
     - a phase bit of the S21 row register through the forward select and
       the commit logic into the fingerprint of a record in the S21 record
       register (the path into the row written at S21 has +1,343.4 ps)

The commit stage takes 1,696.0 ps, against the 2,300 ps that the plan
allows. Its logic alone is about 24,500 cells and 2,320 µm²
(``UNIT=shm_syn_flow_commit``). That run stops at timing because the module
has no clock, so its figures are the synthesis statistics only. The
commit-stage slacks were read with ``report_checks`` in OpenSTA from every
register to the S21 registers of the ``shm_syn_flow`` netlist.

The maintenance unit ``shm_syn_age`` was synthesized in the same way at
3,000 ps with no macros. It has 3,226 cells, 340 of them flops, and 417.4
µm². The worst slack is +807.7 ps, from ``i_evt_count`` through the event
room rule and the choice of the item into ``o_ctx``, within the budgets of
both ports. In the block that path ends at the S1 registers of the top.
The worst slack between registers is +1,775.9 ps, in the grace timer.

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
     - 132,837 cells including 26 macros (18 ``fakeram7_2048x39``, 8
       ``fakeram7_256x256``)
   * - ``sw_interleave_layout`` on the netlist (Verilator)
     - pass
   * - control outputs after reset from X (Icarus)
     - pass, known in all 2,600 cycles

These results were measured by ``make gls`` at commit f91e557. A run from a
clean build folder took 17 minutes on an 8-core machine shared with a CI
run, 29 seconds of it for the scenario.

Note that Icarus compiles the macro models with the ``SYNTHESIS`` define,
which drops their assertions, because it cannot parse concurrent
assertions. Verilator ignores the ``specify`` blocks of the cell models, and
neither run checks timing.

Layout
------

Flow
~~~~

``make pnr`` lays the scan detector out with the stock OpenROAD flow scripts
on ASAP7 at 3,000 ps, and ``make vol-pnr`` lays out the meter. Both read
``syn/config.mk`` and ``syn/pnr.sdc``, and the flow reads the RTL through
its slang front end. The config variable ``BLOCK`` selects the sources. The
scan detector takes ``rtl/shm.f`` with the ``SHM_SIZE_LAYOUT`` define (2,048
sketch sets and 256 blacklist sets), and the meter takes ``rtl/shm_vol.f``
at full size. The make variable ``UNIT`` names the module that is laid out.
Without it, every unit of the block is laid out in turn, one run at a time
on four cores, into ``build/pnr/<unit>`` or ``build/vol_pnr/<unit>``.
``make pnr-cells`` and ``make vol-pnr-cells`` run only the synthesis step of
the flow, for the whole block and for each unit, and print the cell counts.

The event FIFO ``shm_evt`` is laid out with the parameters that the top of
its block gives it. The config passes them to the slang front end through
the flow's ``VERILOG_TOP_PARAMS`` as references to the block's package
(``EVENT_W``, ``EFIFO_DEPTH`` and ``RECS_PER_ITEM``), so no wrapper is
needed.

The macros are the platform's LEF and Liberty views of ``fakeram7_2048x39``,
``fakeram7_256x256``, ``fakeregfile_128x64`` and ``fakeregfile_64x64``. In
``shm_sketch``, ``shm_bl``, ``shm_vol_cms`` and ``shm_vol_pol`` they are
placed by ``syn/pnr_macros.tcl`` instead of the macro placer, which found no
legal tiling for the 18 sketch macros. Half of the macros are placed in a
row along the bottom of the core and half, mirrored, along the top. The pins
of these macros are all on their left edge, so every macro has a routing
channel of equal width on that side. The standard cells fill the band
between the rows and the channels. The ports of these units are kept to the
left and right edges.

Timing is analysed at two corners, WC (SS libraries, 0.63 V, 100 °C) and BC
(FF libraries, 0.77 V, 25 °C). The flow optimizes setup at WC and repairs
hold across both. After the flow, ``syn/pnr_corners.tcl`` loads the final
database with its extracted parasitics and times it against
``syn/pnr.sdc`` as committed, not against the copy that the flow wrote, so
a budget changed after a layout is checked on that layout as well. It
writes ``7_corners.rpt`` with the worst and total negative slack of setup
and hold at each corner and the number of signal nets that have pins but no
wire, the worst setup and hold path of each corner to ``7_<corner>_max.rpt``
and ``7_<corner>_min.rpt``, and the clock latency of the flops to
``7_clock_latency.rpt``. ``syn/pnr_check.py`` then reads, for each unit,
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

The meter is laid out at full size, unit by unit, with the same config and
SDC (``make vol-pnr``). The cell counts below are those of each unit in the
synthesis of ``make vol-pnr-paths``, which keeps the units whole inside the
full meter, without the macros. ``make vol-pnr-cells`` synthesizes each unit
on its own and has not been run on the present RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Die (µm)
   * - ``shm_vol_cms``
     - 129,171 (8,495 and four row tables of about 30,000)
     - 16 ``fakeram7_2048x39``
     - 340 × 400
   * - ``shm_vol_pol`` with ``shm_vol_pol_decide``
     - 46,268 (27,484 and 18,784)
     - 6 ``fakeram7_256x256``
     - 220 × 240
   * - ``shm_evt``
     - 36,258
     - none
     - 130 × 130
   * - ``shm_vol_cost``
     - 33,723
     - none
     - 120 × 120
   * - ``shm_vol_cfg`` with ``shm_vol_cfg_regs``
     - 16,397
     - none
     - 90 × 90
   * - ``shm_vol_hash``
     - 6,481
     - none
     - 60 × 60
   * - ``shm_vol_age``
     - 4,873
     - none
     - 60 × 60
   * - ``shm_vol_key``
     - below the keep size, counted with the glue
     - none
     - 50 × 50

The live table of each row of ``shm_vol_cms`` sits in one
``fakeregfile_64x64``, so the unit comes to 12,047 cells with its 20 macros
in a synthesis of the unit alone, and its die and macro placement provide
for them.

The event FIFO of the meter has the same parameters as that of the scan
detector. The flow's synthesis of ``shm_evt`` with ``BLOCK=vol`` gives a
netlist that differs from the one of the scan detector only in its source
line attributes, so the layout of ``shm_evt`` stands for both, and its final
database is timed once with the budgets of each block.

Constraints
~~~~~~~~~~~

Every number in ``syn/pnr.sdc`` is in picoseconds. Every input and output
has its own minimum and maximum delay. The reset input is timed like any
other input, because placement has buffered its net.

A unit with a clock port refers every input and output delay to one of its
own register clock pins with OpenSTA's ``-reference_pin``. Each unit is
laid out with its own clock tree, and an integration balances the trees of
the units against each other, so a register of a neighbouring unit is
clocked within a small skew of the registers of this unit. A delay referred
to a register clock pin starts at the clock arrival at that pin and follows
the unit's tree at every stage of the flow: ideal before the tree is built,
and propagated after. The skew that an integration leaves between two unit
trees is taken as 50 ps. That skew touches only the paths through a port,
so it is added to every maximum delay and taken from every minimum delay
rather than set as clock uncertainty. A clock uncertainty of 50 ps for setup
and 20 ps for hold covers clock jitter and on-chip variation on every path,
within the unit and through its ports, because the platform has no derate.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``core_clk`` on ``i_clk``
     - 3,000 ps (333 MHz)
     - the stated clock, propagated after clock tree synthesis
   * - clock uncertainty
     - 50 ps for setup, 20 ps for hold
     - clock jitter and on-chip variation
   * - reference pin of every port delay
     - the first edge-triggered register clock pin of the unit in sorted
       order
     - the unit's own clock insertion delay
   * - maximum input delay
     - 650 ps (600 ps and the skew), or the budget of the port and the skew
     - 20% of the period for the launching flop and the wire of the
       neighbouring unit, or the time allotted to the path before the port
   * - minimum input delay
     - 0 ps (50 ps less the skew)
     - the earliest change of a neighbouring flop
   * - maximum output delay
     - 650 ps (600 ps and the skew), or the budget of the port and the skew
     - 20% of the period for the wire and the capturing flop of the
       neighbouring unit, or the time allotted to the path after the port
   * - minimum output delay
     - −50 ps (0 ps less the skew)
     - a capturing flop with no hold margin of its own
   * - driving cell on every input
     - ``BUFx2_ASAP7_75t_R``
     - a realistic input slew

No timing exception is set. ``shm_key``, ``shm_hash``, ``shm_vol_key`` and
``shm_vol_hash`` have no clock port. They are timed port to port against a
virtual clock ``core_clk`` of the same period with no skew, so a path
through them has 1,800 ps, or less where a port has a budget.

The reference pin is used instead of a fixed latency per unit, taken from a
first run, because it needs no first run and follows the tree through
repair and routing. The pin is the first by name and not the median of the
tree, because the tree does not exist when the constraint is first read.
``7_clock_latency.rpt`` gives its latency beside the earliest, median and
latest flop of the unit, and the results below list the difference from the
median.

The constraint replaces one that referred every port of every unit to a
single virtual clock with an early latency of 61.8 ps and a late latency of
587 ps, the spread of all unit trees measured. STA launched every input at
the late latency and captured every output at the early latency, so every
unit with a clock port missed hold by hundreds of picoseconds (−340.8 ps in
``shm_sketch`` and −340.6 ps in ``shm_cfg``) and ``shm_bl`` missed setup by
267.8 ps at global placement. A neighbour is never that far from a unit
once the trees are balanced, so the spread described no real path.

Paths between units
~~~~~~~~~~~~~~~~~~~

Several paths leave one unit and end in another within the same cycle. The
S8 loop is the main case. ``shm_bl`` gives the exact blacklist state to the
sketch decision, ``shm_sketch`` returns its insert request, and that request
decides the blacklist write, the records and the store count of
``shm_cfg``. Each unit layout times its own part of such a path against the
maximum delays at its ports, so those delays are budgets that add up. The
driving unit times its part against the output budget and the receiving
unit times its part against the input budget, so the two layouts time the
whole path together.

``make pnr-paths`` and ``make vol-pnr-paths`` derive the budgets. Each runs
the flow's synthesis step on the top of the block with every unit kept as a
module of its own (``SYNTH_HIERARCHICAL`` with a keep size of 5,000 gate
equivalents, which keeps the units whole) and times the netlist with
OpenSTA at the slow corner and an ideal clock (``syn/pnr_paths.tcl``). The
worst path to each endpoint through every port of every unit is cut into
parts: the units and the glue of the top between them. A crossing from one
unit to the next takes budgets when the time on both sides of it is above
300 ps, half the default, because otherwise the unit on the long side
already times the whole path against the 600 ps default of the other. A
crossing between a unit and the glue takes a budget when the glue side is
above 300 ps, because the glue has no layout. The S4 lookup of ``shm_bl``
(``i_s4`` and ``o_s4_listed``), the S8 decision of ``shm_sketch``
(``o_s8_insert_req`` and ``i_s8_insert_req`` of ``shm_bl``), the cross
flag of ``shm_vol_cms`` and the listed flag of ``shm_vol_pol`` take budgets
whatever their figures. A path also takes budgets when a unit on it would
not fit between the defaults of its ports with the margin below (a window
of 1.3 (d + 200 ps) − 200 ps). Every other unit port on a path with a
budgeted crossing is budgeted as well, and so is every port that meets a
budgeted port, so that no default nearby takes the time of the units on
the path. Paths from chip inputs and to chip outputs keep the defaults.

Each budgeted port gets an allotted arrival. An input takes it as its
maximum delay, and an output takes 2,950 ps less it, so two ports on one
net add up to the period less the skew. Each of the two layouts also
charges the setup uncertainty against its part, so a path between units is
signed off with 100 ps of uncertainty where a path within one unit has 50
ps. The budgets are derived without the uncertainty. The allotted arrivals are chosen so
that every part fits between its ports with the largest common margin over
its delay before placement. A part of delay d must have a window of
(1 + m)(d + 200 ps) − 200 ps, where the 200 ps stands for the ports and
wires of a short part, and a clocked unit between two ports needs 50 ps
more, because its layout adds the skew at both of them. The largest margin
m is found by bisection over the difference constraints, and the budgets are
the middle of the earliest and the latest solution at a tenth less than
that margin. Glue between two ports is timed only here, before placement.

The table below lists, for the scan detector, every crossing between two
units and every crossing with the glue that has a budget, from ``make
pnr-paths``. Before is the latest arrival at the driving port from the
launching register, glue is the delay of the top-level logic between the
two ports, and after is the longest time from the receiving port to the
capturing register with its setup time. Slack is the period less the skew
less the longest path through the crossing, before placement. A port left
to the defaults is marked default. The largest common margin is 0.30, and
the budgets give every part a window of at least 1.27 (d + 200 ps) − 200 ps,
within the 5 ps of rounding.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget (ps)
     - Input budget (ps)
   * - glue
     - ``shm_bl`` ``i_s8``
     - 0.0
     - 100.8
     - 1,827.6
     - 1,021.6
     - 
     - 230
   * - ``shm_bl`` ``o_s8_listed``
     - ``shm_sketch`` ``i_s8_listed``
     - 1,213.4
     - 0.0
     - 715.0
     - 1,021.6
     - 1,200
     - 1,750
   * - ``shm_sketch`` ``o_s8_insert_req``
     - ``shm_bl`` ``i_s8_insert_req``
     - 1,379.7
     - 0.0
     - 548.7
     - 1,021.6
     - 890
     - 2,060
   * - ``shm_sketch`` ``o_s8_insert_req``
     - ``shm_cfg`` ``i_s8_insert_req``
     - not measured
     - 0.0
     - not measured
     - not measured
     - 890
     - 2,060
   * - ``shm_age`` ``o_time_step``
     - ``shm_cfg`` ``i_time_step``
     - 1,339.2
     - 0.0
     - 519.3
     - 1,115.2
     - 1,010
     - 1,940
   * - ``shm_age`` ``o_ms_tick``
     - ``shm_cfg`` ``i_ms_tick``
     - 1,347.6
     - 0.0
     - 496.6
     - 1,116.9
     - 1,090
     - 1,860
   * - ``shm_cfg`` ``o_mode_flip``
     - ``shm_age`` ``i_mode_flip``
     - 1,401.1
     - 0.0
     - 432.0
     - 1,116.9
     - 910
     - 2,040
   * - ``shm_age`` ``o_window_end``
     - ``shm_cfg`` ``i_window_end``
     - 1,583.6
     - 0.0
     - 249.5
     - 1,116.9
     - 570
     - 2,380
   * - ``shm_sketch`` ``o_s8_retry``
     - ``shm_bl`` ``i_s8_retry``
     - 1,385.4
     - 0.0
     - 365.4
     - 1,199.2
     - 720
     - 2,230
   * - ``shm_sketch`` ``o_s8_outcome``
     - glue
     - 1,480.8
     - 0.0
     - 76.0
     - 1,402.5
     - 480
     - 
   * - ``shm_age`` ``o_scan_wait``
     - ``shm_cfg`` ``i_scan_wait``
     - 1,004.7
     - 0.0
     - 521.3
     - 1,426.8
     - 1,360
     - 1,590
   * - ``shm_bl`` ``o_s8_insert_done``
     - glue
     - 1,417.4
     - 0.0
     - 71.3
     - 1,461.3
     - 460
     - 
   * - ``shm_bl`` ``o_s8_can_insert``
     - ``shm_sketch`` ``i_s8_can_insert``
     - 1,152.0
     - 0.0
     - 307.5
     - 1,490.6
     - 940
     - 2,010
   * - ``shm_bl`` ``o_s4_listed``
     - glue
     - 1,306.6
     - 0.0
     - 137.1
     - 1,506.3
     - 690
     - 
   * - glue
     - ``shm_bl`` ``i_s4``
     - 0.0
     - 108.7
     - 1,320.1
     - 1,521.3
     - 
     - 650
   * - ``shm_age`` ``o_ctx``
     - glue
     - 1,188.8
     - 0.0
     - 81.7
     - 1,696.6
     - 960
     - 
   * - ``shm_cfg`` ``o_sw_cmd``
     - ``shm_sketch`` ``i_sw_cmd``
     - 145.5
     - 0.0
     - 1,113.3
     - 1,736.0
     - 2,090
     - 860
   * - ``shm_age`` ``o_inject``
     - glue
     - 996.4
     - 0.0
     - 213.2
     - 1,740.4
     - 1,170
     - 
   * - ``shm_cfg`` ``o_sw_cmd``
     - ``shm_bl`` ``i_sw_cmd``
     - 123.2
     - 0.0
     - 1,103.2
     - 1,755.7
     - 2,090
     - 860
   * - ``shm_cfg`` ``o_bank``
     - ``shm_age`` ``i_window_ms``
     - 105.8
     - 192.3
     - 897.6
     - 1,765.9
     - 2,180
     - 1,070
   * - ``shm_hash`` ``o_hash``
     - glue
     - 1,118.3
     - 0.0
     - 129.4
     - 1,768.1
     - 780
     - 
   * - glue
     - ``shm_hash`` ``i_wsalt``
     - 0.0
     - 302.5
     - 881.5
     - 1,768.1
     - 
     - 1,060
   * - ``shm_evt`` ``o_count``
     - ``shm_age`` ``i_evt_count``
     - 112.5
     - 0.0
     - 1,030.2
     - 1,807.3
     - 2,110
     - 840
   * - glue
     - ``shm_bl`` ``i_s8_block_ms``
     - 0.0
     - 213.2
     - 901.2
     - 1,835.6
     - 
     - 1,040
   * - glue
     - ``shm_sketch`` ``i_s8_threshold``
     - 0.0
     - 224.3
     - 858.0
     - 1,867.8
     - 
     - 970
   * - ``shm_age`` ``o_init_done``
     - ``shm_age`` ``i_hdr_accept``
     - 105.4
     - 287.7
     - 683.9
     - 1,873.0
     - 2,120
     - 1,250
   * - ``shm_cfg`` ``o_bank_cfg``
     - ``shm_age`` ``i_window_ms``
     - 101.9
     - 61.9
     - 897.6
     - 1,888.6
     - 2,130
     - 1,070
   * - ``shm_cfg`` ``o_wsalt``
     - ``shm_hash`` ``i_wsalt``
     - 100.5
     - 77.5
     - 881.5
     - 1,890.4
     - 2,090
     - 1,060
   * - ``shm_cfg`` ``o_bsalt``
     - ``shm_hash`` ``i_bsalt``
     - 138.0
     - 0.0
     - 921.8
     - 1,896.6
     - default
     - default
   * - ``shm_cfg`` ``o_bank_cfg``
     - ``shm_bl`` ``i_s8_block_ms``
     - 90.8
     - 60.1
     - 901.2
     - 1,898.0
     - 2,130
     - 1,040
   * - ``shm_age`` ``o_sw_take``
     - ``shm_cfg`` ``i_sw_take``
     - 956.9
     - 0.0
     - 86.5
     - 1,906.6
     - 1,110
     - 1,840
   * - ``shm_cfg`` ``o_bank_cfg``
     - ``shm_sketch`` ``i_s8_threshold``
     - 90.8
     - 71.1
     - 858.0
     - 1,930.2
     - 2,130
     - 970
   * - ``shm_cfg`` ``o_bank``
     - ``shm_age`` ``i_scan_interval``
     - 105.8
     - 132.8
     - 763.9
     - 1,948.0
     - 2,180
     - 1,170
   * - glue
     - ``shm_cfg`` ``i_bank_inflight``
     - 0.0
     - 356.7
     - 512.7
     - 2,080.5
     - 
     - 1,260
   * - ``shm_age`` ``o_init_done``
     - ``shm_cfg`` ``i_hdr_accept``
     - 105.4
     - 287.7
     - 474.4
     - 2,082.5
     - 2,120
     - 1,450
   * - ``shm_evt`` ``o_lost``
     - ``shm_cfg`` ``i_evt_lost``
     - 451.3
     - 0.0
     - 413.7
     - 2,106.5
     - 1,400
     - 1,550
   * - ``shm_bl`` ``o_s9_rec_valid``
     - ``shm_evt`` ``i_rec_valid``
     - 106.9
     - 0.0
     - 736.5
     - 2,106.8
     - 1,940
     - 1,010
   * - ``shm_cfg`` ``o_bsalt_gen``
     - ``shm_bl`` ``i_bsalt_gen``
     - 135.1
     - 0.0
     - 663.1
     - 2,151.9
     - 1,860
     - 1,090
   * - ``shm_cfg`` ``o_sw_pending``
     - ``shm_age`` ``i_sw_pending``
     - 103.8
     - 0.0
     - 645.8
     - 2,200.4
     - 1,870
     - 1,080
   * - ``shm_bl`` ``o_occupancy``
     - ``shm_cfg`` ``i_bl_occupancy``
     - 96.8
     - 0.0
     - 495.0
     - 2,358.2
     - default
     - default
   * - ``shm_bl`` ``o_s9_rec``
     - ``shm_cfg`` ``i_rec``
     - 107.6
     - 0.0
     - 484.1
     - 2,359.0
     - default
     - default
   * - ``shm_bl`` ``o_s9_rec_valid``
     - ``shm_cfg`` ``i_rec_valid``
     - 106.9
     - 0.0
     - 471.3
     - 2,383.7
     - 1,940
     - 1,010
   * - ``shm_bl`` ``o_s9_sw_done``
     - ``shm_cfg`` ``i_sw_done``
     - 100.6
     - 127.6
     - 277.8
     - 2,454.7
     - 1,700
     - 1,470
   * - ``shm_age`` ``o_init_done``
     - glue
     - 105.4
     - 0.0
     - 339.3
     - 2,505.3
     - 2,120
     - 
   * - ``shm_age`` ``o_ms``
     - ``shm_cfg`` ``i_ms``
     - 127.2
     - 0.0
     - 317.0
     - 2,509.9
     - default
     - default
   * - ``shm_age`` ``o_epoch``
     - ``shm_cfg`` ``i_epoch``
     - 125.4
     - 0.0
     - 295.3
     - 2,531.6
     - default
     - default
   * - ``shm_bl`` ``o_s9_sw_done``
     - ``shm_cfg`` ``i_sw_resp``
     - 100.6
     - 220.6
     - 96.9
     - 2,532.3
     - 1,700
     - 1,640
   * - ``shm_sketch`` ``o_s9_sw_done``
     - ``shm_cfg`` ``i_sw_done``
     - 99.2
     - 34.8
     - 277.8
     - 2,548.6
     - 1,640
     - 1,470
   * - ``shm_age`` ``o_init_done``
     - ``shm_cfg`` ``i_init_done``
     - 93.8
     - 0.0
     - 251.5
     - 2,604.7
     - 2,120
     - 830
   * - ``shm_age`` ``o_overdue``
     - ``shm_cfg`` ``i_overdue``
     - 256.5
     - 0.0
     - 43.4
     - 2,650.2
     - default
     - default
   * - ``shm_bl`` ``o_s9_sw_resp``
     - ``shm_cfg`` ``i_sw_resp``
     - 90.0
     - 60.6
     - 96.0
     - 2,703.7
     - 1,550
     - 1,640
   * - ``shm_sketch`` ``o_s9_sw_resp``
     - ``shm_cfg`` ``i_sw_resp``
     - 100.6
     - 26.4
     - 95.1
     - 2,727.8
     - 1,520
     - 1,640

When the budgets were derived, the longest path between units was the S8
decision that ended in the store flag of ``shm_cfg``. It ran from the S8
pipeline register through ``shm_bl``, ``shm_sketch`` and ``shm_bl`` again
into ``shm_cfg`` (``o_s8_store`` to ``i_bl_store``, 1,525.0 ps before and
391.6 ps after), so five parts shared its 1,033.4 ps of slack, and it set
the common margin.

The store flag is now formed in ``shm_cfg`` from the insert request, which
it takes from ``shm_sketch`` on the same net as ``shm_bl``, and from two
flags of ``shm_bl`` that do not depend on the request (``o_s8_hdr_store``
and ``o_s8_sw_store``). The path no longer passes through ``shm_bl`` a
second time. Its new crossing has not been through ``make pnr-paths``, so
its before, after and slack figures are not measured. Its budgets were set
by hand to those of the same net into ``shm_bl``, and the two flags keep
the defaults.

The table and the budgets were measured before ``o_mode_armed`` replaced
``o_mode_flip`` and before the store flag left the write strobe of
``shm_cfg``. The two budget entries of the renamed pair (``o_mode_armed`` of
``shm_cfg`` and ``i_mode_armed`` of ``shm_age``) keep the figures of the
pair they replace. A ``make pnr-paths`` run on the RTL before the store
flag left ``shm_bl`` gives the figures below for the changed crossings. It
also moves most other budgets, by up to 250 ps, and leaves twelve further
ports to the defaults, because the S8 loop between ``shm_bl`` and
``shm_sketch`` now sets a common margin of 0.37. Its budgets were not taken, so that every unit keeps the budgets
that its layout was measured with.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget of the run (ps)
     - Input budget of the run (ps)
   * - ``shm_bl`` ``o_s8_store``
     - ``shm_cfg`` ``i_bl_store``
     - 1,452.0
     - 0.0
     - 269.2
     - 1,230.3
     - 480
     - 2,470
   * - glue
     - ``shm_cfg`` ``i_bank_inflight``
     - 0.0
     - 369.0
     - 632.2
     - 1,948.8
     - 
     - 1,180
   * - ``shm_cfg`` ``o_mode_armed``
     - ``shm_age`` ``i_mode_armed``
     - 459.4
     - 0.0
     - 541.8
     - 1,948.8
     - 1,530
     - 1,420

The armed flag starts from ``i_bank_inflight``, which passes the same AND
into ``o_mode_armed`` as it passed into ``o_mode_flip`` before. With the
committed budgets that feed-through has 730 ps at WC (1,260 ps before and
910 ps after, each with the skew). The budgets of the run would leave it
190 ps, close to the 130 ps that the tick feed-through could not meet on
hold.

The table below lists the crossings of the meter from ``make
vol-pnr-paths``, in the same form. The largest common margin is 0.36, and
the budgets give every part a window of at least 1.32 (d + 200 ps) − 200 ps.
``shm_vol_key`` is below the keep size of the synthesis, so its paths are
counted with the glue and its ports keep the defaults.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget (ps)
     - Input budget (ps)
   * - glue
     - ``shm_vol_pol`` ``i_s8``
     - 0.0
     - 100.8
     - 1,956.9
     - 892.3
     - 
     - 240
   * - ``shm_vol_pol`` ``o_s8_outcome``
     - glue
     - 1,959.5
     - 0.0
     - 82.2
     - 922.8
     - 230
     - 
   * - ``shm_vol_pol`` ``o_s8_exceed``
     - glue
     - 1,955.7
     - 0.0
     - 69.4
     - 925.0
     - 220
     - 
   * - ``shm_vol_age`` ``o_time_step``
     - ``shm_vol_cfg`` ``i_time_step``
     - 1,518.9
     - 0.0
     - 520.9
     - 970.4
     - 890
     - 2,060
   * - ``shm_vol_pol`` ``o_s8_store``
     - ``shm_vol_cfg`` ``i_pol_store``
     - 1,543.5
     - 0.0
     - 297.4
     - 1,109.1
     - default
     - default
   * - ``shm_vol_cms`` ``o_s8_cross``
     - ``shm_vol_pol`` ``i_s8_cross``
     - 811.7
     - 0.0
     - 930.9
     - 1,207.5
     - 1,550
     - 1,400
   * - ``shm_vol_age`` ``o_window_end``
     - ``shm_vol_cfg`` ``i_window_end``
     - 1,478.8
     - 0.0
     - 245.9
     - 1,225.3
     - 730
     - 2,220
   * - ``shm_vol_age`` ``o_ms_tick``
     - ``shm_vol_cfg`` ``i_ms_tick``
     - 1,418.8
     - 0.0
     - 278.0
     - 1,253.2
     - default
     - default
   * - ``shm_vol_pol`` ``o_s8_listed``
     - ``shm_vol_cms`` ``i_s8_listed``
     - 1,571.4
     - 0.0
     - 119.3
     - 1,259.3
     - 510
     - 2,440
   * - glue
     - ``shm_vol_pol`` ``i_s8_hold_ms``
     - 0.0
     - 219.2
     - 1,470.4
     - 1,260.4
     - 
     - 640
   * - ``shm_vol_cfg`` ``o_bank_cfg``
     - ``shm_vol_pol`` ``i_s8_hold_ms``
     - 90.6
     - 59.9
     - 1,476.6
     - 1,322.9
     - 2,460
     - 640
   * - ``shm_vol_cfg`` ``o_sw_cmd``
     - ``shm_vol_pol`` ``i_sw_cmd``
     - 105.6
     - 0.0
     - 1,517.6
     - 1,326.8
     - default
     - default
   * - glue
     - ``shm_vol_cost`` ``i_s6_profiles``
     - 0.0
     - 312.8
     - 1,275.8
     - 1,361.4
     - 
     - 830
   * - glue
     - ``shm_vol_cost`` ``i_s7_profiles``
     - 0.0
     - 341.3
     - 1,236.9
     - 1,380.9
     - 
     - 880
   * - ``shm_vol_age`` ``o_scan_wait``
     - ``shm_vol_cfg`` ``i_scan_wait``
     - 988.3
     - 0.0
     - 537.0
     - 1,429.8
     - 1,120
     - 1,830
   * - ``shm_vol_cfg`` ``o_bank_cfg``
     - ``shm_vol_cost`` ``i_s6_profiles``
     - 101.6
     - 67.3
     - 1,285.6
     - 1,509.9
     - 2,460
     - 830
   * - glue
     - ``shm_vol_cms`` ``i_s8``
     - 0.0
     - 105.4
     - 1,304.2
     - 1,540.4
     - 
     - 610
   * - ``shm_vol_cfg`` ``o_bank_cfg``
     - ``shm_vol_cost`` ``i_s7_profiles``
     - 102.5
     - 75.3
     - 1,236.2
     - 1,548.0
     - 2,460
     - 880
   * - glue
     - ``shm_vol_age`` ``i_hdr_accept``
     - 0.0
     - 772.8
     - 612.7
     - 1,564.5
     - 
     - 1,430
   * - ``shm_vol_pol`` ``o_s9_rec``
     - ``shm_evt`` ``i_rec``
     - 1,111.1
     - 0.0
     - 273.7
     - 1,573.9
     - 980
     - 1,970
   * - ``shm_vol_cms`` ``o_s9_estimate``
     - ``shm_vol_pol`` ``i_s9_estimate``
     - 1,043.0
     - 0.0
     - 337.2
     - 1,573.9
     - 1,190
     - 1,760
   * - glue
     - ``shm_vol_cfg`` ``i_hdr_accept``
     - 0.0
     - 772.8
     - 496.9
     - 1,680.3
     - 
     - 1,660
   * - ``shm_evt`` ``o_count``
     - ``shm_vol_age`` ``i_evt_count``
     - 110.7
     - 0.0
     - 1,129.9
     - 1,709.4
     - 2,220
     - 730
   * - ``shm_vol_cfg`` ``o_bank``
     - ``shm_vol_age`` ``i_window_ms``
     - 107.6
     - 110.5
     - 1,020.7
     - 1,711.1
     - default
     - default
   * - ``shm_vol_cost`` ``o_s8_cost``
     - ``shm_vol_pol`` ``i_s8_costs``
     - 100.6
     - 0.0
     - 1,130.1
     - 1,719.2
     - default
     - default
   * - ``shm_vol_cfg`` ``o_psalt_gen``
     - ``shm_vol_pol`` ``i_psalt_gen``
     - 106.2
     - 0.0
     - 1,082.9
     - 1,760.9
     - default
     - default
   * - glue
     - ``shm_vol_cms`` ``i_s7_threshold``
     - 0.0
     - 336.8
     - 841.9
     - 1,771.4
     - 
     - 1,140
   * - ``shm_vol_cfg`` ``o_bank``
     - ``shm_vol_age`` ``i_scan_interval``
     - 107.6
     - 110.5
     - 943.8
     - 1,788.0
     - default
     - default
   * - ``shm_vol_age`` ``o_init_done``
     - ``shm_vol_age`` ``i_hdr_accept``
     - 106.7
     - 320.6
     - 730.7
     - 1,792.0
     - 2,210
     - 1,430
   * - ``shm_vol_age`` ``o_inject``
     - glue
     - 946.9
     - 0.0
     - 212.0
     - 1,792.5
     - 920
     - 
   * - ``shm_vol_cms`` ``o_s9_sw_resp``
     - ``shm_vol_cfg`` ``i_cms_sw_resp``
     - 1,072.1
     - 0.0
     - 72.2
     - 1,806.5
     - default
     - default
   * - ``shm_vol_age`` ``o_ctx``
     - glue
     - 1,071.9
     - 0.0
     - 188.4
     - 1,809.7
     - 830
     - 
   * - glue
     - ``shm_vol_cfg`` ``i_bank_inflight``
     - 0.0
     - 385.7
     - 724.6
     - 1,839.7
     - 
     - 1,190
   * - ``shm_vol_cfg`` ``o_mode_armed``
     - ``shm_vol_age`` ``i_mode_armed``
     - 595.8
     - 0.0
     - 514.5
     - 1,839.7
     - 1,360
     - 1,590
   * - ``shm_vol_age`` ``o_sw_take``
     - ``shm_vol_cfg`` ``i_sw_take``
     - 901.6
     - 0.0
     - 87.6
     - 1,960.7
     - 880
     - 2,070
   * - glue
     - ``shm_vol_pol`` ``i_s8_detect_profile``
     - 0.0
     - 206.8
     - 734.9
     - 2,008.4
     - 
     - 1,080
   * - ``shm_vol_cfg`` ``o_wsalt``
     - ``shm_vol_hash`` ``i_wsalt``
     - 100.5
     - 76.6
     - 771.5
     - 2,009.0
     - default
     - default
   * - ``shm_vol_age`` ``o_init_done``
     - ``shm_vol_cfg`` ``i_hdr_accept``
     - 106.7
     - 320.6
     - 496.9
     - 2,025.8
     - 2,210
     - 1,660
   * - ``shm_evt`` ``o_lost``
     - ``shm_vol_cfg`` ``i_evt_lost``
     - 468.5
     - 0.0
     - 447.0
     - 2,075.2
     - 1,400
     - 1,550
   * - ``shm_vol_pol`` ``o_s9_rec_valid``
     - ``shm_evt`` ``i_rec_valid``
     - 103.0
     - 0.0
     - 781.0
     - 2,077.2
     - 2,000
     - 950
   * - ``shm_vol_cfg`` ``o_psalt``
     - ``shm_vol_hash`` ``i_psalt``
     - 105.6
     - 0.0
     - 753.7
     - 2,090.7
     - default
     - default
   * - glue
     - ``shm_vol_cfg`` ``i_verdict_action``
     - 0.0
     - 374.6
     - 476.4
     - 2,105.5
     - 
     - 1,410
   * - ``shm_vol_cfg`` ``o_sw_pending``
     - ``shm_vol_age`` ``i_sw_pending``
     - 100.7
     - 0.0
     - 706.8
     - 2,142.5
     - 1,930
     - 1,020
   * - ``shm_vol_pol`` ``o_occupancy``
     - ``shm_vol_cfg`` ``i_occupancy``
     - 95.5
     - 0.0
     - 546.3
     - 2,308.2
     - default
     - default
   * - ``shm_vol_pol`` ``o_s9_refuse``
     - ``shm_vol_cfg`` ``i_refuse``
     - 106.2
     - 0.0
     - 480.8
     - 2,363.1
     - default
     - default
   * - ``shm_vol_pol`` ``o_s9_rec``
     - ``shm_vol_cfg`` ``i_rec``
     - 131.0
     - 0.0
     - 458.8
     - 2,366.0
     - 980
     - 1,970
   * - ``shm_vol_pol`` ``o_s9_rec_valid``
     - ``shm_vol_cfg`` ``i_rec_valid``
     - 103.4
     - 0.0
     - 437.8
     - 2,408.7
     - 2,000
     - 950
   * - ``shm_vol_age`` ``o_epoch``
     - ``shm_vol_cfg`` ``i_epoch``
     - 123.3
     - 0.0
     - 395.6
     - 2,433.8
     - default
     - default
   * - ``shm_vol_cfg`` ``o_sw_cmd``
     - ``shm_vol_cms`` ``i_sw_cmd``
     - 107.1
     - 0.0
     - 400.7
     - 2,442.2
     - default
     - default
   * - ``shm_vol_age`` ``o_init_done``
     - glue
     - 106.7
     - 0.0
     - 382.5
     - 2,460.8
     - 2,210
     - 
   * - ``shm_vol_age`` ``o_overdue``
     - ``shm_vol_cfg`` ``i_overdue``
     - 328.7
     - 0.0
     - 68.0
     - 2,553.3
     - default
     - default
   * - ``shm_vol_age`` ``o_init_done``
     - ``shm_vol_cfg`` ``i_init_done``
     - 94.8
     - 0.0
     - 280.6
     - 2,574.6
     - 2,210
     - 740
   * - ``shm_vol_cms`` ``o_s9_sw_done``
     - ``shm_vol_cfg`` ``i_cms_sw_done``
     - 99.3
     - 0.0
     - 274.0
     - 2,587.1
     - default
     - default
   * - ``shm_vol_pol`` ``o_s9_sw_done``
     - ``shm_vol_cfg`` ``i_pol_sw_done``
     - 106.9
     - 0.0
     - 230.7
     - 2,624.3
     - default
     - default
   * - ``shm_vol_pol`` ``o_s9_sw_resp``
     - ``shm_vol_cfg`` ``i_pol_sw_resp``
     - 100.7
     - 0.0
     - 73.0
     - 2,776.3
     - default
     - default

The S8 decision of ``shm_vol_pol`` runs from the S8 pipeline register
through the unit into the outcome and exceed flags of the top, 1,960 ps
before placement, so its ports are budgeted even though the glue on either
side is short. Without budgets the defaults would leave the unit 1,700 ps.

Pass criteria
~~~~~~~~~~~~~

``make pnr`` fails a unit when any of the following holds:

- a signal net has pins but no wire,
- the router reports a DRC violation,
- the worst setup or hold slack is negative at WC or at BC,
- a report is missing, or a line of it cannot be parsed.

Results
~~~~~~~

The figures are read by ``syn/pnr_check.py`` from the final reports of
``make pnr UNIT=<unit>``, per corner, with the budgets of
``syn/pnr_budgets.tcl`` and the clock uncertainty of ``syn/pnr.sdc``, so every
slack below has the uncertainty taken off. The layouts of ``shm_age``,
``shm_key`` and ``shm_hash`` were made from commit 4285d9b and that of
``shm_evt`` from commit b9fe602, whose RTL of these units is that of the
present tree. A run of ``make pnr`` at commit b9fe602 on an 8-core machine
gave the same figures for ``shm_age``, ``shm_key`` and ``shm_hash``, and the
``shm_evt`` row below, whose peak memory and clock latency that run did not
keep. ``shm_cfg`` was laid out from commit 3eab00f and ``shm_bl`` from commit
3eab00f, on their present RTL. ``shm_sketch`` has no finished layout of its present
RTL (see Known misses). Slack is
worst / total in picoseconds. Peak memory is the largest figure that the
flow logged for any of its steps. The last column is the clock latency of
the reference pin less the median latency of the unit's flops at WC
(``7_clock_latency.rpt``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Attempt
     - Result
     - Standard cells
     - Area (µm²)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Router DRC
     - Unrouted nets
     - Peak memory (GB)
     - Reference less median (ps)
   * - ``shm_bl``
     - second with the uncertainty, at 3eab00f
     - miss
     - 49,418 with 8 macros
     - 28,156.5 with the macros
     - −11.2 / −11.2
     - +84.4 / 0
     - +223.8 / 0
     - +17.6 / 0
     - 0
     - 0
     - 21.7
     - +14.4
   * - ``shm_evt``
     - first on its present RTL
     - pass
     - 36,702
     - 5,796
     - +62.8 / 0
     - +82.3 / 0
     - +266.0 / 0
     - +17.1 / 0
     - 0
     - 0
     - not kept
     - not kept
   * - ``shm_age``
     - first
     - pass
     - 3,821
     - 437
     - +7.1 / 0
     - +50.2 / 0
     - +135.7 / 0
     - +3.2 / 0
     - 0
     - 0
     - 3.2
     - +3.0
   * - ``shm_cfg``
     - first on its present RTL, at 3eab00f
     - pass
     - 12,298
     - 1,571
     - +110.8 / 0
     - +53.7 / 0
     - +333.6 / 0
     - +15.1 / 0
     - 0
     - 0
     - 5.2
     - −1.9
   * - ``shm_key``
     - first
     - pass
     - 3,599
     - 407
     - +1,046.8 / 0
     - +105.6 / 0
     - +1,426.7 / 0
     - +64.7 / 0
     - 0
     - 0
     - 2.3
     - no clock
   * - ``shm_hash``
     - first
     - pass
     - 8,341
     - 846
     - +124.5 / 0
     - +228.5 / 0
     - +622.7 / 0
     - +125.1 / 0
     - 0
     - 0
     - 2.3
     - no clock

The worst setup path of ``shm_age`` at WC and its worst hold path at BC are
both the feed-through from ``i_hdr_accept`` to ``o_scan_wait``. The worst
setup path of ``shm_cfg`` runs from ``i_window_end`` into the window-salt
bank registers, and its worst hold path at BC from ``i_hdr_accept`` into a
counter. ``shm_key`` and ``shm_hash`` are timed port to port.

The meter's units are measured by ``make vol-pnr UNIT=<unit>`` at full size,
in the same form and from the same commit, except ``shm_vol_cfg``, which was
laid out from a later commit whose only change to its flow is the hold
repair described below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Attempt
     - Result
     - Standard cells
     - Area (µm²)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Router DRC
     - Unrouted nets
     - Peak memory (GB)
     - Reference less median (ps)
   * - ``shm_vol_age``
     - first
     - pass
     - 5,681
     - 650
     - +42.1 / 0
     - +49.3 / 0
     - +179.9 / 0
     - +13.5 / 0
     - 0
     - 0
     - 3.2
     - +6.5
   * - ``shm_vol_cfg``
     - second
     - pass
     - 22,895
     - 2,925
     - +61.8 / 0
     - +43.9 / 0
     - +190.1 / 0
     - +11.1 / 0
     - 0
     - 0
     - 7.6
     - +5.6
   * - ``shm_vol_cost``
     - first
     - pass
     - 33,750
     - 3,828
     - +551.8 / 0
     - +66.1 / 0
     - +1,358.2 / 0
     - +8.7 / 0
     - 0
     - 0
     - 10.7
     - +9.7
   * - ``shm_vol_key``
     - first
     - pass
     - 1,265
     - 85
     - +1,216.1 / 0
     - +78.7 / 0
     - +1,501.9 / 0
     - +53.9 / 0
     - 0
     - 0
     - 1.4
     - no clock
   * - ``shm_vol_hash``
     - first
     - pass
     - 6,074
     - 642
     - +491.1 / 0
     - +200.4 / 0
     - +1,155.2 / 0
     - +112.8 / 0
     - 0
     - 0
     - 4.4
     - no clock

The worst setup path of ``shm_bl`` at WC is the S4 lookup from ``i_s4`` to
``o_s4_listed``, whose budgets leave it 1,496 ps (700 ps before it and 740 ps
after it, each with the skew, and the uncertainty), and it took 1,507 ps: the
set compares of the forwarding, the row select, then the key and expiry
compares of the four ways. The feed-through from ``i_s8_insert_req`` to
``o_s8_store`` that the unit's first layout missed is gone from this RTL.
The RTL has since formed the listed flag on each row that the forwarding can
pick, so the set compares only select it, and ``shm_bl`` has not been laid
out on that RTL. Its detailed route took 4 hours 36 minutes at 21.7 GB, on a
machine shared with other layouts and test runs.

The sketch's established level, a third of the threshold, is registered from
``i_s7_threshold`` with the S8 row, so the threshold port reaches the insert
request only through the crossing compare. ``i_s7_threshold`` has no budget
and keeps the default input delay of 600 ps, more than the bank register and
the select of the glue take before placement.

The worst setup path of ``shm_vol_cost`` at WC runs from ``i_s7_now`` into an
S8 cost register, and its worst hold path at BC from an S8 cost register to
its output. In ``shm_vol_age`` the worst setup path is the feed-through from
``i_hdr_accept`` to ``o_scan_wait`` and the worst hold path runs from
``i_time_ns`` into the time base.

In its first layout with the uncertainty, ``shm_vol_cfg`` stopped in clock
tree synthesis. The register outputs of its two configuration banks
(``o_bank_cfg``) each need about 70 ps at BC, the skew of their minimum
output delay and the hold uncertainty, and hold repair stopped with
``RSZ-0060`` at its limit of 20% new buffers after 3,636 hold buffers. The
config therefore skips the repair step of clock tree synthesis for this unit
and runs the same repair from ``syn/pnr_cts_repair.tcl`` with a limit of 50%,
followed by detailed placement. The second layout inserted 4,680 hold
buffers there.

Known misses
~~~~~~~~~~~~

The units below have no passing layout on their present RTL with the
present constraint and budgets.

.. list-table::
   :header-rows: 1

   * - Unit
     - State
   * - ``shm_bl``
     - missed setup at WC by 11.2 ps on the S4 lookup (see above), on the
       RTL before the listed flag was formed on each forwarded row, and not
       laid out again since
   * - ``shm_sketch``
     - missed setup at WC by 66.9 ps after global route, from commit
       f1fd48b, whose RTL of the unit is the present one, on the feed-through
       from ``i_s8_listed`` to ``o_s8_insert_req``. Its budgets leave that
       path 210 ps (1,800 ps before it and 940 ps after it, with the
       uncertainty), and it took 277 ps, of which 131 ps in the port wires and
       buffers and 56 ps in the last AO21, which drives the output
       net. The path holds none of the logic of the replacement rule. Before
       placement, the S8 loop of this RTL has +1,325.1 ps, against +1,312.1
       ps before the mend (``make synth``). The detailed route, which needs
       17 GB, was not run, because the machine's memory went to ``shm_bl``
       first
   * - ``shm_vol_pol``
     - missed setup at WC by 450.9 ps after global route on the S4 lookup
       from ``i_s4`` to ``o_s4_listed``, from commit 3eab00f. The path runs
       from a stage register of the top through the set compares of the
       forwarding, the row select, the key compare and the expiry compare of
       the four ways to the read flag of the next stage in the top. Its
       ports have no budget and keep the default delays, which leave it
       1,650 ps, and it took 2,101 ps. The RTL has since formed the listed
       flag on each row that the forwarding can pick, as ``shm_bl`` does,
       and the unit has not been laid out on that RTL
   * - ``shm_vol_cms``
     - reached detailed route from commit 3eab00f with setup at WC +21.0 ps
       after global route, and was stopped there for memory
   * - ``shm_evt`` of the meter
     - the same module with the same parameters as the scan detector's, not
       laid out for the meter

Limits
~~~~~~

The glue of the top has no layout. Its logic between two units is timed
only before placement, by ``make pnr-paths`` and ``make synth``, and the
budgets give it its delay before placement with the common margin. A chip
input that passes glue logic before a unit port keeps the 600 ps default
although it arrives later. The descriptor valid reaches ``i_hdr_accept`` of
``shm_age`` and ``shm_cfg`` after 235 ps of glue, or 835 ps after the edge.

The budgets rest on delays before placement. A net of high fanout, such as
the write enables of ``shm_cfg``, is buffered only in the layout, so its
part can take much more than its share.

A unit on the middle of a path carries the skew at both of its ports, once
more than the path has. Its budgets make up for it on setup. On hold, a path
from an input straight to an output must take at least 70 ps, the skew and
the hold uncertainty.

The macro libraries have a single corner, which is used at both WC and BC.
At BC, OpenSTA warns (STA-1111) that the arcs of the XOR, XNOR and
half-adder cells in the FF library of the simple cells do not match those
of the SS library, so BC figures of paths through these cells rest on
mismatched arcs.

SYN-cookie proxy, whole block and layout
----------------------------------------

Whole block
~~~~~~~~~~~

``make syn-synth`` synthesizes ``shm_syn_top`` at full size from the files of
``rtl/shm_syn.f`` with ``syn/synth.tcl`` and times it with ``syn/sta.tcl``
and ``syn/shm.sdc``, as ``make synth`` does for the scan detector. The
Liberty views of ``fakeram7_256x256`` and ``fakeregfile_64x64`` are the
black boxes, results go to ``build/syn_synth``, and the target fails on the
same conditions as ``make synth``. ``SYN_SYN_DEFINES`` can name a size
define, but the figures below are those of the full size. They were
measured by ``make synth`` (its ``make syn-synth`` step) at commit 09a777c,
whose proxy RTL is that of the present tree, and include the 50 ps setup uncertainty of ``syn/shm.sdc``. Yosys took 21
minutes on an 8-core machine shared with layouts, and its peak memory was
1.4 GB,
so the whole block fits this machine at full size.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock
     - 3,000 ps
   * - cells (including macros)
     - 364,446
   * - macros
     - 101 (64 ``fakeram7_256x256`` for the four sub-tables of the flow
       table, 32 ``fakeregfile_64x64`` for the event FIFO and 5 for the
       tuple side buffer)
   * - area
     - 232,795.5 µm²
   * - worst negative slack (setup)
     - 0.0 ps (no failing endpoint)
   * - worst slack
     - +165.8 ps
   * - worst slack between registers
     - +598.4 ps
   * - total negative slack (setup)
     - 0.0 ps

.. list-table::
   :header-rows: 1

   * - Slack
     - Path
   * - +165.8 ps
     - ``i_time_ns`` through the millisecond compare of the time base in
       ``shm_syn_age``, the slot boundary and the carry of the slot counter
       into ``slot_r``, within the 2,350 ps that the input delay and the
       uncertainty leave
   * - +223.5 ps
     - ``i_time_ns`` through the same millisecond tick into a counter of
       ``shm_syn_cfg_count``
   * - +598.4 ps
     - the S21 write set of a flow sub-table (``u_flow.g_subtable[2].u_table``)
       through the S19 forward select into the S20 offset register of the
       flow table's pipe unit, the worst path between registers

The rows come from the summary of the run, whose ten worst endpoints all
start at ``i_time_ns``.

Paths between units
~~~~~~~~~~~~~~~~~~~

``make syn-pnr-paths`` derives the budgets of the proxy's paths between
units in the same way as ``make pnr-paths``, from the flow's synthesis of
``shm_syn_top`` with every unit kept as a module of its own. That synthesis
reads the proxy at its layout size (``SHM_SYN_SIZE_LAYOUT``, 256 sets per
sub-table), which changes only the number of sets. The units are ``shm_syn_class``,
``shm_syn_sip``, ``shm_syn_flow``, ``shm_evt``, ``shm_syn_age`` and
``shm_syn_cfg``. ``shm_syn_decide`` sits inside the commit stage of
``shm_syn_flow`` and is part of that unit here. ``shm_syn_cfg`` is one unit
here as well, and its parts keep its budgets (see Configuration unit below).
No port is named to take a budget whatever its figures, and the largest
common margin is 0.50.

The crossings with the least slack before placement are the time step and
scan wait flags of ``shm_syn_age`` into ``shm_syn_cfg``, the timeouts that
the active bank of ``shm_syn_cfg`` gives through the glue to the expiry sums
of the flow table, and the input ready logic of the top into
``shm_syn_age``. The table below lists every crossing between two units and
every crossing with the glue that has a budget, with the columns of the
scan detector's table.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget (ps)
     - Input budget (ps)
   * - ``shm_syn_age`` ``o_time_step``
     - ``shm_syn_cfg`` ``i_time_step``
     - 1,317.7
     - 0.0
     - 611.1
     - 1,065.5
     - 1,070
     - 1,880
   * - glue
     - ``shm_syn_flow`` ``i_idle_ms``
     - 0.0
     - 255.9
     - 1,484.9
     - 1,209.3
     - 
     - 580
   * - glue
     - ``shm_syn_age`` ``i_desc_ready``
     - 0.0
     - 788.9
     - 938.8
     - 1,222.3
     - 
     - 1,300
   * - ``shm_syn_age`` ``o_scan_wait``
     - ``shm_syn_cfg`` ``i_scan_wait``
     - 1,081.0
     - 0.0
     - 646.7
     - 1,222.3
     - 1,090
     - 1,860
   * - glue
     - ``shm_syn_flow`` ``i_close_ms``
     - 0.0
     - 227.8
     - 1,499.5
     - 1,242.6
     - 
     - 560
   * - ``shm_syn_cfg`` ``o_banks``
     - ``shm_syn_flow`` ``i_close_ms``
     - 101.3
     - 73.8
     - 1,499.5
     - 1,301.5
     - 2,590
     - 560
   * - glue
     - ``shm_syn_flow`` ``i_handshake_ms``
     - 0.0
     - 264.0
     - 1,384.8
     - 1,303.7
     - 
     - 660
   * - ``shm_syn_cfg`` ``o_key``
     - ``shm_syn_sip`` ``i_key``
     - 100.6
     - 0.0
     - 1,542.5
     - 1,307.0
     - default
     - default
   * - ``shm_syn_cfg`` ``o_banks``
     - ``shm_syn_flow`` ``i_idle_ms``
     - 101.3
     - 59.8
     - 1,484.9
     - 1,316.1
     - 2,590
     - 580
   * - ``shm_syn_class`` ``o_msg``
     - ``shm_syn_sip`` ``i_msg``
     - 129.1
     - 0.0
     - 1,482.3
     - 1,362.3
     - default
     - default
   * - ``shm_evt`` ``o_count``
     - ``shm_syn_age`` ``i_evt_count``
     - 104.6
     - 0.0
     - 1,470.4
     - 1,375.0
     - 2,540
     - 410
   * - ``shm_syn_cfg`` ``o_banks``
     - ``shm_syn_flow`` ``i_handshake_ms``
     - 100.2
     - 65.1
     - 1,384.8
     - 1,410.5
     - 2,590
     - 660
   * - ``shm_syn_age`` ``o_hdr_accept``
     - ``shm_syn_cfg`` ``i_hdr_accept``
     - 828.9
     - 0.0
     - 660.5
     - 1,469.1
     - 1,280
     - 1,670
   * - glue
     - ``shm_syn_class`` ``i_services``
     - 0.0
     - 330.0
     - 1,153.0
     - 1,469.6
     - 
     - 880
   * - ``shm_syn_age`` ``o_hdr_accept``
     - glue
     - 828.9
     - 0.0
     - 531.9
     - 1,597.7
     - 1,280
     - 
   * - ``shm_syn_cfg`` ``o_scan_interval``
     - ``shm_syn_age`` ``i_scan_interval``
     - 514.2
     - 0.0
     - 821.5
     - 1,614.3
     - 1,700
     - 1,250
   * - ``shm_syn_cfg`` ``o_banks``
     - ``shm_syn_class`` ``i_services``
     - 90.6
     - 66.5
     - 1,153.0
     - 1,640.1
     - 2,590
     - 880
   * - ``shm_syn_age`` ``o_item_valid``
     - glue
     - 1,042.9
     - 0.0
     - 193.3
     - 1,716.0
     - 790
     - 
   * - ``shm_syn_age`` ``o_ctx``
     - glue
     - 1,139.8
     - 0.0
     - 75.1
     - 1,740.3
     - 620
     - 
   * - glue
     - ``shm_syn_class`` ``i_port_inside``
     - 0.0
     - 300.3
     - 895.4
     - 1,754.2
     - 
     - 1,040
   * - ``shm_syn_cfg`` ``o_slot_sec``
     - ``shm_syn_age`` ``i_slot_sec``
     - 578.1
     - 0.0
     - 611.6
     - 1,770.6
     - 1,500
     - 1,450
   * - ``shm_syn_age`` ``o_grace``
     - ``shm_syn_cfg`` ``i_grace``
     - 837.0
     - 0.0
     - 287.8
     - 1,825.2
     - default
     - default
   * - ``shm_syn_age`` ``o_init_done``
     - ``shm_syn_age`` ``i_desc_ready``
     - 105.7
     - 120.0
     - 938.8
     - 1,844.3
     - 2,280
     - 1,300
   * - ``shm_evt`` ``o_lost``
     - ``shm_syn_cfg`` ``i_evt_lost``
     - 439.4
     - 0.0
     - 648.8
     - 1,861.8
     - 1,560
     - 1,390
   * - ``shm_syn_flow`` ``o_rec_valid``
     - ``shm_evt`` ``i_rec_valid``
     - 103.3
     - 0.0
     - 975.4
     - 1,871.4
     - 2,170
     - 780
   * - ``shm_syn_age`` ``o_sw_taken``
     - ``shm_syn_cfg`` ``i_sw_taken``
     - 954.8
     - 0.0
     - 84.7
     - 1,916.2
     - 770
     - 2,180
   * - glue
     - ``shm_syn_cfg`` ``i_verdict_valid``
     - 0.0
     - 341.8
     - 660.9
     - 1,947.3
     - 
     - 1,240
   * - ``shm_syn_cfg`` ``o_sw_pending``
     - ``shm_syn_age`` ``i_sw_pending``
     - 101.7
     - 0.0
     - 871.8
     - 1,976.5
     - 2,100
     - 850
   * - ``shm_syn_sip`` ``o_flow_hash``
     - ``shm_syn_flow`` ``i_flow_hash``
     - 93.8
     - 0.0
     - 826.6
     - 2,030.5
     - default
     - default
   * - glue
     - ``shm_syn_class`` ``i_mss_table``
     - 0.0
     - 308.3
     - 570.2
     - 2,074.1
     - 
     - 1,280
   * - ``shm_syn_cfg`` ``o_grace_start``
     - ``shm_syn_age`` ``i_grace_start``
     - 691.1
     - 0.0
     - 155.7
     - 2,103.3
     - 1,020
     - 1,930
   * - glue
     - ``shm_syn_cfg`` ``i_bank_inflight``
     - 0.0
     - 372.4
     - 474.4
     - 2,103.3
     - 
     - 1,330
   * - ``shm_syn_flow`` ``o_decision``
     - ``shm_syn_cfg`` ``i_decision``
     - 109.7
     - 0.0
     - 657.7
     - 2,190.0
     - default
     - default
   * - ``shm_syn_flow`` ``o_rec``
     - ``shm_syn_cfg`` ``i_rec``
     - 106.3
     - 0.0
     - 655.6
     - 2,191.6
     - default
     - default
   * - ``shm_syn_flow`` ``o_rec_valid``
     - ``shm_syn_cfg`` ``i_rec_valid``
     - 112.2
     - 0.0
     - 654.0
     - 2,192.7
     - 2,170
     - 780
   * - ``shm_syn_cfg`` ``o_banks``
     - ``shm_syn_class`` ``i_mss_table``
     - 90.5
     - 73.4
     - 570.2
     - 2,219.7
     - 2,590
     - 1,280
   * - ``shm_syn_flow`` ``o_refused``
     - ``shm_syn_cfg`` ``i_refused``
     - 106.2
     - 0.0
     - 590.1
     - 2,253.7
     - default
     - default
   * - ``shm_syn_age`` ``o_slot``
     - ``shm_syn_cfg`` ``i_slot``
     - 125.8
     - 0.0
     - 482.4
     - 2,344.5
     - default
     - default
   * - ``shm_syn_class`` ``o_hash_needed``
     - ``shm_syn_sip`` ``i_valid``
     - 130.9
     - 109.9
     - 326.1
     - 2,383.2
     - default
     - default
   * - ``shm_syn_flow`` ``o_occupancy_dec``
     - ``shm_syn_cfg`` ``i_occupancy_dec``
     - 104.0
     - 0.0
     - 455.5
     - 2,390.6
     - default
     - default
   * - ``shm_syn_flow`` ``o_rec_tuple``
     - ``shm_evt`` ``i_rec``
     - 132.3
     - 234.5
     - 188.2
     - 2,403.6
     - 1,730
     - 1,650
   * - ``shm_syn_class`` ``o_valid``
     - ``shm_syn_sip`` ``i_valid``
     - 102.6
     - 111.6
     - 326.1
     - 2,409.7
     - default
     - default
   * - ``shm_syn_flow`` ``o_occupancy_inc``
     - ``shm_syn_cfg`` ``i_occupancy_inc``
     - 101.8
     - 0.0
     - 436.8
     - 2,411.4
     - default
     - default
   * - ``shm_syn_age`` ``o_ms``
     - ``shm_syn_cfg`` ``i_ms``
     - 127.1
     - 0.0
     - 344.3
     - 2,485.1
     - default
     - default
   * - ``shm_syn_age`` ``o_init_done``
     - ``shm_syn_cfg`` ``i_init_done``
     - 94.0
     - 0.0
     - 319.2
     - 2,536.8
     - 2,280
     - 670
   * - ``shm_syn_age`` ``o_clear_running``
     - ``shm_syn_cfg`` ``i_clear_running``
     - 127.2
     - 0.0
     - 274.4
     - 2,548.4
     - default
     - default
   * - ``shm_syn_sip`` ``o_mac``
     - ``shm_syn_flow`` ``i_mac``
     - 103.9
     - 0.0
     - 232.8
     - 2,614.4
     - default
     - default
   * - ``shm_syn_class`` ``o_mac_needed``
     - ``shm_syn_sip`` ``i_mac_valid``
     - 130.9
     - 32.9
     - 165.0
     - 2,621.2
     - default
     - default
   * - ``shm_syn_flow`` ``o_sw_done``
     - ``shm_syn_cfg`` ``i_sw_done``
     - 105.8
     - 0.0
     - 203.4
     - 2,652.4
     - default
     - default
   * - ``shm_syn_cfg`` ``o_sw_cmd``
     - ``shm_syn_class`` ``i_sw``
     - 102.0
     - 0.0
     - 126.3
     - 2,723.0
     - default
     - default
   * - ``shm_syn_flow`` ``o_sw_resp``
     - ``shm_syn_cfg`` ``i_sw_resp``
     - 100.5
     - 0.0
     - 95.5
     - 2,753.9
     - default
     - default
   * - ``shm_syn_cfg`` ``o_grace_ms``
     - ``shm_syn_age`` ``i_grace_ms``
     - 103.7
     - 0.0
     - 80.4
     - 2,766.5
     - default
     - default
   * - ``shm_syn_cfg`` ``o_clear_req``
     - ``shm_syn_age`` ``i_clear_req``
     - 100.6
     - 0.0
     - 68.7
     - 2,780.7
     - default
     - default

SipHash engine
^^^^^^^^^^^^^^

``shm_syn_sip`` is laid out as its four runs of rounds (see Layout below),
and ``make syn-pnr-paths-sip`` derives the budgets between them as ``make
syn-pnr-paths`` does, from the flow's synthesis of ``shm_syn_sip`` with each
run kept as a module of its own. The runs are named by their layout aliases.
Every crossing leaves a lane register of the driving run, so the driving
side is only the clock-to-output delay and the wire, below the 300 ps
threshold, and no run is too long to fit between the defaults of its ports.
No port of ``shm_syn_sip`` has a budget at the block level either. Every
port of the runs therefore keeps the defaults, and ``syn/pnr_budgets.tcl``
has no entry for them.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget (ps)
     - Input budget (ps)
   * - ``shm_syn_sip_second`` ``o_result``
     - ``shm_syn_sip_flow`` ``i_lanes``
     - 148.1
     - 0.0
     - 1,437.8
     - 1,381.5
     - default
     - default
   * - ``shm_syn_sip_second`` ``o_result``
     - ``shm_syn_sip_mac`` ``i_lanes``
     - 150.7
     - 0.0
     - 1,408.6
     - 1,401.2
     - default
     - default
   * - ``shm_syn_sip_first`` ``o_result``
     - ``shm_syn_sip_second`` ``i_lanes``
     - 139.8
     - 0.0
     - 1,309.6
     - 1,514.7
     - default
     - default

Configuration unit
^^^^^^^^^^^^^^^^^^

``shm_syn_cfg`` is laid out as its six parts (see Layout below), and ``make
syn-pnr-paths-cfg`` derives the budgets between them from the flow's
synthesis of ``shm_syn_cfg`` with each part kept as a module of its own.
The size threshold of that synthesis is 10, because the slave comes to only
239 cells. The parts are named by their layout names. The ports of
``shm_syn_cfg`` keep the budgets of ``syn/shm_syn_cfg`` in
``syn/pnr_budgets.tcl``, so the paths tool times them from those figures,
and every port of a part on the net of such a port takes that figure
exactly. A port of ``shm_syn_cfg`` without a budget stands at the default,
and a part output on it that also drives another part only has to meet the
default. The other crossings share what is left, and the largest common
margin is 0.63.

The slave passes the addresses, the write data and the strobes through
unchanged, so ``shm_syn_cfg_regs`` and ``shm_syn_cfg_ctrl`` take them from
the ports of ``shm_syn_cfg``. A register read then runs from the port
through the read multiplexer of ``shm_syn_cfg_regs`` into the slave's read
data register, crosses one boundary between parts and keeps the defaults
of both. The commit stage is decoded in
``shm_syn_cfg_regs``, so the path from a register write to the staging
registers of the commit halves also crosses one boundary.

The two halves each have an ``o_apply`` that drives nothing, because
``shm_syn_cfg_ctrl`` forms the apply itself. Its path from ``i_apply_ok``
has no end inside ``shm_syn_cfg``, so the paths tool gives it no budget,
and it has a budget of 0 set by hand, which times it to the end of the
cycle.

The table lists every crossing that has a budget on either side, with the
columns of the scan detector's table. Every other crossing between the
parts has a slack of at least 1,423.0 ps before placement.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget (ps)
     - Input budget (ps)
   * - ``shm_syn_cfg_bank_low`` ``o_sel``
     - ``shm_syn_cfg_ctrl`` ``i_active_bank``
     - 110.3
     - 0.0
     - 2,171.7
     - 680.7
     - 2,630
     - 320
   * - ``shm_syn_cfg_bank_low`` ``o_bank``
     - ``shm_syn_cfg_ctrl`` ``i_bank_scan_interval``
     - 101.3
     - 0.0
     - 1,757.3
     - 1,102.8
     - 2,590
     - default
   * - ``shm_syn_cfg_ctrl`` ``o_apply_ok``
     - ``shm_syn_cfg_bank_low`` ``i_apply_ok``
     - 1,449.6
     - 0.0
     - 280.9
     - 1,219.5
     - 910
     - 2,040
   * - ``shm_syn_cfg_ctrl`` ``o_apply_ok``
     - ``shm_syn_cfg_bank_high`` ``i_apply_ok``
     - 1,449.6
     - 0.0
     - 273.2
     - 1,227.2
     - 910
     - 2,040
   * - ``shm_syn_cfg_regs`` ``o_write_commit``
     - ``shm_syn_cfg_ctrl`` ``i_write_commit``
     - 1,266.1
     - 0.0
     - 423.8
     - 1,260.0
     - 960
     - 1,990
   * - ``shm_syn_cfg_bank_high`` ``o_bank``
     - ``shm_syn_cfg_ctrl`` ``i_bank_slot_sec``
     - 101.3
     - 0.0
     - 1,556.2
     - 1,302.8
     - 2,590
     - default
   * - ``shm_syn_cfg_regs`` ``o_write_commit``
     - ``shm_syn_cfg_bank_low`` ``i_stage``
     - 1,266.1
     - 0.0
     - 289.6
     - 1,394.2
     - 960
     - 1,990
   * - ``shm_syn_cfg_regs`` ``o_write_commit``
     - ``shm_syn_cfg_bank_high`` ``i_stage``
     - 1,266.1
     - 0.0
     - 276.3
     - 1,407.6
     - 960
     - 1,990
   * - ``shm_axil_slave`` ``o_wr_req``
     - ``shm_syn_cfg_regs`` ``i_write_req``
     - 707.7
     - 0.0
     - 701.2
     - 1,541.0
     - 1,700
     - 1,250
   * - ``shm_syn_cfg_bank_low`` ``o_pending``
     - ``shm_syn_cfg_ctrl`` ``i_commit_pending``
     - 113.9
     - 0.0
     - 1,055.2
     - 1,780.8
     - 2,030
     - 920
   * - ``shm_syn_cfg_ctrl`` ``o_op_busy``
     - ``shm_syn_cfg_regs`` ``i_op_busy``
     - 94.0
     - 0.0
     - 867.9
     - 1,988.0
     - 2,160
     - 790
   * - ``shm_syn_cfg_bank_low`` ``o_pending``
     - ``shm_syn_cfg_regs`` ``i_commit_pending``
     - 100.6
     - 0.0
     - 714.0
     - 2,135.4
     - 2,030
     - 920
   * - ``shm_syn_cfg_bank_high`` ``o_bank``
     - ``shm_syn_cfg_ctrl`` ``i_bank_services``
     - 101.3
     - 0.0
     - 571.4
     - 2,277.3
     - 2,590
     - default
   * - ``shm_syn_cfg_bank_low`` ``o_bank``
     - ``shm_syn_cfg_ctrl`` ``i_bank_services``
     - 89.5
     - 0.0
     - 525.6
     - 2,334.9
     - 2,590
     - default
   * - ``shm_syn_cfg_bank_low`` ``o_sel``
     - ``shm_syn_cfg_regs`` ``i_bank``
     - 97.6
     - 0.0
     - 220.8
     - 2,631.6
     - 2,630
     - 320

Flow table
^^^^^^^^^^

``shm_syn_flow`` is laid out as its four units (see Layout below), and
``make syn-pnr-paths-flow`` derives the budgets between them in the same
way, from the flow's synthesis of ``shm_syn_flow`` at the layout size into
``build/syn_pnr/paths_flow``. That run lowers the size threshold to 1,000,
because the ram wrapper falls below the usual one, and ``shm_syn_decide``
is then kept as a module within the commit stage. The units are named by
their layout aliases. The four instances of ``shm_syn_flow_table`` and of
``shm_syn_flow_ram`` are one unit each in the solution, so each port takes
one budget that suits every instance, and the report gives the worst
instance of each crossing. The largest common margin is 0.28.

The commit stage has no register, so every path through it crosses two
units within one cycle: from the S20 registers of the sub-tables and the
pipe, through the commit stage, into the S21 registers of both. Its inputs
arrive by 410 ps to 1,360 ps, and its outputs leave 190 ps to 800 ps for the
receiving unit. The other budgeted crossings are the matched value of each
sub-table into the offset and cookie compares of the pipe, the S19 stage
figures between them, and the read set and enables into the ram. The ports
of ``shm_syn_flow`` keep the budgets that ``make syn-pnr-paths`` gives them
at the block level, on the unit ports that now carry them: ``i_idle_ms``
(580 ps) and ``i_close_ms`` (560 ps) on ``shm_syn_flow_table`` and
``shm_syn_flow_pipe``, and ``i_handshake_ms`` (660 ps), ``o_rec_valid``
(2,170 ps) and ``o_rec_tuple`` (1,730 ps) on ``shm_syn_flow_pipe``. Every
other port of the block keeps the defaults. The table lists every crossing
between the units.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Before (ps)
     - Glue (ps)
     - After (ps)
     - Slack (ps)
     - Output budget (ps)
     - Input budget (ps)
   * - ``shm_syn_flow_commit`` ``o_rec_valid``
     - ``shm_syn_flow_pipe`` ``i_rec_valid``
     - 1,826.2
     - 0.0
     - 366.0
     - 757.8
     - 550
     - 2,400
   * - ``shm_syn_flow_table`` ``o_s20_forward``
     - ``shm_syn_flow_commit`` ``i_forward``
     - 335.5
     - 0.0
     - 1,876.3
     - 757.8
     - 2,440
     - 510
   * - ``shm_syn_flow_commit`` ``o_rec``
     - ``shm_syn_flow_pipe`` ``i_rec``
     - 2,116.2
     - 0.0
     - 80.5
     - 758.3
     - 190
     - 2,760
   * - ``shm_syn_flow_commit`` ``o_write``
     - ``shm_syn_flow_table`` ``i_write``
     - 1,929.7
     - 0.0
     - 252.4
     - 767.9
     - 410
     - 2,540
   * - ``shm_syn_flow_commit`` ``o_sw_resp``
     - ``shm_syn_flow_pipe`` ``i_sw_resp``
     - 2,095.2
     - 0.0
     - 79.0
     - 787.4
     - 200
     - 2,750
   * - ``shm_syn_flow_commit`` ``o_row``
     - ``shm_syn_flow_table`` ``i_row``
     - 2,021.7
     - 0.0
     - 76.5
     - 852.0
     - 250
     - 2,700
   * - ``shm_syn_flow_commit`` ``o_fresh``
     - ``shm_syn_flow_table`` ``i_fresh``
     - 1,987.6
     - 0.0
     - 77.9
     - 887.0
     - 270
     - 2,680
   * - ``shm_syn_flow_commit`` ``o_own``
     - ``shm_syn_flow_table`` ``i_own``
     - 1,952.2
     - 0.0
     - 88.5
     - 914.9
     - 300
     - 2,650
   * - ``shm_syn_flow_table`` ``o_s19_value``
     - ``shm_syn_flow_pipe`` ``i_s19_value``
     - 1,149.5
     - 0.0
     - 831.5
     - 979.3
     - 1,280
     - 1,670
   * - ``shm_syn_flow_commit`` ``o_rec_tuple``
     - ``shm_syn_flow_pipe`` ``i_rec_tuple``
     - 1,885.5
     - 0.0
     - 74.9
     - 1,001.9
     - 330
     - 2,620
   * - ``shm_syn_flow_table`` ``o_wr_row``
     - ``shm_syn_flow_commit`` ``i_fwd_row``
     - 124.2
     - 0.0
     - 1,795.7
     - 1,046.6
     - 2,520
     - 430
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_live_close``
     - ``shm_syn_flow_commit`` ``i_fwd_live_close``
     - 94.5
     - 0.0
     - 1,793.9
     - 1,061.6
     - 2,540
     - 410
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_live_handshake``
     - ``shm_syn_flow_commit`` ``i_fwd_live_handshake``
     - 93.0
     - 0.0
     - 1,774.5
     - 1,082.5
     - 2,530
     - 420
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_live_idle``
     - ``shm_syn_flow_commit`` ``i_fwd_live_idle``
     - 91.1
     - 0.0
     - 1,775.8
     - 1,083.2
     - 2,530
     - 420
   * - ``shm_syn_flow_table`` ``o_s20_row``
     - ``shm_syn_flow_commit`` ``i_row``
     - 103.0
     - 0.0
     - 1,756.0
     - 1,104.1
     - 2,510
     - 440
   * - ``shm_syn_flow_table`` ``o_s21_fresh``
     - ``shm_syn_flow_commit`` ``i_fwd_fresh``
     - 104.4
     - 0.0
     - 1,719.4
     - 1,126.2
     - 2,480
     - 470
   * - ``shm_syn_flow_table`` ``o_s21_own``
     - ``shm_syn_flow_commit`` ``i_fwd_own``
     - 103.3
     - 0.0
     - 1,718.9
     - 1,129.0
     - 2,480
     - 470
   * - ``shm_syn_flow_table`` ``o_s20_live``
     - ``shm_syn_flow_commit`` ``i_live``
     - 101.6
     - 0.0
     - 1,722.3
     - 1,135.9
     - 2,490
     - 460
   * - ``shm_syn_flow_commit`` ``o_occupancy_inc``
     - ``shm_syn_flow_pipe`` ``i_occupancy_inc``
     - 1,734.9
     - 0.0
     - 59.7
     - 1,155.4
     - 420
     - 2,530
   * - ``shm_syn_flow_table`` ``o_s20_fp_equal``
     - ``shm_syn_flow_commit`` ``i_fwd_fp_equal``
     - 104.3
     - 0.0
     - 1,700.2
     - 1,155.8
     - 2,470
     - 480
   * - ``shm_syn_flow_table`` ``o_s20_reads``
     - ``shm_syn_flow_commit`` ``i_reads``
     - 100.6
     - 0.0
     - 1,699.1
     - 1,161.1
     - 2,480
     - 470
   * - ``shm_syn_flow_table`` ``o_s20_match``
     - ``shm_syn_flow_commit`` ``i_match``
     - 90.0
     - 0.0
     - 1,697.5
     - 1,162.5
     - 2,480
     - 470
   * - ``shm_syn_flow_commit`` ``o_occupancy_dec``
     - ``shm_syn_flow_pipe`` ``i_occupancy_dec``
     - 1,611.2
     - 0.0
     - 54.8
     - 1,285.6
     - 490
     - 2,460
   * - ``shm_syn_flow_commit`` ``o_decision``
     - ``shm_syn_flow_pipe`` ``i_decision``
     - 1,505.5
     - 0.0
     - 70.9
     - 1,377.0
     - 570
     - 2,380
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_refresh_idle``
     - ``shm_syn_flow_commit`` ``i_fwd_refresh_idle``
     - 95.9
     - 0.0
     - 1,384.0
     - 1,470.1
     - 2,280
     - 670
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_refresh_close``
     - ``shm_syn_flow_commit`` ``i_fwd_refresh_close``
     - 96.2
     - 0.0
     - 1,362.7
     - 1,491.1
     - 2,270
     - 680
   * - ``shm_syn_flow_pipe`` ``o_s19_hash``
     - ``shm_syn_flow_table`` ``i_s19_fp``
     - 126.3
     - 0.0
     - 1,325.0
     - 1,504.8
     - 2,280
     - 670
   * - ``shm_syn_flow_table`` ``o_s20_refresh``
     - ``shm_syn_flow_commit`` ``i_refresh``
     - 90.6
     - 0.0
     - 1,328.0
     - 1,532.0
     - 2,250
     - 700
   * - ``shm_syn_flow_table`` ``o_rd_set``
     - ``shm_syn_flow_ram`` ``i_rd_addr``
     - 781.7
     - 0.0
     - 595.8
     - 1,573.6
     - 1,410
     - 1,540
   * - ``shm_syn_flow_pipe`` ``o_s20_ctx``
     - ``shm_syn_flow_commit`` ``i_ctx``
     - 97.8
     - 0.0
     - 1,258.7
     - 1,593.5
     - 2,200
     - 750
   * - ``shm_syn_flow_pipe`` ``o_s20_valid``
     - ``shm_syn_flow_commit`` ``i_valid``
     - 110.8
     - 0.0
     - 1,238.3
     - 1,600.9
     - 2,180
     - 770
   * - ``shm_syn_flow_commit`` ``o_overflow``
     - ``shm_syn_flow_pipe`` ``i_overflow``
     - 1,201.7
     - 0.0
     - 131.2
     - 1,617.0
     - 800
     - 2,150
   * - ``shm_syn_flow_pipe`` ``o_s20_info``
     - ``shm_syn_flow_commit`` ``i_info``
     - 105.8
     - 0.0
     - 1,216.1
     - 1,628.1
     - 2,170
     - 780
   * - ``shm_syn_flow_pipe`` ``o_s20_cookie_ok``
     - ``shm_syn_flow_commit`` ``i_cookie_ok``
     - 130.4
     - 0.0
     - 1,163.2
     - 1,656.4
     - 2,120
     - 830
   * - ``shm_syn_flow_commit`` ``o_refused``
     - ``shm_syn_flow_pipe`` ``i_refused``
     - 1,140.9
     - 0.0
     - 70.6
     - 1,738.4
     - 800
     - 2,150
   * - ``shm_syn_flow_pipe`` ``o_s20_cookie_same``
     - ``shm_syn_flow_commit`` ``i_cookie_same``
     - 89.4
     - 0.0
     - 1,117.4
     - 1,743.1
     - 2,120
     - 830
   * - ``shm_syn_flow_pipe`` ``o_s19_ms``
     - ``shm_syn_flow_table`` ``i_s19_ms``
     - 151.6
     - 0.0
     - 1,058.2
     - 1,756.9
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_cookie_same``
     - ``shm_syn_flow_commit`` ``i_fwd_cookie_same``
     - 89.9
     - 0.0
     - 1,087.3
     - 1,772.9
     - 2,100
     - 850
   * - ``shm_syn_flow_table`` ``o_rd_en``
     - ``shm_syn_flow_ram`` ``i_rd_en``
     - 788.3
     - 0.0
     - 273.6
     - 1,888.1
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_overflow_seen``
     - ``shm_syn_flow_commit`` ``i_overflow_seen``
     - 349.9
     - 0.0
     - 682.9
     - 1,917.2
     - 1,680
     - 1,270
   * - ``shm_syn_flow_table`` ``o_s19_reads``
     - ``shm_syn_flow_pipe`` ``i_s19_reads``
     - 110.0
     - 0.0
     - 626.1
     - 2,215.5
     - 1,810
     - 1,140
   * - ``shm_syn_flow_pipe`` ``o_s19_reads_any``
     - ``shm_syn_flow_table`` ``i_s19_reads_any``
     - 371.3
     - 0.0
     - 309.5
     - 2,269.2
     - 1,390
     - 1,560
   * - ``shm_syn_flow_table`` ``o_wr_en``
     - ``shm_syn_flow_ram`` ``i_wr_en``
     - 328.3
     - 0.0
     - 332.6
     - 2,289.1
     - 1,480
     - 1,470
   * - ``shm_syn_flow_pipe`` ``o_s20_offset``
     - ``shm_syn_flow_commit`` ``i_offset``
     - 89.7
     - 0.0
     - 466.3
     - 2,394.0
     - 1,720
     - 1,230
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_offset``
     - ``shm_syn_flow_commit`` ``i_fwd_offset``
     - 101.7
     - 0.0
     - 436.1
     - 2,424.2
     - 1,690
     - 1,260
   * - ``shm_syn_flow_ram`` ``o_rd_data``
     - ``shm_syn_flow_table`` ``i_rd_row``
     - 326.6
     - 0.0
     - 135.5
     - 2,487.9
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_hash``
     - ``shm_syn_flow_table`` ``i_s20_fp``
     - 125.7
     - 0.0
     - 336.2
     - 2,488.1
     - 1,600
     - 1,350
   * - ``shm_syn_flow_table`` ``o_wr_set``
     - ``shm_syn_flow_ram`` ``i_wr_addr``
     - 112.6
     - 0.0
     - 350.0
     - 2,492.3
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_expiry_handshake``
     - ``shm_syn_flow_commit`` ``i_expiry_handshake``
     - 108.4
     - 0.0
     - 340.9
     - 2,514.1
     - 1,630
     - 1,320
   * - ``shm_syn_flow_table`` ``o_s20_set``
     - ``shm_syn_flow_commit`` ``i_set``
     - 110.4
     - 0.0
     - 317.3
     - 2,530.2
     - 1,620
     - 1,330
   * - ``shm_syn_flow_pipe`` ``o_s20_expiry_idle``
     - ``shm_syn_flow_commit`` ``i_expiry_idle``
     - 109.3
     - 0.0
     - 311.0
     - 2,536.1
     - 1,610
     - 1,340
   * - ``shm_syn_flow_commit`` ``o_sw_done``
     - ``shm_syn_flow_pipe`` ``i_sw_done``
     - 232.3
     - 0.0
     - 183.0
     - 2,538.3
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_hash``
     - ``shm_syn_flow_commit`` ``i_fp``
     - 129.4
     - 0.0
     - 291.3
     - 2,550.4
     - 1,600
     - 1,350
   * - ``shm_syn_flow_pipe`` ``o_s20_expiry_close``
     - ``shm_syn_flow_commit`` ``i_expiry_close``
     - 109.4
     - 0.0
     - 280.8
     - 2,560.7
     - 1,590
     - 1,360
   * - ``shm_syn_flow_pipe`` ``o_s20_reset_value``
     - ``shm_syn_flow_commit`` ``i_reset_value``
     - 89.9
     - 0.0
     - 265.6
     - 2,594.8
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_valid``
     - ``shm_syn_flow_table`` ``i_s20_valid``
     - 98.1
     - 0.0
     - 254.6
     - 2,597.2
     - 2,180
     - 770
   * - ``shm_syn_flow_pipe`` ``o_s20_fwd_reset_value``
     - ``shm_syn_flow_commit`` ``i_fwd_reset_value``
     - 89.9
     - 0.0
     - 235.4
     - 2,624.9
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s18_valid``
     - ``shm_syn_flow_table`` ``i_s18_valid``
     - 137.5
     - 0.0
     - 102.6
     - 2,709.8
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s19_valid``
     - ``shm_syn_flow_table`` ``i_s19_valid``
     - 134.9
     - 0.0
     - 100.8
     - 2,714.3
     - default
     - default
   * - ``shm_syn_flow_pipe`` ``o_s20_syn_cookie``
     - ``shm_syn_flow_commit`` ``i_syn_cookie``
     - 100.6
     - 0.0
     - 135.6
     - 2,724.4
     - default
     - default
   * - ``shm_syn_flow_table`` ``o_wr_row``
     - ``shm_syn_flow_ram`` ``i_wr_data``
     - 130.3
     - 0.0
     - 50.0
     - 2,769.7
     - 2,520
     - 430

Layout
~~~~~~

``make syn-pnr UNIT=<unit>`` lays out one unit of the proxy with the stock
OpenROAD flow scripts on ASAP7 at 3,000 ps, from ``syn/config.mk`` with
``BLOCK=syn`` and from ``syn/pnr.sdc`` with the budgets of
``syn/pnr_budgets.tcl``, into ``build/syn_pnr/<unit>``. Without ``UNIT``,
every unit of the table below is laid out in turn. ``make
syn-pnr-check`` judges the reports of all of them
with ``syn/pnr_check.py`` on the pass criteria of the other blocks, so a
unit that is not laid out fails it. ``make syn-pnr-check UNIT=<unit>``
judges one unit, and ``make syn-pnr-cells`` runs only the
synthesis step of the flow, for the whole block and for each unit, or for
the one unit that ``UNIT`` names, into ``build/syn_pnr/cells``. The counts
are kept apart from the layouts because the flow writes the constraints,
budgets included, at its synthesis step, and a layout that reused an older
synthesis would be made against older budgets.

The config reads ``rtl/shm_syn.f`` at full size. ``shm_syn_top`` and the
units of the flow table are read with ``SHM_SYN_SIZE_LAYOUT`` (256 sets per
sub-table) instead, because the flow table does not fit its layouts at full
size. The event FIFO ``shm_evt`` is
laid out with the parameters that ``shm_syn_top`` gives it, its entries in
32 ``fakeregfile_64x64``, and on a die of its own for the proxy. The macro
placer of the flow places those macros.

``shm_syn_sip`` holds only the wiring between four instances of
``shm_syn_sip_rounds``, each a run of consecutive rounds with the message
words that it absorbs (fields of ``sip_msg_t``):

.. list-table::
   :header-rows: 1

   * - Alias
     - Instance
     - Rounds
     - Words carried
     - Result
   * - ``shm_syn_sip_first``
     - ``u_shared_first``
     - 1 to 4
     - ``m0``, ``m1``
     - lanes after round 4
   * - ``shm_syn_sip_second``
     - ``u_shared_second``
     - 5 to 8
     - ``m2``, ``m3``
     - lanes after round 8
   * - ``shm_syn_sip_flow``
     - ``u_flow_branch``
     - 9 to 14
     - ``m4_flow``
     - flow hash
   * - ``shm_syn_sip_mac``
     - ``u_mac_branch``
     - 9 to 16
     - ``m4_mac``, ``m5_mac``
     - MAC

Each run carries its words from the first round stage (S3) and keeps its
own valid bits from there, so every boundary between runs is a lane register.
The shared rounds take two runs because one run of all eight came to 30,940
cells. Each alias is laid out as its own unit. The config maps it to
``shm_syn_sip_rounds`` through the flow's ``DESIGN_NAME`` and to the
parameters of its instance through ``VERILOG_TOP_PARAMS``, and makes the
alias the flow's ``DESIGN_NICKNAME``, so the report folders,
``syn/pnr_check.py`` and the budget lookup of ``syn/pnr.sdc`` go by the
alias.

``shm_syn_cfg`` holds only the wiring between six parts, and each part is
laid out as a unit of its own:

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Contents
   * - ``shm_axil_slave``
     - ``u_slave``
     - the AXI4-Lite slave
   * - ``shm_syn_cfg_regs``
     - ``u_regs``
     - shadow registers, op operands, write checks, read data and the
       decode of the commit stage
   * - ``shm_syn_cfg_ctrl``
     - ``u_ctrl``
     - settings of the active bank, apply of the commit, grace start, key
       commit, clear request, software op handshake and sticky flags
   * - ``shm_syn_cfg_count``
     - ``u_count``
     - counters, release and drop counts and occupancy
   * - ``shm_syn_cfg_bank_low``
     - ``u_bank_low``
     - ``shm_bank_commit`` on the low 1,799 bits of the committed bank
       (``COMMIT_LOW_W``)
   * - ``shm_syn_cfg_bank_high``
     - ``u_bank_high``
     - ``shm_bank_commit`` on the high 1,800 bits (``COMMIT_HIGH_W``), which
       hold the slot length and the grace period

Both halves take the same stage and the same apply, so their pending, apply
and select flags are always equal, and the flags of the low half are the
ones that ``shm_syn_cfg`` uses. The assertion ``a_halves_agree`` checks this
in simulation, and ``p_halves_agree`` proves it in the ``syn_commit`` group.
The config maps both aliases to ``shm_bank_commit`` with the width and reset
value of their half from ``shm_syn_pkg``.

The flow table is laid out as four units, and ``shm_syn_flow`` holds only
the wiring between them, the set and fingerprint fields that each
sub-table takes from the hash, and its checks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Contents
   * - ``shm_syn_flow_table``
     - ``g_subtable[0]`` to ``[3]``, ``u_table``
     - the read enable and set of one sub-table at S17, the forwarding of
       S18 and S19 against its S21 and S22 write registers, the S19 figures
       of its four ways, its S20 row and figures, and its S21 and S22 write
       registers
   * - ``shm_syn_flow_ram``
     - ``g_subtable[0]`` to ``[3]``, ``u_ram``
     - ``shm_ram_1r1w`` of one sub-table: two copies of its rows in four
       ``fakeram7_256x256`` and the live bits of the copies in flops
   * - ``shm_syn_flow_commit``
     - ``u_commit``
     - the commit stage with ``shm_syn_decide``, which has no clock
   * - ``shm_syn_flow_pipe``
     - ``u_pipe``
     - the valid, context and hash registers of S18 to S20, the S20 figures
       of the item (expiry sums, offset, reset values and cookie compares),
       the overflow flag and the S21 results

The four sub-tables are identical. Each takes its index on the port
``i_index``, which ``shm_syn_flow`` ties to a constant, so one layout of
``shm_syn_flow_table`` stands for all four instances and one layout of
``shm_syn_flow_ram`` for the four rams. The config maps the alias
``shm_syn_flow_ram`` to ``shm_ram_1r1w`` with the depth and row width of the
flow table. The macros are kept out of the sub-table logic because a unit
with macros routes far more slowly. Most boundaries between the units leave
a register: the S20 registers of the sub-tables and the pipe feed the commit
stage, and the stage registers of the pipe feed the sub-tables. The read
set into the ram, the matched value of each sub-table into the offset and
cookie compares of the pipe at S19, and both sides of the commit stage
cross within one cycle and take budgets (see Flow table under Paths
between units).

A unit is laid out only where its detailed route stays within 10 GB, which
rules out units above about 30,000 cells. The detailed routes of the scan
detector's ``shm_evt`` (36,883 cells) and ``shm_bl`` (46,247 cells) reached
12.7 GB and 20 GB, and that of the meter's ``shm_vol_cost`` (33,750 cells)
10.7 GB. The cell counts below come from the flow's synthesis of
each unit alone (``make syn-pnr-cells UNIT=<unit>``) and include the
macros, except where the synthesis of ``make syn-pnr-paths`` is named.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (µm²)
     - Die (µm)
     - Laid out
   * - ``shm_syn_decide``
     - 1,169
     - none
     - 119
     - 40 × 40
     - yes
   * - ``shm_syn_age``
     - 3,579
     - none
     - 458
     - 60 × 60
     - yes
   * - ``shm_evt``
     - 16,799
     - 32 ``fakeregfile_64x64``
     - 8,955
     - 160 × 160
     - yes
   * - ``shm_syn_class``
     - 23,045
     - none
     - 2,805
     - 130 × 130
     - yes
   * - ``shm_syn_sip_first``
     - 14,786
     - none
     - 1,976
     - 80 × 80
     - yes
   * - ``shm_syn_sip_second``
     - 16,945
     - none
     - 2,326
     - 90 × 90
     - yes
   * - ``shm_syn_sip_flow``
     - 20,992
     - none
     - 2,847
     - 100 × 100
     - yes
   * - ``shm_syn_sip_mac``
     - 27,867
     - none
     - 3,902
     - 110 × 110
     - yes
   * - ``shm_axil_slave``
     - 239
     - none
     - 32
     - 40 × 40
     - yes
   * - ``shm_syn_cfg_regs``
     - 23,200
     - none
     - 3,274
     - 150 × 150
     - yes
   * - ``shm_syn_cfg_ctrl``
     - 13,081
     - none
     - 1,490
     - 270 × 270
     - yes
   * - ``shm_syn_cfg_count``
     - 4,549
     - none
     - 712
     - 90 × 90
     - yes
   * - ``shm_syn_cfg_bank_low``
     - 22,108
     - none
     - 3,478
     - 190 × 190
     - yes
   * - ``shm_syn_cfg_bank_high``
     - 22,078
     - none
     - 3,458
     - 190 × 190
     - yes
   * - ``shm_syn_flow_commit`` at the layout size
     - 27,702 in the synthesis of ``make syn-pnr-paths-flow``, of which 992
       in ``shm_syn_decide``
     - none
     - 2,684
     - 240 × 240
     - yes
   * - ``shm_syn_flow_pipe`` at the layout size
     - 13,343 in the synthesis of ``make syn-pnr-paths-flow``
     - none
     - 2,120
     - 150 × 150
     - yes
   * - ``shm_syn_flow_table`` at the layout size
     - 11,360 to 11,769 per instance in the synthesis of ``make
       syn-pnr-paths-flow``
     - none
     - 1,680 to 1,730
     - 85 × 85
     - yes, once for the four instances
   * - ``shm_syn_flow_ram`` at the layout size
     - 2,900 per instance in the synthesis of ``make syn-pnr-paths-flow``
     - 4 ``fakeram7_256x256``
     - 11,336, of which 328 standard cells
     - 120 × 200
     - yes, once for the four instances

The layout size changes only the number of sets, so the flow table still
comes to 97,318 cells at that size as one unit, with 16 ``fakeram7_256x256``,
in the synthesis of ``make syn-pnr-paths``. Its four units come to 98,860
cells in the synthesis of ``make syn-pnr-paths-flow``, where
``shm_syn_flow`` itself has two tie cells. The formal size is not a layout
size. The SipHash runs and the parts of ``shm_syn_cfg`` do not depend on the
size profile. The counts of the parts of ``shm_syn_cfg`` come from the
synthesis of ``make syn-pnr-paths-cfg``, 85,255 cells in all, where
``shm_syn_cfg`` itself has no cell. As one unit, ``shm_syn_cfg`` came to
94,461 cells. The synthesis of ``make syn-pnr-paths`` counts the whole block
at the layout size as 340,843 cells.

The dies of the SipHash runs leave about a third of the core to the cells
of their synthesis. The four runs come to 80,590 cells alone and to 81,532
in the synthesis of ``make syn-pnr-paths-sip``, where ``shm_syn_sip`` itself
has no cell. The whole engine came to 76,640 cells in the synthesis of
``make syn-pnr-paths`` before the partition. The cause of the difference
was not examined.

``shm_syn_class`` has 5,167 ports, and its first floorplan of 100 µm ×
100 µm stopped in pin placement, which needs at least 496 µm of perimeter.
Its die is 130 µm × 130 µm for that reason. The parts of ``shm_syn_cfg``
but the slave are sized for their pins in the same way, at no more than about
ten pins per micron of perimeter: ``shm_syn_cfg_ctrl`` has 10,535 ports
(both banks and the shadow service table come in), each commit half about
7,200, ``shm_syn_cfg_regs`` 5,572 and ``shm_syn_cfg_count`` 3,170.

Results
^^^^^^^

The figures are read by ``syn/pnr_check.py`` from the final reports of
``make syn-pnr UNIT=<unit>``, in the form of the other blocks' tables, with
the clock uncertainty and from commit 4285d9b.

.. list-table::
   :header-rows: 1

   * - Unit
     - Attempt
     - Result
     - Standard cells
     - Area (µm²)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Router DRC
     - Unrouted nets
     - Peak memory (GB)
     - Reference less median (ps)
   * - ``shm_syn_decide``
     - first
     - pass
     - 1,905
     - 156
     - +912.5 / 0
     - +103.3 / 0
     - +1,361.5 / 0
     - +66.0 / 0
     - 0
     - 0
     - 1.6
     - no clock
   * - ``shm_syn_age``
     - first
     - pass
     - 4,684
     - 522
     - +37.5 / 0
     - +49.9 / 0
     - +165.9 / 0
     - +12.6 / 0
     - 0
     - 0
     - 3.1
     - +3.2

``shm_syn_decide`` has no clock port and no budgets, so it is timed port to
port in 1,800 ps. In the block it is one part of the commit stage of
``shm_syn_flow``, which the paths tool treats as one unit, so this layout
does not show that the unit fits its share of that stage.

The worst setup path of ``shm_syn_age`` at WC is the feed-through from
``i_desc_ready`` to ``o_scan_wait``, whose budgets leave it 460 ps (1,300 ps
before it and 1,090 ps after it, each with the 50 ps skew, and the
uncertainty). Its worst hold path at BC runs from ``i_evt_count`` to
``o_scan_wait``.

Known misses
^^^^^^^^^^^^

The units below have no passing layout on their present RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - State
   * - ``shm_syn_class``
     - its detailed route was ended by the kernel's out-of-memory killer
       after 3 hours, in its fourth iteration with 840 violations left, at
       13.9 GB, while other layouts shared the machine. Setup at WC after
       global route was +216.7 ps
   * - ``shm_syn_sip_mac``
     - its detailed route was ended by the out-of-memory killer at 9.7 GB in
       its first iteration. Setup at WC after global route was +451.9 ps
   * - ``shm_syn_sip_flow``
     - reached detailed route and was stopped to leave the machine's memory
       to ``shm_bl`` and ``shm_sketch``. Setup at WC after global route was
       +758.1 ps
   * - ``shm_axil_slave``, ``shm_syn_cfg_regs``, ``shm_syn_cfg_bank_low``,
       ``shm_syn_flow_commit``
     - reached global route or detailed route and were stopped for the same
       reason. Setup at WC after global route was +280.7 ps, +36.5 ps,
       +29.6 ps and +19.8 ps
   * - ``shm_syn_flow_table``
     - missed setup at WC by 12.9 ps after global route, from ``i_row``
       (the read data of the RAM unit, whose budget leaves 200 ps before the
       S18 register) into ``o_wr_row``, and was stopped in detailed route
       for memory
   * - ``shm_evt``, ``shm_syn_sip_first``, ``shm_syn_sip_second``,
       ``shm_syn_cfg_ctrl``, ``shm_syn_cfg_count``, ``shm_syn_cfg_bank_high``,
       ``shm_syn_flow_pipe``, ``shm_syn_flow_ram``
     - not laid out on their present RTL. Their runs were not started, or
       were stopped before global route, for memory

The timing of the proxy's glue, of the units above and of the paths between
units is known only before placement, from ``make syn-synth``, ``make
syn-pnr-paths``, ``make syn-pnr-paths-sip``, ``make syn-pnr-paths-cfg`` and
``make syn-pnr-paths-flow``.
