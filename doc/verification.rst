Shamisen-SCD verification
=========================

The block is verified against one transaction-level reference model written
in Python from the specification, the interface document and the Hashes
document. The model writes the stimulus and every expected handshake of a
scenario into files, and a directed SystemVerilog testbench (``tb_top``)
drives the files into ``shm_top`` under Verilator and compares every
handshake, cycle by cycle. The model was written without reading the RTL.

Reference model
---------------

The model lives in ``dv/model`` and needs Python 3.11, NumPy and galois.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``shm_params.py``
     - Size profiles (full, layout, formal) and constants of ``shm_pkg``
   * - ``shm_hash.py``
     - Keys and other keys, counted fields and the salted remainders, with
       byte tables built by bit-serial division over GF(2)
   * - ``gf2.py``
     - Long division, the byte tables and the bit-matrix form of a remainder
   * - ``shm_model.py``
     - Table state and the processing of one item (header, software op,
       scan op, initialization write) in acceptance order
   * - ``shm_cycle.py``
     - Cycle scheduler around the table model
   * - ``scenarios.py``
     - Scenario generators and the checks that each scenario hits its case
   * - ``stimfile.py``
     - Writers and the parser of the test files
   * - ``selfcheck.py``
     - Hash self-check against galois
   * - ``accuracy.py``
     - Accuracy trace and its figures

The table model is sequential. Each item sees the state left by every older
item, exactly as the specification defines the result of forwarding and of
the pending-insert bypass, so the model holds no pipeline of its own.

The scheduler steps one cycle at a time. It takes the time bus, the two ready
inputs, descriptors and register requests from the stimulus and places every
item at S0 by the slot rules of the specification: initialization writes,
descriptor acceptance by the ready rule (hold flag, verdict FIFO count and
descriptors in flight), a pending software op under the event room rule, and
due scan ops with the 4-cycle gap and the sketch-only fallback. Each item
takes its context at S0 (millisecond time, epoch, bank, window salt select,
blacklist salt generation, sweep pointer and pass age flags), its key, other
key and software operands at S1, and its hashes at S2 with the window salt
named by its select and the blacklist salt in force in that cycle. Its table
decisions are made at S8 against the blacklist salt generation of that cycle,
its records enter the event FIFO at the end of S9 with free entries counted at
the start of the cycle, its software result is visible from S10, and its
verdict reaches the port or the verdict FIFO at S11. The scheduler also keeps
the millisecond clock and its step rule, window ends, window salt staging,
commit application, the scan timer and due counter, the pass ages and every
register.

A header's other key gets only a blacklist set, which the model looks up in
the blacklisted decision at S8 together with the key. The early lookup at S4
changes no handshake, so the model does not represent it.

A register read returns the model's value in the cycle of its AR handshake.
Every counter and status field changes in the model in exactly the cycle that
the interface document gives under Register timing. The model schedules each
counter and ``BL_OCCUPANCY`` change for the cycle in which it becomes visible,
counted from the acceptance of the item behind it, and applies it before the
reads of that cycle. A blacklist salt write is decided on ``BL_OCCUPANCY`` as
a read in the same cycle would return it, and is also refused when the S8
decision of that cycle produces an insert record. Every read therefore has an
expected value, and the testbench refuses a read line without one.

Where the documents leave a choice open, the model takes the readings below.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - Software op operands
     - ``OP_KEY``, ``OP_ARG`` and ``OP_BITMAP`` are taken with the accepted
       ``OP_CMD`` write. Writes to them while the op waits belong to the next
       op.
   * - Blacklist op results
     - Insert (done or exists) and delete report the way and expiry of the
       entry written, found or removed. Read reports the entry found. Full,
       stale and not found report zero. Sketch insert and delete report the
       way written or cleared, and sketch ops report no expiry.
   * - Due scan ops
     - A scan op falls due in the cycle the timer reaches the interval and can
       be injected from the next cycle. The due counter is
       min(15, count + due - injected).
   * - Hold flag
     - The verdict FIFO count that clears the hold flag is the count at the
       start of the cycle.
   * - Pass end and pass ages
     - A pass ends in the cycle the scan op for the last sketch set is
       injected. Pass ages count window ends only from the cycle
       initialization is done.
   * - Window length
     - A window ends at a tick when the window counter plus one is at least
       the window length, so a shorter length committed mid-window ends the
       window at the next tick.
   * - Mid-test reset
     - Every descriptor and register request listed above the ``RST`` line
       is dropped, whether it was being presented or still waiting. A
       request listed below it is presented from the first cycle after the
       reset, even when its own cycle falls inside the reset. A response due
       during the reset is not sent.

Hash self-check
---------------

``python3 dv/model/selfcheck.py`` (or ``shm_model.py --selfcheck``) stops with
an error when any of these fails:

* galois confirms that each of P1 to P6 is irreducible and of degree 32, and
  that no two are equal,
* for every generator, 3,000 random inputs and four corner inputs give the
  same remainder from the model's byte tables, from galois polynomial
  division and (for the first 256) from the NumPy bit matrix,
* the salted chains (rotation, salt, remainder, index width) of every profile
  agree with a galois recomputation on random keys, fields and salts,
* the IPv6 fold key agrees with galois,
* in every profile, the key and the other key of both families under both
  prefix modes agree with keys built directly from the address bits (the fold
  by galois), and the blacklist set of the other key agrees with a galois
  recomputation of its salted remainder,
* the worked examples of the Hashes document are reproduced,
* the sweep of 10.0.0.0 to 10.0.0.127 sets 128 distinct bits under each of the
  16 field rotations,
* in every profile, the admission bit of random keys, fields and salts agrees
  with one computed from galois remainders, and every aligned block of 16
  addresses or ports in a sweep of 128 admits exactly 2 under each of the 16
  field rotations,
* the first admitted address of the sweep from 10.0.0.0 for the IPv4 key of
  192.0.2.1 with a zero salt is 10.0.0.5, as the Hashes document states.

``dv/run_tests.py`` runs the same check on 500 vectors before it generates
anything and generates nothing if it fails.

Test files
----------

A scenario folder (``build/tests/<name>``) holds five text files. Numbers are
hexadecimal without ``0x`` unless marked decimal. Cycle 0 is the first cycle
with ``i_rst_n`` high after the initial reset, which the testbench holds low
for 8 cycles before it. Every file is sorted by cycle, and lines starting with
``#`` are comments. The first line of ``stim.txt`` is ``# profile full``,
``# profile layout`` or ``# profile formal``.

.. list-table::
   :header-rows: 1

   * - Line
     - Meaning
   * - ``T <cycle> <ns> <inc>``
     - From this cycle until the next ``T`` line, ``i_time_ns`` in cycle k is
       ns + (k - cycle) x inc modulo 2^64 (cycle and inc decimal)
   * - ``H <cycle> <desc>``
     - A descriptor (88 digits) presented with ``tvalid`` from this cycle, or
       from the cycle after the previous descriptor was accepted if later, and
       held until accepted
   * - ``VR <cycle> <0|1>``
     - ``i_m_axis_verdict_tready`` from this cycle on
   * - ``ER <cycle> <0|1>``
     - ``i_m_axis_event_tready`` from this cycle on
   * - ``W <cycle> <addr> <data> [<wstrb>]``
     - Register write. ``awvalid`` and ``wvalid`` rise together from this
       cycle, or from the cycle after the previous write's B handshake if
       later, and are held until taken. ``wstrb`` defaults to ``f`` and
       ``bready`` is always high.
   * - ``RD <cycle> <addr>``
     - Register read. ``arvalid`` rises from this cycle, or from the cycle
       after the previous read's R handshake if later. ``rready`` is always
       high.
   * - ``RST <cycle> <n>``
     - ``i_rst_n`` is low in cycles cycle to cycle + n - 1 (decimal). Every
       descriptor and register request listed above this line is dropped,
       presented or not. Cycle numbers keep counting.
   * - ``END <cycle>``
     - Last cycle. Every expected line must have been seen by then.

.. list-table::
   :header-rows: 1

   * - File
     - Line
     - Meaning
   * - ``exp_accept.txt``
     - ``<cycle>``
     - Cycle of each descriptor handshake, in order
   * - ``exp_verdict.txt``
     - ``<cycle> <verdict>``
     - Cycle of each verdict handshake and the 4-digit verdict, in order
   * - ``exp_event.txt``
     - ``<cycle> <record>``
     - Cycle of each record handshake and the 32-digit record, in order
   * - ``exp_axi.txt``
     - ``B <cycle> <resp>``
     - Write response cycle and ``bresp`` (decimal), in order of writes
   * - ``exp_axi.txt``
     - ``R <cycle> <resp> <data>``
     - Read response cycle, ``rresp`` (decimal) and ``rdata``, in order of
       reads

