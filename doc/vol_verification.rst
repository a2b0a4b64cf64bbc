Volumetric meter verification
=============================

The meter is verified against one transaction-level reference model written
in Python from the Volumetric meter specification, the Volumetric meter
interface document and the Volumetric meter hashes document. The model
writes the stimulus of a scenario and every handshake that the meter must
make into files, and the directed SystemVerilog testbench of the scan
detector (``tb_top``) drives the files into ``shm_vol_top`` under Verilator
and compares every handshake with its cycle. The two units with the most
state, ``shm_vol_cms`` and ``shm_vol_pol``, also have testbenches of their
own.

Reference model
---------------

The model lives in ``dv/vol/model`` and needs Python 3.11, NumPy and galois.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``vol_params.py``
     - Size profiles (full, layout, formal), constants of ``shm_vol_pkg``,
       codes of reasons, records and ops, and the register map
   * - ``vol_hash.py``
     - Keys by direction and prefix length, and the salted remainders of the
       row indexes and the policer set. Generators and rotation tables are
       read from the generated package ``rtl/shm_vol_hash_pkg.sv``.
   * - ``vol_tables.py``
     - Sketch and policer table, changed by one item at a time: headers,
       software ops, scan ops and initialization writes
   * - ``vol_model.py``
     - Cycle scheduler around the tables, the register file and both FIFOs
   * - ``vol_stim.py``
     - Descriptor words and the writers of the test files
   * - ``scenarios.py``
     - Scenario generators and the checks that each scenario reaches its case
   * - ``vol_plan_cases.py``
     - Further generators of this test plan (quiet period, event room,
       commits against headers in flight)
   * - ``selfcheck.py``
     - Hash self-check against galois
   * - ``vol_accuracy.py``
     - Detection and policing accuracy traces and their figures

The table model is sequential. Each item sees the state left by every older
item, which is what the specification defines as the result of forwarding
and of the exact policer state at S8, so the model keeps no pipeline of its
own. A header that is live in its policer set is checked against its
entry's bucket, with the refresh of an exceeding non-static entry.
Otherwise it is counted in all four rows and, when every row reaches the
threshold, inserts with the way order of the specification. The early
lookup at S4 changes no handshake, so the model does not represent it.
Table contents before initialization are undefined, so the model starts
its tables with values that differ from empty rows, and a read of them
before initialization would show.

The scheduler steps one cycle at a time. It takes the time bus, both ready
inputs, descriptors and register requests from the stimulus and places
every item at S0 by the slot rules: initialization writes, descriptor
acceptance by the ready rule (hold flag, verdict FIFO count and headers in
flight), a pending software op under the event room rule, and due scan ops
with the 4-cycle gap and the sketch-only fallback. Each item takes its
context at S0 (millisecond time, monotonic time, epoch, bank, window salt
select, policer salt generation, sweep pointer and pass age flags), its key
and increment at S1, and its row indexes and policer set at S2, with the
window salt named by its select and the policer salt in force in that
cycle. Its table decisions are made at S8 against the policer salt
generation of that cycle, its records enter the event FIFO at the end of S9
with free entries counted at the start of the cycle, its software result is
visible from S10, and its verdict reaches the port or the verdict FIFO at
S11. The scheduler also keeps the millisecond clock and its step rule, the
monotonic clock, window ends, window salt staging, commit application, the
scan timer and due counter, the pass ages and every register.

Each counter and ``POL_OCCUPANCY`` change is scheduled for the cycle in
which the interface document (Register timing) makes it visible, counted
from the acceptance of the item behind it, and is applied before the reads
of that cycle. A register read returns the model's value in the cycle of
its AR handshake, so every read has an expected value.

Where the documents leave a choice open, the model takes these readings.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - Due scan ops
     - A scan op falls due in the cycle the timer reaches the interval and
       can be injected from the next cycle. The due counter is
       min(15, count + due - injected).
   * - Hold flag
     - The verdict FIFO count that clears the hold flag is the count at the
       start of the cycle.
   * - Pass ages
     - A pass ends in the cycle the scan op for the last sketch index is
       injected. Pass ages count window ends only from the cycle
       initialization is done.
   * - Window salt
     - A salt staged in the cycle of a window end waits for the next window
       end.
   * - Mid-test reset
     - Every descriptor and register request listed above the ``RST`` line
       is dropped, whether it was being presented or still waiting. A
       request listed below it is presented from the first cycle after the
       reset. A response due during the reset is not sent.

Hash self-check
---------------

``python3 dv/vol/model/selfcheck.py`` stops with an error when any of these
fails:

* galois confirms that each of the four row generators and the policer
  generator is irreducible and of degree 32, and that no two are equal,
* every rotation in the tables lies in 0 to 71,
* the examples of the Volumetric meter hashes document give their row
  indexes and policer sets,