A cycle field of ``-`` leaves the cycle unchecked. No scenario uses it,
because the specification fixes the cycle of every handshake. The testbench
prints one line per mismatch (test, stream, index, expected and seen cycle and
value), then ``PASS <test>`` or ``FAIL <test> <mismatches>``, and exits
non-zero on a failure or when nothing is seen for 20,000 cycles after
``END``.

Testbench
---------

One top-level testbench, ``tb_top`` (``dv/tb/tb_top.sv`` with the package
``dv/tb/tb_pkg.sv``), serves both the scan detector and the meter. The block
it drives is chosen at build time by the block's file list. The list points
the include path at the block's header ``tb_block.svh`` and names the
checkers that are bound into the block's top. The header gives the block's
package, its top module and the size profile of the build, which it takes
from the block's own size define. Both blocks use the test files above, so
the models and the case files are the same for either build.

.. list-table::
   :header-rows: 1

   * - Part
     - Scan detector
     - Meter
   * - File list
     - ``dv/tb/tb.f``
     - ``dv/vol/tb/tb.f``
   * - Header
     - ``dv/tb/tb_block.svh``
     - ``dv/vol/tb/tb_block.svh``
   * - Size defines
     - ``SHM_SIZE_FORMAL``, ``SHM_SIZE_LAYOUT``
     - ``SHM_VOL_SIZE_FORMAL``, ``SHM_VOL_SIZE_LAYOUT``
   * - Bound checkers
     - ``formal/shm_shadow.sv``, ``formal/shm_props.sv``
     - ``formal/vol/shm_vol_shadow.sv``, ``formal/vol/shm_vol_props.sv``,
       ``dv/vol/tb/tb_vol_power.sv``, ``dv/vol/tb/tb_vol_stream.sv``,
       ``formal/vol/shm_vol_pol_ref.sv`` and ``formal/vol/shm_vol_record_chk.sv``
       (bound by ``formal/vol/shm_vol_ref_bind.sv``)
   * - Make file
     - ``dv/tb/tb.mk``
     - ``dv/vol/vol.mk``
   * - Simulators
     - ``build/tb/Vtb_top``, ``build/tb_formal/Vtb_top``
     - ``build/vol_tb/Vtb_top``, ``build/vol_tb_formal/Vtb_top``

A new checker of a block is added to that block's file list, with its
``bind`` statement in the checker's own file. Both blocks are built by the
same Verilator command (``tb_verilate`` in ``dv/tb/tb.mk``) with
``--assert`` and ``-Wall``. ``TB_CFLAGS`` sets the C++ optimization (``-O1``
unless given, because a scenario takes a few seconds of processor time and
a build of the testbench far longer), ``TB_VLT_JOBS`` the compile jobs (``0``,
every core, unless given) and ``VLT_FLAGS`` further Verilator options, which
the mutant builds use. Every Verilator build compiles through ccache when it
is installed, with its cache in ``build/ccache``. The gate-level run builds
``tb_top`` on the netlist with the scan detector's header and without the
bound checkers, because they read internal signals of the RTL.

Running
-------

``python3 dv/run_tests.py`` regenerates every scenario of
``dv/tests/cases`` into ``build/tests``, runs ``build/tb/Vtb_top`` (full
profile) or ``build/tb_formal/Vtb_top`` (formal profile) on each with
``+dir=<folder>``, and prints ``N passed, M failed`` as its last line. A
scenario passes only when the simulator exits with zero and prints
``PASS <name>``. A generation error, a missing simulator, a crash or a time-out
counts as a failure, and the runner exits with 1 when anything failed.
``--only`` picks scenarios, ``--generate-only`` stops after the files, and
``--unit-results`` adds the lines of unit result files to the count. A
missing or empty result file counts as a failure.
``--stimulus`` runs the files of an earlier ``--generate-only`` run instead of
generating them, and each simulation then writes its log into its own folder
under ``--out``.
The case in ``dv/tests/cases/gls`` is not read by default, because it runs on
the synthesized netlist (see Synthesis and timing, Gate-level run), where
``--cases`` and ``--sim-layout`` point the runner at it.

The scenarios are generated in worker processes and simulated in parallel,
largest stimulus first, so that the longest runs start early. Started by
``make -jN``, the runner takes a slot from make's jobserver for every job
beyond its first (``dv/jobserver.py``), so it shares the N slots with
everything else that make runs. Without a jobserver it runs ``--jobs``
simulations at once (half the cores by default).

The runners of the two blocks (``dv/run_tests.py`` and
``dv/vol/run_tests.py``) hold only the block's model, self-check, folders
and default job count. Generation, simulation, the known failures and the
count are common to both and are placed in ``dv/scenario_runner.py``.

Scenarios that fail on the current RTL are listed in
``dv/tests/known_failures.txt``, one a line as the name and the reason. A
listed scenario whose simulation fails is printed as ``known failure: <name>:
<reason>`` and is left out of the count. A listed scenario that passes is
printed as ``known failure now passes: <name>`` and counts as a failure, so
the list must be cut when the RTL is fixed. A listed scenario that fails to
generate, has no simulator or times out counts as a failure as usual, and so
does a listed name with no case file.

A case file is a small JSON object with the scenario name, the generator, the
profile, the seed, generator parameters and a one-line description. The time
bus of most scenarios runs faster than real time (10 to 50 microseconds per
cycle), so that windows, expiry and scan passes fit into a few thousand
cycles. Initialization alone takes 8,203 cycles at the full size.

Scenarios
---------

Every scenario checks every descriptor handshake, verdict, record and
register response with its cycle. The generator also checks on the model's
own output that the scenario reaches its case (for example that a crossing
falls into the window end cycle), and refuses to write a scenario that
misses it.

Every miss is subject to admission. A scenario that needs a source tracked
from a given header therefore uses destinations that the model's hash admits
for that source's key and window salt, usually for its first header and for
the first header after a window end, a delete or an expiry. An admitted
destination of a key sets one of 16 bitmap bits (2 of 16 at the formal size),
so a source cannot have more admitted destinations of distinct bits.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Profile
     - What it checks
   * - ``stream``
     - full
     - One header per clock for 5,000 cycles from 300 sources (two thirds
       IPv4 with junk in the ignored bits, one third IPv6, mixed protocols),
       12 of them scanners that cross a threshold of 20, drop action.
       No stall, latency 11, crossing and listed verdicts, insert records and
       counter reads.
   * - ``rollover``
     - full
     - One source sends every cycle for 12 windows of 1 ms (25 cycles) with
       30 destinations of distinct bits against a threshold of 28. The first
       header of every window goes to the one admitted destination. Its count
       restarts at every window end, so it never crosses. A sketch read of
       its slot follows.
   * - ``crossing_rollover``
     - full
     - A source crosses with the header accepted in the window end cycle,
       and a second source whose threshold-th distinct header comes one cycle
       later starts the new window at a count of 1 and crosses 13 cycles
       later.
   * - ``behind_crossing``
     - full
     - Two sources share both the sketch set and the blacklist set. Each
       crosses, one cycle apart, and the 18 headers right behind are listed
       by the pending-insert bypass.
   * - ``full_set``
     - full
     - Software fills a blacklist set with four live entries, one of them
       short. A crossing is refused (overflow cause 0, reason 5), the next
       header of the source retries quietly (reason 6), a later retry
       replaces the expired entry (release cause 2, insert cause 2), a
       software insert into the full set is refused, a software delete frees
       a way for another retry, and a source in another set takes a free way.
   * - ``twice_in_flight``
     - full
     - A software insert of a key is injected one cycle behind that key's
       crossing header (result exists, no record), a header that would cross
       runs right behind a software insert of its key (listed), and a
       crossing refreshes an expired entry of its key (release cause 1).
   * - ``two_scanners``
     - full
     - Two scanners and a benign source in one sketch set. The first
       scanner's slot is freed by its crossing, and the second scanner
       crosses as well.
   * - ``bit_already_set``
     - full
     - A source repeats destinations and uses two destinations with one bit.
       It crosses at its threshold-th distinct bit. A sketch read returns its
       count and bitmap.
   * - ``commit_atomic``
     - full
     - Commits against one header per clock: threshold and action while a
       source holds more bits than the new threshold, a key mode change that
       waits for a tick and starts a window, a refused commit while one is
       pending, five counted-field commits one per tick, and block duration
       and scan interval.
   * - ``wsalt_boundary``
     - full
     - A staged window salt takes effect at a window end while one source
       sends every cycle. The source crosses with the last header of the old
       window and crosses again under the new salt.
   * - ``bsalt_race``
     - full
     - A blacklist salt write lands three cycles after a crossing header.
       Its insert is refused (overflow cause 1), retries of the old generation
       are refused quietly, the first header of the new generation inserts in
       the new set, and a salt write with a valid entry is refused.
   * - ``bsalt_store``, ``bsalt_store_formal``
     - full, formal
     - Three sources cross into an empty blacklist, and a salt write lands
       one cycle before, in and one cycle after the S8 cycle of the crossing
       header. The early write is taken and its insert is refused (overflow
       cause 1). The write in the S8 cycle gets SLVERR with the generation
       and salt unchanged, and the entry is stored and lists the later
       headers of its source. After a software delete empties the blacklist,
       the late write gets SLVERR because ``BL_OCCUPANCY`` already shows the
       new entry.
   * - ``sw_interleave``
     - full
     - A software delete is injected two cycles behind the crossing of its
       key (release cause 3), so the header between is listed and the header
       after is counted again. Blacklist read, insert and read, then sketch
       read, insert with a bitmap, counting on top of it, delete and read, all
       between headers of the same key and set.
   * - ``release``
     - full
     - Six crossings and two software inserts with block times of 3 to 7 ms
       at scan interval 4. A header one cycle before the expiry tick is
       listed and one in the tick cycle is not. Every insert gets exactly one
       release record, each within the release bound.
   * - ``expire_4096``
     - full
     - Software fills all 4,096 entries with one expiry. They expire together
       and scan ops release them at interval 4 with ready high, with no
       record lost. The worst release delay is reported and must not exceed
       the release bound.
   * - ``release_commit``
     - full
     - 32 software entries expire at scan interval 4, a commit widens the
       interval to 16 while they wait, 32 more expire at 16 and a commit
       narrows it to 4 again. Every release stays within the bound of the
       largest interval in force, and at least one entry waits longer than
       the bound of interval 4 would allow.
   * - ``release_busy``
     - full
     - 32 software entries expire under runs of 15 headers with one free
       cycle between them at scan interval 20, the longest runs the release
       premise allows. Every release stays within the bound.
   * - ``refresh_expired``
     - formal
     - A tick in every cycle, a block time of 8 ms and a threshold of 1. A
       source sends admitted destinations in runs of 15, so its crossings
       refresh its own entry with entries that are expired on arrival, and
       the scan ops sampled before each refresh see the new entry live. At
       least 10 refreshes of an entry that was itself a refresh must occur,
       and ``p_release_bound`` must hold with the wait restarted at every
       refresh.
   * - ``release_random_formal_1`` to ``release_random_formal_3``
     - formal
     - Random header runs within the release premise, a tick every one to
       four cycles, block times of 1 to 10 ms, scan interval commits between
       4 and 24 cycles and short collector stalls, on fixed seeds.
       ``p_release_bound`` carries the check.
   * - ``time_wrap``
     - full
     - The 64-bit bus wraps with an entry live, steps back 10 s, steps
       forward 5 s and then jumps exactly 1 ms in one cycle (a tick, not a
       step). Millisecond clock, epoch, step count and sticky flag are read
       back and the flag is cleared.
   * - ``starve_formal``
     - formal
     - One header per clock for 258 windows of 1 ms at the formal size, so no
       scan op runs. A source that set 5 bits before the starvation sends
       again exactly 256 windows later, when its stamp matches again. Its set
       is overdue and reads as empty, so it counts 1 and does not cross.
       Overdue flag and scan wait count are read back.
   * - ``event_loss``
     - full
     - The collector is stalled while 80 sources cross. 64 records are kept
       and 16 lost, a software op waits for event room, and the loss count and
       sticky flag are read back exactly. A clear in the cycle of the last
       loss keeps the flag. The collector resumes and a later clear works.
   * - ``verdict_backpressure``
     - full
     - Verdict ready drops for 10 cycles, one cycle, a pattern of 3 of every 7
       cycles and 60 cycles during back-to-back traffic. The input closes
       until the verdict FIFO drains and the latency returns to 11.
   * - ``reset_mid``
     - full
     - Reset for 6 cycles in mid-traffic with a software op waiting. A
       descriptor, a register write and a read are presented in the first
       cycle after reset. Initialization restarts, the descriptor is taken at
       its end with sequence number 0 and the registers hold reset values.
   * - ``regmap``
     - full
     - Every register read at reset, writes to every read-only and to
       unmapped addresses, partial strobes, both range edges of every
       checked field, read-back of every plain register, a commit refused
       while pending, op codes 0 and 7, an op refused while busy during
       initialization, and a blacklist salt write refused while an entry is
       valid.
   * - ``random_1``, ``random_2``
     - full
     - Random traffic with bursts and gaps, mode, threshold and window salt
       commits, software ops with result reads and random backpressure on
       both streams, on fixed seeds.
   * - ``random_formal_1``, ``random_formal_2``
     - formal
     - The same at the formal size, where sets fill and overflow often.
   * - ``random_3``, ``random_4``
     - full
     - Random traffic as above with a reset of 1 to 9 cycles placed while
       headers are in flight. The descriptors queued behind the reset are
       taken back to back when initialization is done.
   * - ``random_formal_3``
     - formal
     - The same at the formal size.
   * - ``counter_reads``
     - full
     - Back-to-back reads for 4,000 cycles of bursty traffic at a threshold
       of 3, with action and threshold commits, software ops, window salt
       stages, sticky clears, two time steps and two collector stalls of 700
       cycles that lose records. Software fills one blacklist set for good,
       so six more keys of that set overflow. A probe run gives the cycle in
       which each counter and status register first shows every change. The
       rarest registers get one read in the cycle before a change and one in
       the first cycle of another, and every other read goes to a register
       that changes right at it or right after it. The generator refuses the
       scenario unless every counter, ``BL_OCCUPANCY``, ``STATUS``,
       ``STICKY``, ``OP_STATUS``, ``OP_RES_EXPIRY``, ``MS_NOW``, ``EPOCH``,
       ``ACTIVE_MODE`` and ``ACTIVE_THRESHOLD`` has reads on both sides of a
       change. A counter that changes one cycle late or early fails it.
   * - ``counter_reads_formal``
     - formal
     - The same at the formal size without the software fill, where the one
       blacklist set fills, overflows and is released by scan ops. Three
       headers in ten go to an admitted destination of their source, so
       sources keep crossing and the collector stalls lose records.
   * - ``sequential_sweep``
     - full
     - A source whose key admits 10.0.0.0 sweeps 10.0.0.0 to 10.0.0.127 in
       order at a threshold of 128, so it crosses only if every address sets
       its own bit, and is listed after. A field commit to port mode then
       starts a window with a new window salt, and a second source, whose key
       admits port 1, sweeps destination ports 1 to 128 at a threshold of
       120. Ports 1 to 127 must set 127 distinct bits.
   * - ``reported_retry``
     - full
     - A crossing into a set of four live entries is refused (reason 5,
       overflow cause 0). The source's headers then get reason 6 with no
       record, in every second cycle and then in every cycle up to the expiry
       tick of one entry. The first header in the expiry millisecond retries
       and succeeds (reason 4) with a release record (cause 2) for the
       expired way and then an insert record (cause 2) in the same way.
   * - ``maint_room``
     - full
     - 512 entries in 128 consecutive sets expire together at scan interval
       4 while the collector takes a record every second cycle, so scan ops
       fill the event FIFO up to the maintenance limit. Ten sources cross in
       the cycle right after a scan op admitted at that limit or one record
       below it, and each keeps its insert record. ``CNT_EVT_LOSS`` and
       ``STICKY`` read zero during and after the releases.
   * - ``collector_stall_sweep``
     - formal
     - Windows of 1 ms, 20 cycles each, with the collector never ready. In
       each of 40 early windows two new sources cross with a block time of
       1 ms, so their insert records, and the release records of the expired
       ways they take, fill the event FIFO and records are lost. A commit then
       sets a block time of 60 s and four sources fill the blacklist set.
       Refused sources would not serve here, because a refused source stays
       reported and two reported slots close a sketch set to new sources.
       After more than 128 windows without a blacklist visit, a new source crosses at its third distinct destination and is
       blocked (reason 5, then 6), because sketch-only scan ops kept the
       sweep going. Its overflow record is lost. The overdue flag stays
       clear.
   * - ``expiry_edge``
     - full
     - A listed source sends in every cycle from 10 cycles before the tick
       that reaches its expiry to 5 cycles after it. Headers of the
       millisecond before expiry are listed, including four whose S4 and S8
       lie on either side of the tick, and headers of the expiry millisecond
       are counted. A sketch read then shows only the bits of the later
       headers.
   * - ``rapid_field_commits``
     - full
     - MODE writes and commits every 4 cycles toggle the counted field, so
       most commits are refused while one is pending, and each accepted field
       change waits for a tick. ``EPOCH`` and ``MS_NOW`` are read every 2
       cycles. With 1 ms windows the bus then steps 50 ms forward, which
       neither ticks nor advances the epoch.
   * - ``mode_change_mid_scan``
     - full
     - A commit from IPv4 /32 keys to /24 keys, threshold 20 to 8 and mark to
       drop applies at a tick while a source sends a new destination in every
       cycle. Its 16 headers up to the commit, 11 of them in flight, are
       counted under the old bank and do not cross at 12 to 16 bits. From the
       next cycle the source and a sibling in its /24 count from 1 under the
       /24 key, cross at the eighth header and are then listed with the drop
       action.
   * - ``mode_change_listed``
     - full
     - Four key mode commits with a block time of 6 ms. A source listed under
       its IPv4 /32 key stays listed under /24 keys until the tick that
       reaches its expiry and is counted after it, while a sibling in its /24
       is counted. A /24 entry made by a crossing in the commit cycle lists
       every host of the /24 under /32 keys from the next cycle. An IPv6 /64
       entry lists every host of the /64 under fold keys, and a fold entry
       made in the commit cycle lists its source under /64 keys but not a
       sibling in its /64. Headers after a commit carry the new bank's
       action, and no key of the new mode is inserted, so only the other key
       can list them. The scanner releases all four entries.
   * - ``sw_delete_in_flight``
     - full
     - A software delete takes the cycle right behind the crossing header of
       its key and removes the entry just inserted (release cause 3, same way
       and expiry). The source's next headers are counted from 1 and cross
       again. A second delete takes the cycle right ahead of another
       crossing, finds nothing, and the crossing inserts as usual.
   * - ``reset_first_cycle``
     - full
     - A one-cycle reset while records are held by a stalled collector,
       verdicts wait in the verdict FIFO, a mode commit, a window salt and a
       software op are pending and the time step flag is set. Both ready
       inputs rise during the reset. In the first cycle after it a
       descriptor is presented and a write and a read are taken. Reset values
       are read back, the descriptor is accepted at initialization done with
       sequence number 0, and no old verdict or record leaves.
   * - ``port_admission``
     - full
     - Port mode. Two sources send to port 443 of one server. The first
       source's key admits the port and the second's does not, so the first
       is counted and the second is untracked on both of its headers and holds
       no slot (a sketch read finds nothing). A port admitted only for the
       second source is then counted for both, and the second source's next
       header to port 443 is counted, so a sketch read of each slot gives a
       ones-count of 2.
   * - ``sweep_admission``
     - full
     - A source sweeps 10.0.0.0 to 10.0.0.127 in order under the threshold
       converted from 64 distinct destinations (46). Exactly 16 of the
       addresses are admitted for its key, the first of them at least the
       fourth. The headers before the first admitted address are untracked,
       the following ones are counted, the 46th counted address crosses with
       the drop action and every later header is listed, with one insert
       record.
   * - ``refused_across_windows``
     - full
     - Windows of 1 ms (20 cycles). A scanner crosses into a blacklist set
       of four live entries and is refused (reason 5, one overflow record).
       It sends in every third cycle, then in every cycle around the expiry
       tick of one entry 8 ms after it was inserted, across at least four
       window ends. Every header gets reason 6 with the drop action and no
       record. A sketch read after the third window end finds the slot
       reported and restamped with the current epoch. The first header of the
       expiry millisecond inserts (reason 4) with a release record (cause 2)
       and an insert record (cause 2) in the freed way, a later sketch read
       finds the slot freed, and later headers are listed.
   * - ``reported_slot_retired``
     - full
     - Windows of 1 ms (625 cycles) at scan interval 4, so a sketch pass
       takes about 52 windows. A scanner is refused by a full blacklist set
       and stops sending. A sketch read at age 127 finds its reported slot
       with the stamp of the crossing. A scan op clears the slot at its first
       visit from age 128. At age 256, when the stamp would match again, a
       sketch read finds nothing, and the source's next headers are untracked
       (a destination that is not admitted) and counted (an admitted one).
       The overdue flag stays clear.
   * - ``sweep_unaligned``
     - full
     - A window salt with W[7:4] = 1 (field rotation 19) is staged and takes
       effect at a window end. Then 192.0.2.1 sweeps 10.0.0.192 to 10.0.1.63
       in order under the threshold converted from 64 distinct destinations.
       The sweep crosses a /24 boundary and no aligned block, and the first
       admitted address must lie within the first 31. Headers before it are
       untracked, the following ones are counted, the crossing comes at the
       46th distinct bit with the drop action, and later headers are listed.
   * - ``refused_other_protocol``
     - full
     - Port mode with 1 ms windows. Before it crosses, a scanner's ICMP header
       is not counted and passes. The scanner crosses into a blacklist set of
       four live entries and is refused. Its ICMP headers in every third
       cycle over three window ends then get reason 6 with the drop action
       and no record, while ICMP from another source still passes. After a
       software delete frees a way, its next ICMP header inserts (reason 4,
       insert cause 2) and later UDP and ICMP headers are listed.
   * - ``two_reported_one_set``
     - full
     - Two scanners share a sketch set and a full blacklist set and are both
       refused, so both ways hold reported slots. A third source of that
       sketch set sends admitted destinations and is untracked, in that
       window and in the next, while both scanners get reason 6 (mirror). A
       sketch read finds the scanners in ways 0 and 1, still reported, and
       nothing for the third source.
   * - ``weaker_way_scanner``
     - full
     - At a threshold of 20, where a way is established at 6 ones, a benign
       source takes way 0 and a passing source takes way 1. The benign source
       sets 3 more bits, and two more passing sources and then a scanner
       replace way 1, each replacement lowering the benign activity by one,
       to 0. The benign source then sets one new bit and the scanner two, so
       the next admitted miss is refused by the less active benign way of 5
       ones, and the next miss of the same passing source replaces it. The
       scanner keeps its way with 3 ones. Each later scanner header sets a new
       bit and is followed by one to three admitted misses of passing sources,
       and in every fourth round the passing holder of way 0 sets a new bit
       first. The misses replace way 0 in turn, or are refused while its holder
       is active. The scanner
       crosses at its 20th bit with the drop action and one insert record,
       and a passing source takes the freed way. In a second set two benign
       sources hold 3 and 2 ones. A late scanner sends distinct bits every
       second cycle, and one benign source in turn sends a new destination
       ahead of each eighth scanner header, except while the scanner holds a
       slot of one bit. Neither holder is established at the late scanner's
       first admitted destination. The scanner takes a way there, or at its
       next header through the claim when that miss is refused, keeps it and
       crosses.
       Sketch reads of the sources of the first set come before and after the
       crossing, and of the second set at the end.
   * - ``weaker_way_limit``, ``weaker_way_limit_formal``
     - full, formal
     - One case per window of 1 ms, at a threshold of 12 and, after a commit,
       14, where a way is established at 4 ones in both. Two holders take ways
       0 and 1 and count, and admitted misses of one or two newcomers follow.
       A miss whose candidate is active is refused. A refusal takes a
       candidate that is not established beside an established way to an
       activity of 0, lowers any other candidate by one and leaves the other
       way alone, and the first miss after the activity reaches 0 replaces the
       candidate, so the way that the refusals spend is the one that is
       replaced. Beside an established way, a way of 3 ones at an activity of
       2 is refused once. A new bit of the candidate between the misses adds
       one refusal, and a repeated bit adds none. With both ways established, new bits of either
       holder between the misses decide later choices, so that one case sees
       six refusals before way 0 is replaced. A way that sets its fourth bit
       after a refusal becomes established and is refused again. Between two
       ways that are not established the less active way is the candidate.
       When both are at an activity of 0, the way without the newest flag is
       replaced although it holds more ones, and the next miss replaces the
       other way. At any other equal activity the way with fewer ones is the
       candidate, and way 0 when the counts are equal too. A replacement
       lowers the activity of the other way by one, so a holder of 3 ones at an
       activity of 2 loses its way to the next miss after two replacements
       beside it. A take of a free way beside a holder of 3 ones at an activity
       of 2 lowers it to 1 and gives the new slot an activity of 1. When the
       new holder then sets a second bit, the next miss is refused by the old
       holder and the miss after it replaces that holder. When it does not,
       the new slot with fewer ones is refused once and then replaced. At both
       thresholds a way of exactly 4 ones at an activity of 1 is established,
       so the miss chooses the other way at an activity of 2, which is refused
       once and goes to 0, and the next miss replaces it. A way of 3 ones in
       the same place is not established, so the miss replaces the less active
       way at once. The generator checks in the model
       the outcome of every miss, that every refusal writes the sketch, and
       sketch reads of all sources of the case.
   * - ``clear_way_limit``
     - full
     - Eight scanners are refused by a full blacklist set at a threshold of 3,
       four in way 0 and four in way 1, each beside a clear slot of one bit.
       A clear slot that takes its way after the scanner starts at an activity
       of 1, and one that takes it before starts at 0. After a commit to a
       threshold of 12, where a way is established at 4 ones, the clear
       holders set 0 to 4 new bits. Admitted misses, each followed by a header
       of the scanner (reason 6), choose the clear way and replace it when its
       activity is 0, so a clear slot of one bit at 0 is replaced by the first
       miss. A refusal takes a clear way that is not established to 0 and
       lowers an established one by one, so clear ways of 1 to 3 ones are
       refused once, and a clear holder with 4 new bits is refused three
       times, because the activity stops at 3. A new bit after the second miss
       adds one refusal, and a repeated bit after the first adds none. A clear
       holder of 3 ones that sets its fourth bit after the first refusal is
       established at an activity of 1 and is refused once more. Sketch reads
       of all sources find the reported slots unchanged.
   * - ``weaker_way_forwarded``, ``weaker_way_forwarded_formal``
     - full, formal
     - One case per window of 1 ms at a threshold of 14, where a way is
       established at 4 ones, with headers one per clock in one set. The item 1
       to 7 ahead of an admitted miss changes its outcome. In most cases a
       strong source holds way 0 with 7 ones and a weak one holds way 1, and
       the headers between repeat a bit of way 0 or set new bits of way 0, so a
       younger row of the set is forwarded as well. A new bit of a weak slot of
       one bit makes it active, and the miss is refused. The refusal of an
       earlier miss takes a weak slot of 2 ones from an activity of 1 to 0, and
       the miss replaces it. A software sketch insert in the free cycle 1 to 7
       items ahead rewrites the active weak slot with its own bitmap, or writes
       a new source with two bits into way 1 (1 and 3 items ahead), and the
       activity of 0 lets the miss replace it. Two further groups of cases
       start with neither way established, and their headers between repeat a
       bit of the way that is kept. When way 0 holds 2 ones at an activity of 1
       beside a new slot of one bit, an earlier miss replaces way 1 and lowers
       way 0 to 0, so the miss replaces way 0, which is not the newest. When
       both ways hold one bit at an activity of 0, an earlier miss replaces way
       0, which is not the newest, and sets its newest flag, so the miss
       replaces way 1. Each case ends with sketch reads of two of its sources.
   * - ``sw_insert_weaker_way``
     - full
     - A scanner is refused by a full blacklist set at a threshold of 3 in way
       1 beside a clear slot of one bit, and a commit then sets a threshold of
       12, where a way is established at 4 ones. Eight other sets check
       software sketch inserts against the next admitted misses. An insert of a
       new source replaces the way with fewer ones although it is the more
       active one (4 ones against 5), and way 0 at equal counts although way 1
       is the less active one. A hit insert of an active slot of 3 ones with 6
       bits writes an activity of 0, so the next miss replaces it instead of
       being refused. A refused slot rewritten by a hit insert with its own
       bitmap stays at an activity of 0 and is replaced by the next miss. A new
       source inserted with 2 bits beside an established way is replaced by the
       next miss. A new source inserted with 5 bits beside an active way of 3
       ones that is not established leaves that activity of 2 alone, so one
       miss is refused, which takes that way to 0, and the next replaces it. An insert writes a clear newest
       flag, so a new source of one bit inserted into way 0 beside a new slot
       of one bit, and a hit insert of the newest slot of one bit with its own
       bitmap, are both replaced by the next miss, which would otherwise
       replace way 1. In the scanner's set the clear holder reaches 6 ones, and
       an insert of a new source with 11 bits replaces the reported way, which
       has fewer ones. That source crosses at its next new bit. The result of
       each insert gives the way written, and sketch reads of the sources of
       the set follow each insert and the misses after it.
   * - ``late_scanner_locked_set``
     - full
     - Two benign sources of one sketch set count 8 and 6 destinations at the
       start of a window and stop, both with an activity of 3 and below the
       established level of 15 ones at a threshold of 46. 30 ms later in the
       same window a scanner of that set sends 128 destinations of distinct
       bits, one every second cycle. Its first admitted miss chooses the slot
       of 6 ones, which has fewer ones at equal activity, and is refused. The
       claim admits the scanner's next headers, and the next two are refused
       as well, each spending one step of that slot. The third replaces it at
       an activity of 0 and lowers the activity of the slot of 8 ones to 2.
       From the scanner's fourth bit
       on, a passing source sends an admitted destination behind every third
       scanner header. The slot of 8 ones refuses two of these misses, then
       they replace it and each other. The scanner keeps its way, crosses with the drop action and one
       insert record, and its later headers are listed.
   * - ``new_slot_returning_source``
     - full
     - At a threshold of 46, where a way is established at 15 ones, a benign
       source of 4 ones holds way 1. Way 0 passes from an earlier source
       through a second one to a holder of one bit, and each replacement lowers
       the benign activity by one, to 1. Within one window a scanner's first
       destination is admitted and replaces the holder, which lowers the benign
       activity to 0, and the replaced holder sends its admitted destination
       again before the scanner's next header. The scanner's new slot has the
       newest flag, so this miss replaces the benign way of 4 ones. The scanner
       sends 50 destinations of distinct bits, one every second cycle, and its
       second and third are not admitted. Each of its headers is counted, the
       46th crosses with the drop action and one insert record, and the later
       ones are listed. Sketch reads of the five sources are taken before the
       scanner, after the return and after the crossing. After the return the
       scanner holds way 0 and the returning source way 1, and after the
       crossing the scanner has no slot.
   * - ``new_slot_earlier_holder``
     - full
     - The same set-up, except that the scanner's second destination, which is
       not admitted, is counted before the earlier source, the first holder of
       way 0, sends its admitted destination again. The scanner's slot then
       holds 2 ones at an activity of 1 beside the benign way at 0, so that
       miss replaces the benign way, and the scanner is counted and crosses as
       in ``new_slot_returning_source``. The outcome does not depend on the
       newest flag, and the case guards the present rule.
   * - ``stale_activity_refusal``
     - full
     - At a threshold of 46, where a way is established at 15 ones, a benign
       source sets 9 bits in way 0 at the start of a window and a second one 16
       bits in way 1. Both then only revisit destinations of bits they hold
       that are not admitted, one header each every 3 ms, so way 0 keeps the
       activity of 3 from its early bits. 30 ms later in the same window a
       scanner of that set sends 60 destinations of distinct bits, one every
       second cycle, and only its 1st, 9th and 17th are admitted. Behind every
       third scanner header one benign source in turn sends a revisit. The
       first admitted miss is refused by way 0, which is not established
       beside an established way, so the refusal takes its activity of 3 to 0.
       The claim admits the scanner's 2nd header, which replaces way 0, so the
       scanner is counted from its 2nd header. It crosses at its 46th counted
       header with the drop action and one insert record, and the later
       headers are listed. A sketch read after the scanner's 11th header finds
       its 10 bits in way 0, no slot of the source of 9 ones and the
       established source in way 1.
   * - ``free_way_keeps_counting_scanner``
     - full
     - At a threshold of 46, where a way is established at 15 ones, three
       sources of one sketch set send within one window. A scanner sends 122
       destinations of distinct bits, one every second cycle. Its 12th is its
       first admitted destination and takes the free way 0, and its next six
       set new bits, so way 0 holds 7 ones with an activity of 3. A benign
       source then takes the free way 1 with an admitted destination, and a
       second benign source makes an admitted miss. None of the later
       destinations of the scanner is admitted until its 85th. The take of way
       1 lowers the activity of the scanner's way to 1 and gives the new slot
       an activity of 1. The second benign miss chooses way 1, which has fewer
       ones at equal activity, and is refused, which lowers way 1 to 0 and
       leaves the scanner's way alone. The scanner is
       counted from its 12th header on, crosses at its 57th with the drop
       action and one insert record, and its later headers are listed. Sketch
       reads of the three sources are taken after the scanner's 18th header,
       after the benign misses and at the end.
   * - ``refusal_keeps_refused_scanner``
     - full
     - At a threshold of 46, an established scanner holds way 0 of a sketch
       set with 31 ones and an activity of 3, and a benign source holds way 1
       with 3 ones, an activity of 3 and the newest flag. In the same window a
       second scanner of the set sends 120 destinations of distinct bits, one
       every second cycle. Its 37th is its first admitted destination and its
       80th the next one. Among the headers in between, the established
       scanner sets new bits until it crosses and frees way 0. The first
       admitted miss of the second scanner is refused by the benign way, which
       is not established beside an established way and goes to an activity
       of 0. The claim admits the next header, which replaces the benign way,
       so the second scanner is counted from its 38th header and crosses at
       its 83rd. Each scanner crosses once with the drop action and
       one insert record, and its later headers are listed. Sketch reads of
       the three sources are taken before the second scanner, after its first
       admitted miss, after the crossing of the established scanner and at
       the end.
   * - ``latency_200k``
     - full
     - 200,000 headers at one per clock from 3,000 sources with skewed rates,
       pair mode with the IPv6 fold, verdict ready high. Every descriptor is
       accepted in consecutive cycles and every verdict comes 11 cycles later.
   * - ``accuracy_1``
     - full
     - The accuracy trace of seed 1 (below), so the RTL's verdicts, and with
       them its figures, are the model's. The generator checks that every
       scanner and at most 0.1% of the benign sources are blocked.
   * - ``accuracy_stress_11``
     - full
     - The stress variant of seed 11 (below), with the sketch about 85% full,
       checked as ``accuracy_1``.
   * - ``accuracy_stress_346``
     - full
     - The stress variant of seed 346 (below), with the sketch about 85% full,
       checked as ``accuracy_1``. On this trace a new scanner slot ties with an
       older slot of one bit, both at an activity of 0.
   * - ``accuracy_late_stress_7``
     - full
     - The late stress variant of seed 7 (below), with every scanner header
       in the last fifth of the trace and the sketch about 85% full, checked
       as ``accuracy_1``.