* at every size, the remainders, row indexes and policer sets of random
  keys and salts agree with a galois division of the rotated and salted
  key times x^32,
* the keys of random descriptors, at random directions and prefix lengths,
  agree with keys built field by field from the address bits.

``dv/vol/run_tests.py`` runs the same check on 200 vectors before it
generates anything and generates nothing if it fails.

Testbench
---------

The meter runs on the testbench of the scan detector, ``tb_top``, built on
the meter's file list ``dv/vol/tb/tb.f`` with the meter's header
``dv/vol/tb/tb_block.svh`` (see Shamisen-SCD verification, Testbench). It
reads the five files of a scenario, whose format is that of the scan
detector (see Shamisen-SCD verification, Test files), with the frame length
carried in the descriptor word. It drives the parser, the time bus, the
verdict sink, the collector and the CPU from them, and it holds every
request until it is taken. It compares every descriptor handshake, verdict,
record, write response and read response with the expected cycle and value.

The testbench also checks, in every cycle:

* that no ready or valid output is high while ``i_rst_n`` is low,
* that the verdict, the record, the write response and the read response
  hold their values while valid is high and ready is low,
* that nothing is outstanding 20,000 cycles after the ``END`` line.

Three concurrent assertions run from the last reset on. They are placed in
``tb_vol_stream``, which the meter's file list binds into ``shm_vol_top``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``verdict_in_order``
     - Every verdict taken carries the next sequence number modulo 1024
   * - ``verdict_fixed_latency``
     - Until the verdict stream first stalls, verdict valid is high exactly
       11 cycles after each descriptor handshake
   * - ``input_never_stalls``
     - Once the input has opened and until the verdict stream first stalls,
       ``o_s_axis_desc_tready`` stays high

The testbench is built with ``--assert``, so the assertions of the RTL run
in every scenario too. Registers and RAM models start from random values
(``+verilator+rand+reset+2``) with a seed derived from the scenario name,
so no scenario depends on initial values. The testbench prints one line per
mismatch, then ``PASS <name>`` or ``FAIL <name> <count>``, and exits
non-zero on a failure.

Running
-------

``make -f dv/vol/vol.mk vol-test`` builds the testbench at the full and
formal sizes and both unit testbenches, runs the units, and then runs
``python3 dv/vol/run_tests.py``. The runner regenerates every scenario of
``dv/tests/cases/vol`` into ``build/vol_tests``, runs the simulator of the
scenario's size on each, and prints ``N passed, M failed`` as its last
line, with the unit results added (``--unit-results``). A scenario passes
only when the simulator exits with zero and prints ``PASS <name>``. A
generation error, a missing simulator, a crash or a time-out counts as a
failure. ``--only`` picks scenarios, ``--generate-only`` stops after the
files, ``--stimulus`` runs the files of an earlier run, and
``--first-failure`` stops starting scenarios after the first failure, the
formal-size ones first. When time-outs are its only failures the runner
exits with 3. ``BUILD``, ``VOL_JOBS`` and ``TB_VLT_JOBS`` set the build
folder and the parallel runs. Started by ``make -jN``, the runner takes its
job slots from make's jobserver as the scan detector's runner does, and
``VOL_JOBS`` (every core unless given) applies only without a jobserver.

Scenarios that fail on the current RTL are listed in
``dv/vol/known_failures.txt`` with a reason. A listed scenario that fails
in simulation is reported and left out of the count, one that passes counts
as a failure, and a listed name without a case file is a failure.

A case file is a small JSON object with the scenario name, the generator,
the size, the seed, generator parameters and a one-line description. The
bus of most scenarios runs faster than real time (1 to 40 microseconds a
cycle), so that windows, expiry and policer passes fit into a few thousand
cycles. Initialization takes 4,107 cycles at the full size and 15 at the
formal size.

Scenarios
---------

Every scenario checks every handshake of the meter with its cycle. The
generator also checks on the model's output that the scenario reaches its
case, and refuses to write a scenario that misses it. The Checks column
lists those generator checks. Scenarios are at the full size unless marked
formal.

.. list-table::
   :header-rows: 1
   :widths: 16 32 32 20

   * - Scenario
     - Set-up
     - Checks
     - Covers
   * - ``prefix_stream``
     - One IPv4 /24 prefix sends every cycle, first 10,417 frames of 1,500
       bytes and then 10,417 of 300 bytes, 9.6 us of bus time a cycle. The
       detected-prefix profile is 125 Mb/s with a tolerance of 200 us and
       the threshold is 50.
     - No stall. Headers 1 to 49 are not listed and header 50 is detected.
       At 10 and at 2 times the rate, no interval passes more than the rate
       times the interval plus the tolerance, and each phase passes at
       least 99% of its rate times 100 ms.
     - Detection with no gap, Buckets
   * - ``row_collision``
     - Two IPv4 prefixes share the counter of row 2 and no other. The first
       sends 35 headers, then both alternate, threshold 40. Sketch reads of
       both keys follow.
     - Each prefix is detected exactly at its own 40th header, although the
       shared counter passes 40 earlier.
     - Sketch (least of four counters), VR-04
   * - ``full_set``
     - Software fills a policer set with four live entries, one static, and
       a fifth insert is refused. A prefix of that set sends 18 headers at
       threshold 6, then 8 more two windows of 20 ms later, then a delete
       frees a way.
     - Headers 1 to 5 are not listed and all later ones are refused. Exactly
       two overflow records, one per window. A header after the delete is
       detected.
     - Headers at S8 (refusal and overflow stamp)
   * - ``expired_beside_free``
     - A prefix is detected with a hold of 2 ms, and its entry expires
       unreleased with three free ways beside it (scan interval 2,048). A
       software key with a hold of 1 ms expires likewise and is inserted
       again as static.
     - The prefix's records are insert, release (cause 1) and insert, all
       in way 0. The software key's records are insert, release (cause 1)
       and insert.
     - VR-01
   * - ``burst_bound``
     - A static IPv6 entry with a 1 Gb/s profile and a tolerance of 12 us
       receives 400 frames of 1,500 bytes at 1.2 us intervals.
     - The first frame conforms and the second exceeds. No interval passes
       more than the bound, and at least 99% of the rate less one frame
       passes.
     - VR-02
   * - ``ipv6_direction``
     - A static entry for 2001:db8:0:1::/64 with a profile that every frame
       exceeds. 3001:db8:0:1::/64 sends alternately with it. A commit then
       keys by destination, and the first prefix sends as destination and
       as source.
     - Every header of the first prefix after its first exceeds, and the
       second prefix is never listed. After the commit no header is listed.
     - VR-03, Keys
   * - ``hold_refresh``
     - A prefix sends 1,500-byte frames at about 10 times its profile's rate
       for 120 ms, with a hold time of 20 ms and scan interval 4. A policer
       read follows when it stops.
     - Once detected the prefix stays listed, with more than 100 exceeding
       headers. Exactly one release record, by expiry, after it stops. The
       expiry read back shows when the refreshes happened.
     - Headers at S8 (hold refresh)
   * - ``count_saturation`` (formal)
     - Byte metric, threshold 65,535, the one policer set full of static
       entries, 30,000-byte frames
     - Two headers not listed, then six refused as the counters saturate.
       A sketch read shows the saturated counters.
     - Sketch (saturating add)
   * - ``window_rollover``
     - An IPv6 /48 prefix sends 1-byte frames every cycle for 12 windows of
       1 ms (25 cycles) in byte mode, threshold 30
     - No header is listed, and at least 11 windows end during the run.
     - Time base and windows, Sketch stamps
   * - ``crossing_rollover``
     - Two prefixes alternate, threshold 12, 1 ms windows. The first's 12th
       header is accepted in the window end cycle and the second's 12th one
       cycle later.
     - The first is detected in the window end cycle. The second is not
       listed at its 12th header and is detected 12 headers into the new
       window.
     - Time base and windows
   * - ``sw_delete_in_flight``
     - A software delete of a key becomes pending behind the header that
       inserts it. A second delete of another key comes ahead of that key's
       insert.
     - The first delete is injected in the cycle after the inserting header.
       The key's records are insert, release (cause 3) and insert, and the
       header right behind the delete is detected again.
     - Software table access, VR-07
   * - ``sw_shorten_hold``
     - A listed prefix sends every cycle except one free cycle three cycles
       before a tick, where a software insert rewrites its hold to 1 ms.
     - The op takes the free cycle. The header of the tick cycle conforms
       and the first header after the tick is counted and detected.
     - VR-07
   * - ``profile_commit``
     - Four commits change the rate and action of the detected-prefix
       profile while the prefix sends every cycle, 1 us a cycle.
     - All four commits apply, and the exceeding headers after each carry
       the new action.
     - Configuration and commit
   * - ``commit_in_flight``
     - Six commits switch a static entry's profile between a rate that
       every frame exceeds and one that every frame meets, and between
       actions, while the prefix sends every cycle.
     - Every commit applies with 11 headers in flight. Each header's reason
       and action are those of the bank of its acceptance cycle.
     - Configuration and commit
   * - ``mode_change_mid_scan``
     - 30 prefixes send 8,000 cycles, half of the headers from 8 of them,
       with 4 ms windows, a hold of 6 ms and scan interval 4. A commit from
       /32 and /64 keys to /24 and /40 keys and half the threshold lands
       mid-run.
     - The commit applies at a tick and ends a window. The sketch sweep is
       mid-pass at the commit. Records pair up: no entry is inserted again
       before its release, and no release comes without its insert.
     - Configuration and commit, Events
   * - ``mode_commit_listed``
     - A listed IPv4 prefix and, in every eighth cycle, a sibling in its /24
       send every cycle. A commit from /32 to /24 keys with the threshold
       lowered from 10 to 8 lands mid sketch pass.
     - The commit applies at a tick with 11 headers in flight and ends a
       window. Up to it the prefix stays listed under its /32 entry and the
       sibling is counted under its own key. After it the shared /24 key
       is counted from 1, detected at its eighth header and listed. The /32
       entry is released once its hold has run out.
     - Configuration and commit (key mode), Keys
   * - ``time_wrap``
     - The bus wraps through zero while a listed prefix sends at about 1.3
       times its rate, and 700 cycles later steps back by 10 s.
     - One step, in the step cycle. A tick within 30 cycles of the wrap and
       the first tick 25 cycles after the step.
     - Time base and windows (step rule, monotonic clock)
   * - ``time_step_forward``
     - The bus jumps 20 ms forward, later moves by exactly 1 ms a cycle for
       20 cycles and then by 1 ms and 1 ns in each of two cycles, while a
       listed prefix sends.
     - Steps are counted at the jump and at the moves past the limit, and
       none at the moves of exactly 1 ms. Headers after the jump still
       exceed.
     - Time base and windows
   * - ``release_interval_4``
     - 24 software entries with holds of 1 to 4 ms, scan interval 4
     - Every entry is released, each within 256 x 4 + 23 cycles of its
       expiry.
     - Release bound
   * - ``release_interval_2048``
     - 12 software entries, scan interval 2,048
     - Every entry is released within 256 x 2,048 + 23 cycles of its
       expiry.
     - Release bound
   * - ``release_busy``
     - 32 software entries with holds of 40 to 43 ms expire under runs of
       15 headers with one free cycle between them, scan interval 20
     - The longest header run is 15 cycles and scan ops wait. Every entry
       is released within 256 x 20 + 23 cycles of its expiry.
     - Release bound (at the limit of its premise)
   * - ``starve_policing``
     - A static entry's prefix sends every cycle at 10 times its rate for 80
       windows of 1 ms, with another prefix in every 50th cycle
     - No scan op finds a free cycle. The bound holds over every interval
       and at least 99% of the rate passes. A sketch read follows.
     - VR-05, Scanning
   * - ``quiet_scan``
     - 12 prefixes are detected with a hold of 3 ms and 12 more are counted.
       Then no header and no software op arrives for four sketch passes at
       scan interval 4, with 600 cycles to the millisecond.
     - Only scan ops enter the pipeline, exactly 4 cycles apart. Every entry
       is released once by a scan op within the quiet period. The number of
       counter writes equals the number of counters left holding a count,
       and the overdue flag stays clear.
     - Low power (only the scanner touches the tables)
   * - ``event_loss``
     - The collector stalls from the start until 3,000 cycles after 120
       prefixes have been detected with a hold of 1 ms at scan interval 4
     - Records are lost. Loss count and sticky flag are read back.
     - Events, Event flow control
   * - ``event_room``
     - The collector stalls while 80 prefixes are detected with a long hold.
       A policer read waits, and ``STICKY`` is cleared in the cycle of the
       last loss and again after the collector resumes.
     - 16 records lost and counted. The clear in the loss cycle keeps the
       flag, and the later one clears it. Scan ops visit the sketch alone
       while the FIFO is full and regain their policer part. The op is
       injected only once the FIFO has drained to the maintenance limit, and
       reads of ``OP_STATUS`` in every other cycle show that cycle at the
       port.
     - Event flow control, Maintenance and slot arbitration
   * - ``verdict_backpressure``
     - Verdict ready drops for 200 cycles and for one cycle during
       back-to-back traffic
     - The input closes twice, and the last 50 verdicts come 11 cycles after
       their headers.
     - Descriptor flow control
   * - ``reset_mid``
     - Resets of 1, 3 and 12 cycles after 300 cycles of traffic, with both
       streams stalled and a software insert pending. In the first cycle
       after each, a register write, a read and a descriptor are presented.
     - Each reset starts in its cycle, and the descriptor is accepted when
       initialization is done.
     - Reset
   * - ``regmap``, ``regmap_formal``
     - Every register read in the first cycle, unmapped and misaligned
       addresses, both range ends of every checked field, ignored bits,
       read-only writes, partial strobes, a commit while one is pending, bad
       op codes and profiles during initialization, an op while busy, and
       policer salt writes with and without an entry
     - Every response and value is compared by the testbench.
     - Register map, Error cases
   * - ``register_edges``, ``register_edges_other_side``
     - Bursty traffic with a collector stall, a time step and software
       inserts. A probe run gives the cycle of every counter change.
     - Every counter and ``POL_OCCUPANCY`` is read next to at least one of
       its changes, in the cycle before it or in the first cycle that shows
       it (the two cases take opposite sides).
     - Register timing
   * - ``same_set_storm``
     - Eight prefixes of one policer set and two of another send at every
       distance, with software ops on the same keys, a hold of 3 ms and scan
       interval 4
     - All five reasons occur, and inserts and releases pair up as in
       ``mode_change_mid_scan``.
     - Policer (exact state at S8), no key held twice
   * - ``psalt_stale``
     - Policer salt writes four cycles after a crossing header, three
       cycles after the command of a software insert, and in the S8 cycle of
       a software insert that stores
     - The crossing header is refused with one overflow record (cause 1),
       the next header of the prefix is detected, and two writes get SLVERR.
     - Configuration and commit (policer salt), Error cases
   * - ``wsalt_boundary``
     - A staged window salt applies at a window end while two prefixes send
       every cycle across it. A sketch read follows.
     - The salt flips exactly at the chosen window end.
     - Time base and windows (window salt)
   * - ``bucket_extremes``
     - Profiles at the ends of their ranges (slowest and fastest rate,
       tolerance 1 ns and 2^32 - 1 ns) and frame lengths from 0 to 65,535.
       A 1 Gb/s profile with a 12 us tolerance gets 1,500-byte frames, whose
       cost equals the tolerance, and 1,501-byte ones.
     - Only conforming and exceeding verdicts occur, and both do.
     - Buckets
   * - ``policing_accuracy_2x``, ``policing_accuracy_10x``
     - The policing accuracy trace of the specification at 2 and 10 times
       the rate
     - No stall. The first frame conforms, no interval passes more than the
       bound and at least 99% of the rate passes.
     - Policing accuracy
   * - ``latency_200k``
     - 200,000 headers at one per clock from 3,000 prefixes with skewed
       rates and verdict ready high
     - Every descriptor is accepted in consecutive cycles and every verdict
       comes 11 cycles later.
     - Line rate, verdict latency
   * - ``random_1``
     - Random bursts and gaps from 60 prefixes (70% IPv4), frame lengths 0
       to 9,000, commits of key mode, metric, threshold and profiles,
       window salt stages, register reads, verdict stalls of 1 to 30 cycles
       and collector stalls of 1 to 80, on a fixed seed
     - Detected, conforming and exceeding verdicts all occur.
     - Every rule that traffic reaches
   * - ``random_reset``
     - As ``random_1``, with a reset of 1, 2, 5 or 9 cycles while headers
       are in flight
     - Headers are in flight at the reset and accepted after it.
     - Reset
   * - ``random_ops``, ``random_ops_formal``
     - As ``random_1``, with software inserts (random hold, profile and
       static flag), deletes, reads and sketch reads, and result reads. The
       op keys take a random key mode, so most differ from the traffic's.
     - As ``random_1``
     - Software table access
   * - ``random_ops_dense_1``, ``random_ops_dense_2``
     - Random bursts from nine prefixes, five of them in one policer set,
       with holds of 4 ms, and a software insert, delete, read or sketch
       read of a traffic key every few dozen cycles. Short stalls on both
       streams, on two fixed seeds.
     - At least 150 ops, at least half of them within 11 cycles of a header
       of their own key. Inserts that are done and updated, deletes that are
       done and not found, and reads occur, and so do all five reasons. No
       record is lost, and inserts and releases pair up as in
       ``mode_change_mid_scan``.
     - Software table access, Policer (exact state at S8)
   * - ``random_churn``, ``random_churn_formal``
     - As ``random_ops`` with holds of 1 to 3 ms, sparser traffic, policer
       salt writes and commits of the hold and the scan interval
     - As ``random_1``
     - Policer, Scanning, policer salt
   * - ``random_churn_reset_formal``
     - As ``random_churn_formal``, with a reset while headers are in flight
     - As ``random_reset``
     - Reset