Accuracy trace
--------------

The accuracy trace is defined here before anything is measured on it and is
built by ``dv/model/accuracy.py`` from a seed. The trace and each of its
variants (below) run on the seeds listed here.

.. list-table::
   :header-rows: 1

   * - Variant
     - Seeds
   * - Trace
     - 1 to 5, 26, 73, 426, 1577, 1656, 2363, 5643, 5946
   * - Stress
     - 1 to 5, 11, 12, 26, 58, 73, 346, 416, 426, 949, 1577, 1656, 2059,
       2930, 3142, 3397, 5012, 5643, 5946
   * - Late
     - 1 to 5, 13, 25, 26, 48, 73, 103, 110, 157, 198
   * - Late stress
     - 1 to 5, 7, 25, 26, 39, 48, 59, 73, 76, 97, 147, 148, 161, 175, 179,
       190, 728, 942, 1230, 2059, 2814, 3142, 4206, 5333, 5681, 5930

Seeds 26 and 73 are traces on which a scanner misses by admission alone
(below). Each other seed from 6 to 2,000 is a trace on which a scanner's slot
is contested in one of the ways that the replacement rule must handle: a new
slot beside an older one when a source that lost its way returns, a holder
whose activity is old beside an established way, two sources counting in one
set, a set whose holders stopped before a late scanner arrives, or a scanner
refused beside an established way long before its next admitted destination.
The seeds above 2,000 are every trace of seeds 2,001 to 6,000 on which a
sequential model of the Sketch section misses a scanner by replacement under
the present rule or under the rule before the claim (design review,
Replacement rule).

* 14,000 distinct IPv4 sources drawn at random. The first 50 in a shuffled
  order are scanners.
* A scanner has 128 distinct random destinations and sends to each exactly
  once.
* A benign source has 1 + floor(E) distinct random destinations, where E is
  exponential with mean 3, capped at 32. It sends to each once.
* The remaining headers up to 200,000 go to benign sources drawn uniformly,
  each to one of the source's own destinations drawn uniformly.
* All 200,000 headers are shuffled into one random order and presented one
  per clock after initialization, TCP with destination port 443, key mode
  IPv4 /32 and counted field destination address, all within one window of
  1 s.

A distinct count of 64 is converted by the specification's rule for
admission, 128 x (1 - (127/128)^(64 - 7)) = 46.1, to a threshold of 46.

Sources are scored against their exact distinct counts. A source with at
least 64 distinct destinations (every scanner) should be blocked, and a source
with at most 32 (every benign source) should not. A source counts as blocked
when it receives at least one verdict with the block action. Sketch writes
are counted per item in the model (a row written by a header, whether for a
new bit, an allocation, a freed slot, a reported flag or a refused miss that
lowers the activity) and divided by the number of benign headers for the
benign part. The worst seed of each variant is the result. The targets are
at least 99% of scanners blocked, at most 0.1% of benign sources blocked and
at most 0.15 sketch writes per benign header.