The corner cases of the meter's requirements map onto these scenarios:
a prefix sending every cycle across a window rollover
(``window_rollover``), a threshold crossing in the rollover cycle
(``crossing_rollover``), an insert into a full set (``full_set``,
``count_saturation``), a software delete while that key's insert is in
flight (``sw_delete_in_flight``), a profile change by commit while a listed
prefix sends every cycle (``profile_commit``, ``commit_in_flight``), a mode
change while a scan is mid-window (``mode_change_mid_scan``,
``mode_commit_listed``), the time bus
wrapping and stepping back (``time_wrap``, ``time_step_forward``), a prefix
at 10 times its rate past the sketch's overdue limit (``starve_policing``)
and an expired entry of the inserting key beside a free way
(``expired_beside_free``).

Results
-------

The last run of ``vol-test`` passed every scenario above and the four unit
runs (51 passed, 0 failed), and ``dv/vol/known_failures.txt`` lists no
scenario.

Unit testbenches
----------------

Each unit testbench drives its unit through the ports that the pipeline uses
and compares it, cycle by cycle, with a sequential reference class of its
own, written from the specification. Both run at the full and the formal
size with random initial state (``dv/unit/vol_unit.mk``), write ``PASS`` or
``FAIL`` into a result file and fail their make target on a mismatch.
``UNIT_CFLAGS`` sets their C++ optimization, ``-O1`` unless given. ``make -f
dv/vol/vol.mk vol-unit-cms`` and ``vol-unit-pol`` run them alone.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Cases
   * - ``tb_vol_cms``
     - One key at each distance from 1 to 7 from an older write to the same
       index, with bubbles or listed lookups between them, so that every
       forwarding path and both RAM copies are used. One key every cycle
       across a window end in byte mode. Counts that saturate, with a
       threshold at the largest count. Retirement at age 64, and a counter
       left unvisited for 128 windows, which must read as zero once its pass
       ages make it overdue. Random items in phases (200,000 cycles at the
       formal size, 100,000 at the full size) with resets of 1 to 3 cycles
       in mid-traffic. The run fails when a case of the reference is never
       taken, when no header or maintenance write is seen at some distance,
       or when a table read misses a write six or more items ahead.
   * - ``tb_vol_pol``
     - The bucket limit, the refresh threshold, a full set with one overflow
       record per window, an expired way replaced, the own expired key reused
       beside a free way, headers right behind a detecting header, a software
       delete right behind the insert of its key, a stale salt generation,
       static entries that outlive a scan, and random items. Coverage goals
       for every distance within a set and for every outcome fail the run
       when missed.