Admission alone misses a scanner now and then. Suppose a scanner keeps a
slot that nothing replaces from its first admitted destination, each
destination is admitted with a probability of 1/8 independently, and every
destination from the first admitted one on sets a uniformly random bit. The
scanner then ends below 46 ones with a probability of 7.4 x 10^-5, and a
trace of 50 scanners misses at least one with a probability of 3.7 x 10^-3.
``accuracy.py`` computes both figures exactly, from the occupancy
distribution of the bitmap summed over the position of the first admitted
destination, and prints them. For every scanner that a seed misses it also
prints the ones that such a slot would have reached with the admission bits
and bitmap bits of the model. A miss below 46 is a miss by admission alone,
and any other miss is caused by the replacement rule.

The stress variant (``--stress``) keeps the trace, its scoring and the
targets, and adds 55,000 benign sources that fill the sketch. They are drawn
like the trace's benign sources, from a second random stream of the seed and
with addresses apart from the trace's. Each sends to each of its destinations
once, and their headers are placed at random positions in the trace with the
trace's own order kept, about 394,000 headers in all. The figures are those
of the trace's own sources and headers.

The late variant (``--late``) keeps the trace or its stress variant, the
scoring and the targets, and moves every scanner header into the last 20% of
the headers. The 6,400 scanner headers take random positions there, drawn
from a further random stream of the seed, and the scanner headers and the
other headers each keep their own order. Most benign sources of a set have
then sent their last header before a scanner of that set starts, so the
variant shows whether a way held by a source that has stopped keeps a late
scanner untracked.

Accuracy results
----------------

``make accuracy`` runs ``python3 dv/model/accuracy.py --stress --late`` on the
model, every variant on each of its seeds, 80 runs in all. It fails when a
target is missed on any seed. Occupancy is the share of the 16,384 sketch
slots that are valid at the end.