Accuracy
--------

The detection and policing accuracy traces are defined in the Volumetric
meter specification (Accuracy traces). ``vol_accuracy.py`` builds the
detection trace of each seed, runs it through the cycle model at the full
size, and scores every window against the exact counts of the trace. The
policing figures come from the two scenarios ``policing_accuracy_2x`` and
``policing_accuracy_10x``, scored in exact integer units of the profile's
time per byte. ``make -f dv/vol/vol.mk vol-accuracy`` runs the script for
seeds 1 to 5 and both policing cases. It is not part of CI.

A prefix counts as listed at a header when the header's verdict is
conforming, exceeding or detected. In every window the script finds the
header at which each prefix's true count reaches the threshold and counts a
miss when that header is not listed. A detection is a detected verdict,
which only a header that inserts its prefix's entry receives. A detection
is fresh in a window when its prefix reaches the threshold in that window,
and it is a re-detection when the prefix was detected in an earlier window.
The script also counts, for the heavy prefixes, the release records of the
scanner (cause 0) and the reuses in place (cause 1). A light prefix is one
whose true count stays below half the threshold in every window, and it is
counted as listed when any of its headers is listed. A probe on the tables
counts the nonzero counters of each row of the window's stamp when the last
header of the window reaches S8.

The run fails when any target of the specification is missed, when fewer
than 20,000 distinct prefixes occur, when a window has no fresh detection,
when no heavy prefix is detected again after the scanner has released its
entry, or when the trace stalls or its windows do not hold 20,000 headers
each.