.. list-table::
   :header-rows: 1

   * - Trace
     - Seed
     - Scanners blocked
     - Benign sources blocked
     - Sketch writes per benign header
     - Occupancy at the end
   * - Accuracy
     - 1
     - 100%
     - 0
     - 0.1122
     - 27.1%
   * - Accuracy
     - 2
     - 100%
     - 0
     - 0.1146
     - 27.6%
   * - Accuracy
     - 3
     - 100%
     - 0
     - 0.1160
     - 27.8%
   * - Accuracy
     - 4
     - 100%
     - 0
     - 0.1152
     - 27.1%
   * - Accuracy
     - 5
     - 100%
     - 0
     - 0.1163
     - 27.7%
   * - Accuracy
     - 26
     - 98%
     - 0
     - 0.1166
     - 27.2%
   * - Accuracy
     - 73
     - 98%
     - 0
     - 0.1136
     - 27.0%
   * - Accuracy
     - 426
     - 100%
     - 0
     - 0.1166
     - 27.4%
   * - Accuracy
     - 1577
     - 100%
     - 0
     - 0.1122
     - 27.0%
   * - Accuracy
     - 1656
     - 100%
     - 0
     - 0.1132
     - 27.1%
   * - Accuracy
     - 2363
     - 100%
     - 0
     - 0.1144
     - 27.1%
   * - Accuracy
     - 5643
     - 100%
     - 0
     - 0.1123
     - 27.2%
   * - Accuracy
     - 5946
     - 100%
     - 0
     - 0.1161
     - 27.4%
   * - Stress
     - 1
     - 100%
     - 0
     - 0.1253
     - 86.0%
   * - Stress
     - 2
     - 100%
     - 0
     - 0.1283
     - 85.7%
   * - Stress
     - 3
     - 100%
     - 0
     - 0.1292
     - 85.5%
   * - Stress
     - 4
     - 100%
     - 0
     - 0.1280
     - 86.0%
   * - Stress
     - 5
     - 100%
     - 0
     - 0.1308
     - 86.1%
   * - Stress
     - 11
     - 100%
     - 0
     - 0.1271
     - 85.1%
   * - Stress
     - 12
     - 100%
     - 0
     - 0.1288
     - 85.4%
   * - Stress
     - 26
     - 98%
     - 0
     - 0.1284
     - 85.1%
   * - Stress
     - 58
     - 100%
     - 0
     - 0.1274
     - 86.1%
   * - Stress
     - 73
     - 98%
     - 0
     - 0.1260
     - 85.5%
   * - Stress
     - 346
     - 100%
     - 0
     - 0.1284
     - 85.8%
   * - Stress
     - 416
     - 100%
     - 0
     - 0.1275
     - 85.6%
   * - Stress
     - 426
     - 100%
     - 0
     - 0.1293
     - 85.3%
   * - Stress
     - 949
     - 100%
     - 0
     - 0.1285
     - 85.3%
   * - Stress
     - 1577
     - 100%
     - 0
     - 0.1257
     - 85.8%
   * - Stress
     - 1656
     - 100%
     - 0
     - 0.1265
     - 85.5%
   * - Stress
     - 2059
     - 100%
     - 0
     - 0.1263
     - 85.6%
   * - Stress
     - 2930
     - 98%
     - 0
     - 0.1281
     - 85.8%
   * - Stress
     - 3142
     - 100%
     - 0
     - 0.1256
     - 85.7%
   * - Stress
     - 3397
     - 100%
     - 0
     - 0.1270
     - 85.5%
   * - Stress
     - 5012
     - 98%
     - 0
     - 0.1248
     - 85.1%
   * - Stress
     - 5643
     - 100%
     - 0
     - 0.1261
     - 85.6%
   * - Stress
     - 5946
     - 100%
     - 0
     - 0.1295
     - 85.6%
   * - Late
     - 1
     - 100%
     - 0
     - 0.1121
     - 27.1%
   * - Late
     - 2
     - 100%
     - 0
     - 0.1146
     - 27.6%
   * - Late
     - 3
     - 100%
     - 0
     - 0.1159
     - 27.7%
   * - Late
     - 4
     - 100%
     - 0
     - 0.1152
     - 27.1%
   * - Late
     - 5
     - 100%
     - 0
     - 0.1163
     - 27.7%
   * - Late
     - 13
     - 100%
     - 0
     - 0.1144
     - 27.4%
   * - Late
     - 25
     - 100%
     - 0
     - 0.1167
     - 27.5%
   * - Late
     - 26
     - 98%
     - 0
     - 0.1166
     - 27.2%
   * - Late
     - 48
     - 100%
     - 0
     - 0.1147
     - 27.4%
   * - Late
     - 73
     - 98%
     - 0
     - 0.1134
     - 27.0%
   * - Late
     - 103
     - 100%
     - 0
     - 0.1157
     - 27.3%
   * - Late
     - 110
     - 100%
     - 0
     - 0.1135
     - 27.1%
   * - Late
     - 157
     - 100%
     - 0
     - 0.1172
     - 27.8%
   * - Late
     - 198
     - 100%
     - 0
     - 0.1158
     - 27.1%
   * - Late stress
     - 1
     - 100%
     - 0
     - 0.1253
     - 85.8%
   * - Late stress
     - 2
     - 100%
     - 0
     - 0.1282
     - 85.5%
   * - Late stress
     - 3
     - 100%
     - 0
     - 0.1292
     - 85.4%
   * - Late stress
     - 4
     - 100%
     - 0
     - 0.1280
     - 85.9%
   * - Late stress
     - 5
     - 100%
     - 0
     - 0.1309
     - 86.0%
   * - Late stress
     - 7
     - 100%
     - 0
     - 0.1263
     - 85.8%
   * - Late stress
     - 25
     - 100%
     - 0
     - 0.1296
     - 85.9%
   * - Late stress
     - 26
     - 98%
     - 0
     - 0.1284
     - 85.0%
   * - Late stress
     - 39
     - 100%
     - 0
     - 0.1235
     - 85.2%
   * - Late stress
     - 48
     - 100%
     - 0
     - 0.1281
     - 85.4%
   * - Late stress
     - 59
     - 100%
     - 0
     - 0.1268
     - 85.0%
   * - Late stress
     - 73
     - 98%
     - 0
     - 0.1259
     - 85.4%
   * - Late stress
     - 76
     - 100%
     - 0
     - 0.1296
     - 85.7%
   * - Late stress
     - 97
     - 100%
     - 0
     - 0.1254
     - 85.1%
   * - Late stress
     - 147
     - 100%
     - 0
     - 0.1264
     - 85.5%
   * - Late stress
     - 148
     - 100%
     - 0
     - 0.1267
     - 85.7%
   * - Late stress
     - 161
     - 100%
     - 0
     - 0.1277
     - 85.1%
   * - Late stress
     - 175
     - 100%
     - 0
     - 0.1230
     - 85.5%
   * - Late stress
     - 179
     - 100%
     - 0
     - 0.1300
     - 85.6%
   * - Late stress
     - 190
     - 100%
     - 0
     - 0.1338
     - 85.8%
   * - Late stress
     - 728
     - 100%
     - 0
     - 0.1295
     - 85.7%
   * - Late stress
     - 942
     - 100%
     - 0
     - 0.1270
     - 85.3%
   * - Late stress
     - 1230
     - 100%
     - 0
     - 0.1270
     - 85.6%
   * - Late stress
     - 2059
     - 98%
     - 0
     - 0.1263
     - 85.5%
   * - Late stress
     - 2814
     - 100%
     - 0
     - 0.1275
     - 85.7%
   * - Late stress
     - 3142
     - 100%
     - 0
     - 0.1256
     - 85.6%
   * - Late stress
     - 4206
     - 98%
     - 0
     - 0.1252
     - 85.6%
   * - Late stress
     - 5333
     - 100%
     - 0
     - 0.1273
     - 85.6%
   * - Late stress
     - 5681
     - 98%
     - 0
     - 0.1309
     - 85.1%
   * - Late stress
     - 5930
     - 100%
     - 0
     - 0.1290
     - 85.0%

Every variant meets the benign and sketch-write targets on every seed. The
scanner target is met on every seed but seeds 26 and 73 of every variant,
stress seeds 2930 and 5012 and late stress seeds 2059, 4206 and 5681, on each
of which 49 of the 50 scanners are blocked, so ``make accuracy`` fails. The
misses of seeds 26 and 73 are by admission alone. The missed scanner of seed
26 (22.181.254.25) is first admitted at its 75th destination, so even a slot
that nothing replaced from there would end with 45 ones against the threshold
of 46. The missed scanner of seed 73 (45.40.41.40) is first admitted at its
77th destination and would end with 44 ones. The stress and late variants keep
the destinations of every scanner in their order, so the same scanner misses
in every variant of the seed.

The other five misses are caused by the replacement rule, each in a case of
the design review (Replacement rule) that the present rule does not fix.

.. list-table::
   :header-rows: 1

   * - Variant
     - Seed
     - Missed scanner
     - First admitted destination
     - Ones with a slot of its own
     - Cause
   * - Stress
     - 2930
     - 114.37.158.173
     - 19
     - 68
     - Established, it pauses at 35 ones, is drained by refused misses of
       returning benign sources and is replaced (RR-21).
   * - Stress
     - 5012
     - 96.225.193.141
     - 64
     - 48
     - Refused beside two young ways, it loses the claim to a second refusal
       in the set and is next admitted at its 73rd destination (RR-28).
   * - Late stress
     - 2059
     - 135.247.92.48
     - 70
     - 47
     - Refused twice beside two young ways that are not established, it
       loses two headers against a margin of one (RR-19).
   * - Late stress
     - 4206
     - 198.207.104.9
     - 1
     - 85
     - Two late scanners beside an established source that has stopped
       replace each other through the claim (RR-26).
   * - Late stress
     - 5681
     - 71.205.109.250
     - 26
     - 73
     - A returning benign source replaces its new slot before its next
       header (RR-20).

The worst figures are 98% of the scanners blocked, no benign source blocked,
and 0.1166 sketch writes per benign header on the trace (seeds 26 and 426),
0.1172 on the late variant (seed 157), 0.1308 on the stress variant (seed 5)
and 0.1338 on the late stress variant (seed 190). No extra source of a stress
variant is blocked either. Counted over every benign header of the stress
variants, the extra ones included, the writes are 0.2038 to 0.2104 per header,
because an extra source sends to each destination once and repeats none.

The RTL ran the trace of seed 1 (``accuracy_1``), the stress variant of seeds
11 and 346 (``accuracy_stress_11``, ``accuracy_stress_346``) and the late
stress variant of seed 7 (``accuracy_late_stress_7``) with every verdict equal
to the model's, so its figures for those four runs are the model's. The other
seeds were run on the model only.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults. They are
deliberate test bugs and never part of the product. ``dv/mutants/draw.py``
drew them across the units: it lists the lines that carry an operator from a
fixed list (``==``, ``!=``, ``&&``, ``||``, ``>=``, ``<``, ``1'b1``,
``1'b0``, ``+``, ``!``, ``&``), picks lines with ``shuf`` from a fixed random
source, and writes the first operator of each line swapped. The first draw
took 15 lines that a keyword rule called control and 15 others. The table was
committed before any run. A row leaves it only when it no longer builds or
its line is gone, and later draws only add rows, on lines not drawn before in
any block's table (``draw.py --add``).

The keyword rule only chooses the pool of a draw. The class column is set
by reading each row's line in its module. A line is control when it decides
whether, when or which: a handshake, a valid flag, an enable or strobe, a
state or counter that schedules work, a select, a reset branch, or the
choice of an error or response. It is data when it computes a value that is
carried or stored, such as a key field, a time, a counter increment or a
block duration. Correcting a class is not a new draw. Reading set M02 (the
valid flag of a written sketch slot) to control, which left 24 control rows
and 6 data rows.

The modules shared by both blocks (FIFOs, RAM wrappers, time base, event
FIFO, AXI4-Lite slave, remainder network, scan schedule, sweep and verdict
output) are drawn in this table only, and their top-level rows run the scan
detector's scenarios. The runner takes the scenarios of one block per table,
and this table already held the other shared modules.

The table changed with the rows listed below. The ``line`` column gives each
row's current line, and the runner finds the line by its text, nearest to
that number.

.. list-table::
   :header-rows: 1

   * - Rows
     - Change
   * - M09, M13
     - Left the table, because their lines are gone (the sketch hit term is
       now computed with the held rule in a function, and the sketch read
       decision of ``shm_top`` no longer tests whether a header is counted).
   * - M10, M14
     - Left the table when the scan schedule, sweep and verdict output moved
       into shared modules. The credit line now takes the initialization
       flag as a port and the overdue line names the sweep pointer, so
       neither text is found.
   * - M05, M06, M28
     - Followed their lines into ``shm_scan_sched`` (the scan wait flag) and
       ``shm_verdict_out`` (the hold flag and its reset branch).
   * - M31, M32
     - Added by ``--add --count 2 --seed shamisen-2``.
   * - M33 to M37
     - Added on the new shared modules with ``--add --files`` and
       ``--seed shamisen-3``, one control row on each of ``shm_scan_sched``,
       ``shm_sweep`` and ``shm_verdict_out`` (``--control-only``) and one data
       row on each of the first two (``--data-only``). ``shm_verdict_out``
       has no data line that carries an operator of the list.
   * - M38 to M54
     - Added by ``--add --data-only --count 17 --seed shamisen-4`` to
       restore the half.

A data-only draw takes lines that the keyword rule calls data and that
carry none of a second list of decision words (reset, error, strobe, timer,
pointer, select and similar), and each added row is read like the others.
All 22 added rows read as drawn. The table holds 50 rows, 25 control and 25
data.

``make mutants`` (``dv/mutants/run.py``) copies the committed tree once per
row, applies the fault, and runs the row's test: the unit testbench of the
sketch, the blacklist or the RAM wrapper at both sizes, or every top-level
scenario (``top:all``). A mutant is killed when its test fails, including by
an assertion or the cycle watchdog. A build error or a wall-clock time-out is
no kill: the test runner exits with 3 when time-outs are its only failures,
and the mutant runner then reports the row as timed out, which counts as a
failure of ``make mutants`` like a survivor. A survivor needs a new test, or
an equivalence argument in ``dv/mutants/waivers.txt``, where at most two rows
may stand. A survivor that has neither stays in the table as a known issue,
listed with its reason in ``dv/mutants/known_survivors.txt`` (for the meter
``dv/vol/known_survivors.txt``). It runs every scenario like a waived row,
and the runner counts it apart from the killed and the waived rows and does
not fail the target on it. ``make mutants MUTANT_ARGS="--only M01 M02"``
runs a part of the table.

The runner first prepares the unmutated tree. It generates the scenarios
once into ``build/mutants/stimulus``, or takes them from ``--stimulus``,
builds both testbenches that the top-level rows use, and runs every unit
test that the unit rows use. A unit run that fails without a fault stops the
target, because no row could then be judged by it. The mutant builds are the
coverage builds: ``build/cov/tb`` and ``build/cov/tb_formal`` for a
top-level row, and the coverage target of its unit run
(``cov-unit-sketch_full`` for example) for a unit row. They are split by
module (``VLT_SPLIT`` in ``dv/tb/tb.mk``, which turns off module inlining and
the DFG pass and writes one C++ file per module and function group), so a
row recompiles only the files of the module it changes and takes every
other object from ccache. In ``make ci`` the builds of the unmutated tree
take their objects from the coverage stage.

A mutant of a top-level test stops at its first failing scenario
(``run_tests.py --first-failure``), because one failure kills it. Its
scenarios run one at a time in the job slot of the row, so that nothing runs
on after the kill. The scenario that killed the row before runs first. These
first kills are listed in ``dv/mutants/kills.tsv``, which is generated: the
runner writes the table to ``build/mutants/kills.tsv`` after every run, and
a stale entry changes only the order. Then come the formal-size scenarios,
smallest stimulus first, and only a row that they do not kill gets the
full-size build and the full-size scenarios. When the listed scenario is a
full-size one, the full-size testbench is built and run first. A waived row
is expected to survive, so it builds both sizes and runs every scenario,
largest first and side by side, and it starts before the other rows together
with the unit rows. Rows run in parallel, each in its own copy, within the
job slots of make. Once a row is judged, its copy of the tree and its builds
are deleted and only its logs stay. A run of the 37 top-level rows, two at a
time (``make mutants MUTANT_ARGS="--jobs 2 --only ..."`` with their ids),
kept at most 946 MB in ``build/mutants``, of which 376 MB were the builds of
the unmutated tree. It killed 36 rows, each with a formal-size scenario, and
M04 survived as waived.

After the scan schedule, sweep and verdict output became shared modules,
the table was committed and then run with ``run.py --only`` in two parts on
the same tree, two rows at a time. The 25 new and moved rows (M05, M06, M28
and M33 to M54) ran first, in 875 s, and the 24 other rows that are not
waived followed, in 898 s. All 49 were killed. Each top-level row failed a
formal-size scenario, so none needed the full-size build, and each unit row
failed its unit testbench at the full size. The table below names the first
test that failed for each row.

.. list-table::
   :header-rows: 1

   * - Killed by
     - Rows
   * - ``bsalt_store_formal``
     - M01, M03, M07, M17, M21, M22, M25, M26, M32, M35, M38, M42, M44,
       M48, M53, M54
   * - ``collector_stall_sweep``
     - M19, M24, M27, M33, M36, M37, M43, M50, M52
   * - ``release_random_formal_1``
     - M29, M39, M40, M46, M49
   * - ``counter_reads_formal``
     - M15, M18
   * - ``starve_formal``
     - M05, M34
   * - ``random_formal_2``
     - M06, M28
   * - Sketch unit testbench
     - M02, M11, M16, M20, M23, M41, M47, M51
   * - Blacklist unit testbench
     - M12, M30, M31, M45
   * - RAM wrapper unit testbench
     - M08

When the configuration bank commit and the window-salt stage became the
shared module ``shm_bank_commit``, the lines of M24 (the stage register's
reset) and M27 (the pending flag's and bank select's reset) moved into it
with their rows. The meter's row V28 kept its line under a new number. The
three rows were then run again alone with ``run.py --only``, and all three
were killed: M24 and M27 first by ``collector_stall_sweep``, V28 by
``count_saturation`` as before.

One row is waived as equivalent: M04, the credit term of the descriptor
ready, which counts other items. The hold flag already closes the input
whenever the verdict FIFO holds a verdict (``backlog_holds_input``, now in
``shm_verdict_out``), so the term is true whatever it counts. The waiver of
M14 left with its row. M04 runs every scenario at the full size, which takes
longest, and it was not run again after the shared modules.

Continuous integration
----------------------

``make ci`` runs its stages as targets of one ``make -k -j$(nproc)``. They
run side by side, except that the mutant stages start once the coverage
stages have ended. They then take the scenarios that coverage generated
(``--stimulus``), and their unit rows find the coverage builds of the unit
testbenches in ccache. Every runner takes its job slots from the jobserver
of that make. The stages are the targets listed in six Makefile variables.

.. list-table::
   :header-rows: 1

   * - Variable
     - Targets
     - Count in the summary
   * - ``CI_LINT``
     - ``lint`` (one run per profile and tool)
     - one check
   * - ``CI_ELAB``
     - ``elab``
     - one check
   * - ``CI_TEST``
     - none
     - none
   * - ``CI_COVERAGE``
     - ``coverage``
     - every scenario and unit run, plus one failure when a coverage target is missed
   * - ``CI_FORMAL``
     - ``formal`` (one target per group)
     - every group
   * - ``CI_MUTANTS``
     - ``mutants``
     - every killed row as passed, every survivor that is not waived as failed

``make coverage`` builds the testbench at both sizes and the five unit
testbenches once, with coverage and assertions on, and runs every scenario
and unit run of ``make test`` on them. Its pass count is the test result of
the run, so ``CI_TEST`` is empty and no scenario is generated or run twice
for the same testbench. The mutant rows rebuild the coverage testbenches on
their own copies, and the formal groups build their own models.

Each stage writes its output to ``build/ci/<stage>.log`` and prints one line
when it ends, with its status, wall time and processor time. A failed stage
also prints the end of its log, and it ends without an error of its own so
that the stages ordered after it still run. ``dv/ci_summary.py`` then prints
a table of the stages and a closing line ``N passed, M failed``, which adds
up the last count line of every stage log. A stage without a count line
counts as one check, and a stage that failed with no failure in its count
adds one. ``make ci`` fails when anything failed, and ``.ci/run`` repeats
the closing line after make's own messages.

A block added to the repository includes its own make file in the Makefile
and appends its targets to these variables, for example ``CI_LINT +=
vol-lint``, before the ordering rule at the end of the Makefile. Its stages
then run beside the others in the same jobserver. When its coverage target
runs its tests, as here, only the coverage target is appended. Its mutant
stage takes its scenarios from its coverage run by a line such as
``ci-stages: export VOL_MUTANT_ARGS += --stimulus $(VOL_COV_DIR)/tests``, and
its entry in ``BLOCKS`` of ``dv/mutants/run.py`` names its table, runner,
testbench folder and unit targets.

The long runs stay out of CI: ``make accuracy``, ``make synth``, ``make
pnr`` and ``make gls``.