The table gives the figures of every seed. Crossings are the prefix windows
in which a true count reaches the threshold, and the fresh detections are
counted with the number of windows that hold one. Every re-detection
follows a release by the scanner.

.. list-table::
   :header-rows: 1

   * - Seed
     - Prefixes
     - Crossings
     - Misses
     - Fresh detections (windows)
     - Re-detections
     - Light prefixes
     - Light listed
     - Nonzero counters
   * - 1
     - 22,403
     - 110
     - 0
     - 60 (10 of 10)
     - 40
     - 22,383
     - 0
     - 0.620 to 0.775
   * - 2
     - 22,424
     - 110
     - 0
     - 60 (10 of 10)
     - 40
     - 22,404
     - 0
     - 0.624 to 0.763
   * - 3
     - 22,504
     - 110
     - 0
     - 60 (10 of 10)
     - 40
     - 22,484
     - 0
     - 0.634 to 0.766
   * - 4
     - 22,429
     - 110
     - 0
     - 60 (10 of 10)
     - 40
     - 22,409
     - 0
     - 0.625 to 0.769
   * - 5
     - 22,463
     - 110
     - 0
     - 60 (10 of 10)
     - 40
     - 22,443
     - 0
     - 0.632 to 0.767

Every detection target is met on every seed, measured by
``make vol-accuracy``. Each window holds at least two fresh detections,
and the scanner releases 40 entries of heavy prefixes during the trace. No
entry is reused in place. The release bound lets the scanner release an
expired entry within 2,071 cycles of its window's start, and no heavy
prefix reaches the threshold that early on these seeds.
The highest estimate of a light prefix is 30 to 34 packets, so none comes
within 16 packets of the threshold and the light-prefix figure has that
margin on this trace.

.. list-table::
   :header-rows: 1

   * - Policing trace
     - Bytes passed
     - Rate x 100 ms
     - Passed fraction
     - Worst excess over any interval
   * - 2 times the rate
     - 12,501,000
     - 12,500,000
     - 1.0001
     - 0 bytes
   * - 10 times the rate
     - 12,501,000
     - 12,500,000
     - 1.0001
     - 0 bytes

Both policing targets are met. The total exceeds the rate times 100 ms by
1,000 bytes, which the 1,500-byte tolerance allows. The two policing
scenarios run on the RTL in ``vol-test`` with every verdict equal to the
model's, so the RTL's policing figures are the model's bit for bit. The
detection traces were run on the model only.

Low power
---------

The low-power rules are checked by four assertions of ``shm_vol_top`` and
one of the testbench (``tb_vol_power``), which run in every scenario.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``listed_skips_sketch``
     - A header found listed at S4 while no software policer op is in
       flight issues no sketch read.
   * - ``listed_writes_no_counter``
     - A header listed at S8 writes no counter.
   * - ``exceed_writes_no_bucket``
     - A header that exceeds at S8 writes no bucket state.
   * - ``idle_tables_quiet``
     - In a cycle after one with no item at S8, neither table is written.
   * - ``listed_header_reads_no_sketch``
     - A header found listed at S4 after 12 cycles in which no software op
       was busy issues no sketch read.

With no traffic the only items are scan ops, so ``idle_tables_quiet``
together with ``quiet_scan`` shows that only scan ops write the tables
then. The scenario also checks, on the model, that the scan ops write each
counter that holds a count exactly once and each policer set only when it
releases an entry. Two parts of the rule have no check on the RTL. No
assertion covers table reads outside an item, and none checks that a scan
op leaves an unchanged row unwritten.

Coverage
--------

Line, branch and cover point results, and the exclusions with their
reasons, are given in the Volumetric meter coverage document.

Formal
------

The SymbiYosys proofs of the meter, their depths and their assumptions are
given in the Volumetric meter formal verification document.

Mutants
-------

The meter's mutant table ``dv/vol/mutants.tsv`` holds one-line faults.
They are deliberate test bugs and never part of the product. They were
drawn by ``dv/mutants/draw.py --block meter`` under the rules of the scan
detector's table (see Shamisen-SCD verification, Mutants), with the
meter's own units and seed. The shared modules are drawn in the scan
detector's table only. The first draw took 15 lines that the keyword rule
calls control and 15 others, and the table was committed before any run.

The class column is set by reading each line, by the rule of the scan
detector's table. Reading changed 13 rows of the first draw. V17, V18, V19,
V20, V21, V22, V25, V27, V28, V29 and V30 are control, because they are
reset branches, write or read strobes, error defaults, the initialization
flag, the forwarding select and the choice of released ways. V03 and V13
are data, because they compute the increments of the scan wait and release
counters. This left 24 control rows and 6 data rows.

.. list-table::
   :header-rows: 1

   * - Rows
     - Change
   * - V16
     - Left the table, because its fault inverts an elaboration check of
       ``shm_vol_cost`` and the mutant does not build.
   * - V03, V04
     - Followed their lines into the shared ``shm_scan_sched`` (the scan
       wait flag and the due count). They still run the meter's scenarios.
   * - V31
     - Added by ``--add --count 1 --seed shamisen-meter-2``.
   * - V32 to V49
     - Added by ``--add --data-only --count 18 --seed shamisen-meter-3`` to
       restore the half. All 18 read as data.

The table holds 48 rows, 24 control and 24 data.

Each row names its test. Faults in ``shm_vol_cms`` run the sketch unit
testbench and faults in ``shm_vol_pol`` and ``shm_vol_pol_decide`` the
policer unit testbench, each at the full size and then at the formal size
(``unit:vol_cms`` and ``unit:vol_pol``). Faults in the key, hash, cost, age,
register and top units run the top-level scenarios (``top:vol``). ``make
vol-mutants`` (``dv/mutants/run.py --block meter``) copies the committed
tree once per row into ``build/vol_mutants``, applies the fault and runs the
test. The rows are built and run as the scan detector's rows are. A
top-level row rebuilds the meter's formal-size coverage testbench
(``build/vol_cov/tb_formal``) and runs the formal-size scenarios from
stimulus generated once for all rows, one at a time and smallest first, up
to the first failure. Only a row that survives them gets the full-size build
and scenarios. A row whose first kill is listed in
``dv/vol/mutant_kills.tsv`` runs that scenario first. A unit row builds its
testbench with the coverage target of that run. A run of the 36 top-level
rows, two at a time (``make vol-mutants VOL_MUTANT_ARGS="--jobs 2 --only
..."`` with their ids), kept at most 1,222 MB in ``build/vol_mutants``, of
which 385 MB were the builds of the unmutated tree. It killed 34 rows, V15,
V23 and V24 among them only at the full size, and V11 and V17 survived as
waived. A row is killed by any failure of its test, including an assertion
or the cycle watchdog. A build error or a
wall-clock time-out is no kill. ``dv/vol/mutant_waivers.txt`` holds at most
two rows shown to be equivalent, and ``VOL_MUTANT_ARGS="--only V01 V02"``
runs part of the table. ``make ci`` runs the target in its mutants stage.

Before the shared modules and the sketch RAM changes, a complete run of
the first 30 rows took 3,657 s with three rows at a time on a shared 8-core
machine. It killed 26 rows, V16 did not build, and V11, V12 and V17
survived every scenario. V12 and V31 were then killed on their own, V12 by
the new check described below.

On the current RTL the rows were run in parts with ``run.py --only``, on the
committed table. The sketch rows V01, V20 and V27 were run after the sketch
RAM changes. After the shared modules, the 20 new and moved rows ran one at
a time in 1,645 s, and the 17 top-level rows of the first draw followed in
823 s. V15, V23 and V24 survived the formal-size scenarios and were killed
at the full size. The six policer unit rows of the first draw were not run
on the current RTL, for lack of time.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - Killed by the sketch unit testbench
     - V01, V20, V27, V40
   * - Killed by the policer unit testbench
     - V45
   * - Killed by ``count_saturation``
     - V10, V13, V18, V19, V21, V25, V28, V29, V31, V32, V34, V35, V37,
       V41, V42, V46, V48, V49
   * - Killed by ``random_churn_formal``
     - V12, V36, V38, V39, V43, V44, V47
   * - Killed by ``regmap_formal``
     - V03, V04, V05, V14, V22, V26
   * - Killed by ``psalt_stale``
     - V15
   * - Killed by ``time_step_forward``
     - V23, V24
   * - Survived, proved equivalent, not waived
     - V33
   * - Waived as equivalent, not run again
     - V11, V17
   * - Not run on the current RTL
     - V02, V06, V07, V08, V09, V30

V33 changes the compare of the last pair in the minimum of the four sketch
rows from ``<`` to ``<=``. When the two counts are equal, either one is the
minimum, so the estimate never changes and no test can kill the row. Its
equivalence was proved with the Yosys equivalence commands (``equiv_make``,
``equiv_simple -seq 2``, ``equiv_induct``, ``equiv_status -assert``) on
``shm_vol_cms`` at the full and the formal size, with the RAM macros as
black boxes, and the same script fails on a fault that swaps the minimum.
An eqy run of the same module at the full size made about 18,500
partitions and was stopped, and a run told to merge them crashed in its
partitioning step, so the proof is not an eqy proof. The table already holds two
waivers, so V33 is not waived. It is listed in ``dv/vol/known_survivors.txt``
as a known issue: the runner still runs every scenario on it, reports it as a
known survivor apart from the killed and the waived rows, and does not fail
the target on it.

V12 makes every header in flight count as a software policer op, so a
listed header reads the sketch whenever the last software op was an insert
or a delete. The verdicts and records do not change, and
``listed_skips_sketch`` takes its in-flight term from the same line, so it
missed the fault. The testbench now binds ``tb_vol_power`` into
``shm_vol_top``. Its assertion ``listed_header_reads_no_sketch`` takes the
software op state from the busy flag of the registers instead. A header
found listed at S4 after 12 cycles without a busy op must not read the
sketch macros two cycles later. It fails on V12 in ``random_churn_formal``
and passes every scenario on the design.

The two waivers rest on an argument, given in the waiver file. V11 changes
the credit term of the descriptor ready to count items other than
headers. The input is open only while the hold flag is clear, the verdict
FIFO is then empty (``backlog_holds_input``), and at most 11 items are in
flight against 16 entries, so the term is true whatever it counts. V17
lets the initialization item at index ``POL_SETS`` carry the policer flag.
No unit reads that flag for an initialization item, because the policer
takes its initialization sweep from the item's index. Neither waiver has
been proved with eqy or mcy. Both differences lie in pipeline state that is
compared only through an invariant, which a structural equivalence check
does not carry, and this proof is still open. An eqy run on the
formal-size top for V17, with the sby strategy at depth 16, was stopped
after 15 minutes in its partitioning step.
