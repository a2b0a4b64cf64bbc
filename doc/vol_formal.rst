Volumetric meter formal verification
====================================

The meter's formal checks run SymbiYosys on the whole of ``shm_vol_top`` at
the formal size (``SHM_VOL_SIZE_FORMAL``): four sketch rows of 4 counters
with 16-bit counts, two policer sets of four ways and two profiles. At this
size the RAM wrapper holds both tables in flops, so the formal model has no
live-copy tables. The harness ``shm_vol_formal`` instantiates
``shm_vol_top`` with every input free: descriptors, the time bus, both ready
inputs and all AXI4-Lite channels. It reaches internal signals by
hierarchical reference and changes no port or behaviour of the RTL.

A reference module, ``shm_vol_shadow``, holds what a sequential machine
would hold: a copy of every sketch row and of the policer table written with
every table write at S9, the number of verdicts sent and of headers still
owed one, the bank that each item took at S0 and the contents of both banks
one cycle back, and the wait of every expired policer entry (see Release
bound checker). It applies the sketch rules of the specification to the
counters of the item at S8. The same module feeds both the one-expression
assertions of the harness and the concurrent assertions of
``shm_vol_props``, which is bound into ``shm_vol_top`` in the Verilator
testbench.

Two more modules check the policer. ``shm_vol_pol_ref`` applies the policer
rules of the specification to the item at S8 and the row it reads: the
bucket test and update, the insert order, the overflow rule, the software
ops and the scan op. It compares the row write, the outcome, the exceed flag
and the profile at S8, and the records and the software result at S9. It is
written from the specification, so it shares no function with
``shm_vol_pol_decide``. ``shm_vol_record_chk`` counts, for every policer
way, the insert records minus the release records, once as they leave S9
and once at the event output. Both modules carry their own concurrent
assertions for simulation, and ``shm_vol_ref_bind.sv`` binds them into
``shm_vol_top``.

Starting state
--------------

Every group except vol_commit starts warm. Reset is asserted in the first
cycle, so every control register, every valid bit of the pipeline and every
forwarding enable starts in its reset state. The scripts cut the
initialization counter and its done flag, and the harness holds them at the
values they reach when initialization ends. No initialization item is
injected and headers can be accepted from the first cycle after reset. The
table memories, the pipeline data registers and the reference tables are
never reset, so they start with arbitrary contents.

In the first cycle after reset the tables are constrained only by the
invariants that the design keeps:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Invariant
     - Statement
   * - Reference tables
     - Every reference counter and every reference policer row equal the
       table memories.
   * - Policer keys
     - No policer row holds one key in two valid ways.
   * - Policer expiry
     - For every valid entry that is not static, the difference of its
       expiry and the millisecond time is not between -2^31 and -2^30 ms.
       The scanner releases an entry long before that, and such an entry
       would read as live again a few milliseconds later because the signed
       compare wraps.
   * - Policer profiles (vol_decide only)
     - Every valid entry has a profile below ``PROFILES``. Software and the
       detected-prefix register cannot set another.

Counters need no invariant of their own. A counter of any stamp and count is
a state that the stamp and overdue rules must handle, and the reference
applies the same rules to it.

The table groups (every warm group but vol_verdict) also restrict data
(``NARROW_DATA``), because the solvers cannot carry the wide keys, times and
bucket values through these depths:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Restriction
   * - Keys
     - Every key from the key cut, every software op key and every key in
       the table has its upper 69 bits zero. Keys are only compared for
       equality, and 8 values make every way of the row match or differ.
   * - Bucket state
     - Every TAT in the table and every bucket figure from the cost cut is
       below 2^16 in units of 1/256 ns, and the monotonic time is below
       64 ns.
   * - Millisecond time
     - The millisecond clock is below 64, every hold time (bank and
       software op) is below 64 ms and every expiry in the table is below
       128.
   * - Threshold
     - The threshold of both banks is below 256.
   * - Policer rows (vol_pol only)
     - Every row written by the cut decision and the starting row have
       their bits above bit 7 zero.
   * - Tolerance (vol_decide only)
     - Every profile tolerance is below 256 ns, so that the bucket limit
       stays below 2^16.

Values this small still reach every outcome that the properties depend on:
live, expired and refreshed entries, conforming and exceeding headers, and
counters below, at and above the threshold, with saturated sums, because the
starting counters are arbitrary 16-bit values. The forwarding network of the
policer moves rows by set and write enable and never looks into them, so
rows that differ in their low 8 bits show every wrong choice of row among
the few writes of a trace. A restriction removes behaviour, so a pass holds
for the restricted values only.

The vol_commit group starts from reset with the normal initialization sweep
(4 items, done at cycle 15).

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Group
     - Assertion
     - Statement
   * - vol_cms
     - ``f_cms_cells``
     - An item that reads the sketch sees at S8, in every row, the counter
       that the reference holds at its index, or the counter being written
       at S9 when that write is to the same index.
   * - vol_cms_rule
     - ``f_cms_count``
     - The count that the item at S8 takes from each counter is the count
       when the counter's stamp equals the item's epoch stamp and its index
       is not overdue, and zero otherwise.
   * - vol_cms_rule
     - ``f_cms_write``
     - The item at S8 writes exactly the counters that the sketch rules
       give: a header that reads the sketch and is not listed writes its
       saturated sum with its own stamp in all four rows, a scan op retires
       a nonzero counter that is overdue or at least 64 windows old by
       writing zero with its own stamp, and nothing else writes.
   * - vol_cms_rule
     - ``f_cms_cross``
     - The threshold test at S8 is true exactly when the item is a header
       that reads the sketch and every updated counter is at least the
       threshold of its bank.
   * - vol_pol
     - ``f_pol_row``
     - An item that reads the policer (header, scan op with its policer
       part, policer software op) sees at S8 the reference row of its set,
       or the row being written at S9 to that set.
   * - vol_pol
     - ``f_pol_mem``
     - The policer table memory holds the reference rows.
   * - vol_skip
     - ``f_skip_listed``
     - A header that skipped the sketch read after the early lookup at S4 is
       listed at S8.
   * - vol_keys
     - ``f_keys_unique``
     - No policer row written at S9 holds one key in two valid ways.
   * - vol_keys
     - ``f_table_unique``
     - No reference row holds one key in two valid ways.
   * - vol_expiry
     - ``f_listed_live``
     - A header is listed at S8 only when the reference row of its set
       holds an entry of its key that is live at the header's own
       millisecond time.
   * - vol_expiry
     - ``f_live_listed``
     - Such a header is always listed, so the pending-insert bypass leaves
       no gap.
   * - vol_expiry
     - ``f_verdict_policed``
     - A verdict with reason conforming or exceeding is formed at S10 only
       for a header that met the condition of ``f_listed_live`` at S8.
   * - vol_release
     - ``f_release_bound``
     - An auto entry that the reference table first holds as expired in
       cycle e is removed by a write at S9 no later than cycle
       e + ``POL_SETS * SCAN_INTERVAL`` + 23, as long as the release premise
       has held since e. ``SCAN_INTERVAL`` is the largest interval in force
       from cycle e - 1 on. At the formal size this is
       e + 2 * ``SCAN_INTERVAL`` + 23.
   * - vol_release
     - ``f_release_lag``
     - The same with e + ``POL_SETS * SCAN_INTERVAL`` + W + 7, where
       W = min(16, ``SCAN_INTERVAL`` - 3). This equals the bound from an
       interval of 19 on and is smaller below it, so it implies
       ``f_release_bound`` and can fail at a smaller depth. At the formal
       size with an interval of 4 it is e + 16.
   * - vol_verdict
     - ``f_verdict_seq``
     - Every valid verdict carries a sequence number equal to the number of
       verdicts already taken, modulo 1,024.
   * - vol_verdict
     - ``f_verdict_header``
     - No verdict is valid unless more headers were accepted than verdicts
       taken.
   * - vol_commit
     - ``f_init_order``
     - Initialization writes end before the input opens.
   * - vol_commit
     - ``f_flip_idle``
     - The active bank never flips while an item of the inactive bank is in
       flight.
   * - vol_commit
     - ``f_bank_held``
     - No bank changes while it is the active bank or an item of it is in
       S1 to S11.
   * - vol_commit
     - ``f_item_bank``
     - Every item in S1 to S11 carries the bank that was active in its S0
       cycle.
   * - vol_commit
     - ``f_action_bank``
     - The action of every header verdict at S10 that is not a pass equals
       the action of its profile in the bank that was active when the
       header was accepted.
   * - vol_decide
     - ``f_ref_bucket``
     - A listed header conforms exactly when the cost fits the tolerance and
       max(TAT, now) + cost is at most now plus the tolerance. It then
       writes TAT = max(TAT, now) + cost. Otherwise it exceeds, keeps its
       TAT and refreshes a non-static entry with less than half its hold
       time left. It makes no record.
   * - vol_decide
     - ``f_ref_insert``
     - A crossing header that is not listed and has room, and every
       software insert, take the key's own expired way, else the lowest
       free way, else the lowest expired auto way, and write the new entry
       there. A release record (cause 1 or 2) for a replaced entry comes
       before the insert record. A software insert of a live key rewrites
       it in place and keeps its TAT, and a refused one writes nothing.
   * - vol_decide
     - ``f_ref_overflow``
     - A crossing header that is not listed and has no room, or carries an
       old salt generation, is refused. An old generation makes an overflow
       record of cause 1 and writes nothing. A full set makes a record of
       cause 0 and sets the overflow stamp to the item's epoch stamp only
       when the stamp is not already that, so there is one such record per
       set and window.
   * - vol_decide
     - ``f_ref_sw``
     - Every policer software op writes, records and reports its result,
       way, set, flags, profile, expiry and TAT as the software op table of
       the specification gives. A delete removes the entry of the key, live
       or not, with a release record of cause 3.
   * - vol_decide
     - ``f_ref_scan``
     - A scan op with its policer part removes every valid, non-static
       entry that is not live, with a release record of cause 0 each in way
       order, clears an overflow stamp at least 64 windows old, and writes
       the row only when it changes it.
   * - vol_decide
     - ``f_ref_other``
     - Every other item (a header neither listed nor crossing, a sketch
       read, a scan op without its policer part, an empty stage) writes no
       row and makes no record or policer result.
   * - vol_records
     - ``f_record_entry``
     - For every policer way, the insert records that leave S9 minus the
       release records equal the way's valid bit after the write of the
       same cycle. The count starts at the valid bit of the starting table.
   * - vol_records
     - ``f_record_pair``
     - At the event output, as long as no record has been dropped, an
       insert record finds its way without an open insert and a release
       record finds it with one.

Every unit reads its settings for an item from the bank that the item
carries (``bank_cfg[stage[k].ctx.bank]`` in ``shm_vol_top``). Together,
``f_item_bank`` and ``f_bank_held`` therefore give every header either all
old or all new settings, whichever stage reads them.

``f_cms_cells`` and the three rules of vol_cms_rule together state that the
sketch behaves as a sequential machine. The rules are checked against the
counters that the item sees at S8, which ``f_cms_cells`` checks against the
reference, so the solver never has to carry that equality through the
adders. The listed outcome at S8 is taken from the RTL, because vol_expiry
checks it.

The release bound follows from the scanner rules, as for the scan
detector's blacklist. Let the last scan op before the expiry be injected in
cycle x, at most e - 1. Scan ops fall due every ``SCAN_INTERVAL`` cycles, so
the j-th scan op after it has fallen due by x + j * ``SCAN_INTERVAL``. Under
the premise a free cycle comes within every W cycles, and a waiting op can
use a free cycle once the 4-cycle gap after the previous op has passed. The
j-th op is then injected by x + j * ``SCAN_INTERVAL`` + W - 1 for every j.
One of the next ``POL_SETS`` ops visits the entry's set, and its write at S9
follows 9 cycles after injection. With W at most 16 this gives the bound,
and with W itself the lag form.

Release bound checker
---------------------

The reference keeps, for every policer way, the wait, the premise flag and
the largest scan interval of its current expired run as they stand in the
cycle after the last visit of its set. The wait restarts when a write at S9 puts
another entry into the way, because a reused or replaced entry can be
expired on arrival (its item sampled the millisecond clock at S0, up to 9
ticks earlier). The premise flag is cleared in the first cycle of a warm
start. The scanner restarts there, as if a scan op had been injected in that
cycle, so an entry that is already expired then has no scan op before its
expiry, and its wait is not checked.

The visits follow the scan detector's checker. A set is visited when it is
written at S9, when a cursor that takes ``CHECK_SETS`` sets per cycle
reaches it, and in every cycle with reset or a new scan interval, and a
visit checks every cycle since the previous visit of the set. The first
expired cycle of a run that began between two visits comes from a ring of
recent millisecond tick cycles, and the premise from a ring of the premise
run lengths of recent cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Size
     - Sets visited per cycle
     - Cycles between cursor visits
     - Late entry reported
   * - formal
     - every set
     - 1
     - in the cycle it passes the bound
   * - layout (64 sets)
     - 16
     - 4
     - up to 3 cycles later
   * - full (256 sets)
     - 16
     - 16
     - up to 15 cycles later

The work per cycle does not depend on the table size, except in the cycles
with reset or a new interval, which visit every set. The scenario
``release_interval_2048`` (529,000 cycles) took 136 s of processor time with
a check of every entry in every cycle and takes 7.5 s with the visits
(Verilator's own figure for one run of the testbench that ``make vol-tb``
builds, on the stimulus of ``make vol-test``).

With the scanner changed on a copy of the RTL to skip every odd policer
set, ``release_interval_4`` fails ``p_release_bound`` 15 cycles after the
cycle in which the check of every entry failed ``p_release_lag``. Both flags
are raised by the same visit there, and the simulation stops at the first
assertion that fails.

At the formal size every set is visited in every cycle, so the check does
not depend on the millisecond clock stepping by one, which the groups with a
cut time base do not give. When a simulation ends, the cycles since each
set's last visit are checked once more (``p_release_end``). A late release in
the last cycles before a reset in the middle of a scenario, up to 15 at the
full size, is not reported, because the assertions are disabled during
reset.

Assumptions and abstractions
----------------------------

Every group assumes that reset is asserted in the first cycle only. No
AXI4-Lite or AXI4-Stream protocol is assumed. The RTL is read with
``SYNTHESIS`` defined, which leaves out its own concurrent assertions
because Yosys reads only one-expression assertions. They run in simulation.

The scripts cut the outputs of ``shm_vol_key``, ``shm_vol_hash`` and
``shm_vol_cost`` (key, increment, frame length, row indexes, policer set
and the bucket figures of every profile), so every header gets free values
for all of them, with the policer set kept below ``POL_SETS``. The
properties do not depend on the hash functions or on the arithmetic of the
cost, and the cut removes the XOR networks and multipliers. A cut only adds
behaviour, so a pass also holds for the real units, while a failure must be
checked against them.

Further cuts per group remove logic that the properties do not depend on:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Signals cut to free values
   * - every warm group
     - The configuration outputs of ``shm_vol_cfg`` (both banks, software
       command and pending flag, policer salt generation, window salt
       select, armed key or metric change), the event FIFO count seen by
       the room rule, the policer occupancy, the millisecond clock, epoch,
       tick, window end and step of the time base, the monotonic nanosecond
       clock, and the initialization counter and done flag.
   * - vol_cms, vol_cms_rule
     - The same, plus the early lookup at S4 and the listed outcome at S8,
       so every header can read the sketch or skip it and can be listed or
       not.
   * - vol_pol
     - The same, plus the threshold test and estimate from the sketch and
       the policer decision at S8 (the row to write and its write enable).
       Any row can then be written, by an item at S8, and the forwarding
       must deliver it.
   * - vol_skip, vol_keys, vol_expiry, vol_release, vol_decide,
       vol_records
     - The same, plus the threshold test and estimate from the sketch and
       the row carried to S8, which is replaced by the reference row (see
       below). vol_skip and vol_release also cut the conform test of a
       listed header, so a listed header can conform or exceed whatever its
       bucket holds. vol_decide also cuts the scanner's count of due scan
       ops, so a scan op can be injected in any free cycle that is at
       least four cycles after the previous one.
   * - vol_verdict
     - The same, plus the policer outcomes at S4 and S8 and the software op
       completions. None of them reaches a sequence number.
   * - vol_commit
     - Key, hash and cost outputs, event FIFO count, policer occupancy, the
       policer outcomes at S4 and S8 and the software op completions and
       results. The configuration unit and the time base are kept.

The cut configuration and time base are constrained by assumptions that
state what the real units guarantee:

* the scan interval of both banks is 4 to 2,048 and their hold time is 1 to
  2^31 - 1 ms,
* the software command does not change while an op is pending or in S1 to
  S9, no op is pending while another is in S1 to S9, the command's op is a
  valid code and its hold time is below 2^31 ms,
* the millisecond clock stays or advances by one in every cycle.

In vol_decide the cut cost figures of every profile follow the bucket
arithmetic of the specification from a free cost, the item's ``now`` and the
profile's tolerance in the item's bank: the cost fits exactly when it is at
most the tolerance, the limit is ``now`` plus the tolerance minus the cost
when it fits, and ``now_plus_cost`` is ``now`` plus the cost. The
detected-prefix profile of both banks and the profile of the software
command are below ``PROFILES``, as the register block enforces.

The epoch, window end and pass flags are free, so any window sequence and
any overdue state is covered.

vol_skip, vol_keys, vol_expiry, vol_release, vol_decide and vol_records
assume ``f_pol_row``. The
script cuts the row that the policer carries to S8, and the harness assumes
that the row the decision reads is the reference row, which is what vol_pol
proves. The decision itself is not cut in these groups, and vol_skip keeps
the table read at S3 and the forwarding to the early lookup at S4. vol_pol
proves the row for any decision to 24 cycles, more than the depth of every
group that assumes it. The unbounded proof of vol_keys therefore holds under
an assumption that is proved to 24 cycles.

vol_skip runs on a wrapper, ``shm_vol_formal_one_set``, that assumes every
header and software op hashes to policer set 0, while scan ops still visit
both sets. With both sets in use the group timed out twice at 1,200 s on the
shared host, in its last step, once with smtbmc bitwuzla and once with
bitwuzla and abc bmc3 side by side. The set compares of the forwarding into
the early lookup at S4 also feed the row carried to S8, which vol_pol checks
with both sets in use.

The release group also assumes that no software op is pending, as the scan
detector's release group does, so software ops in the premise are covered by
simulation only (``p_release_bound`` and ``p_release_lag``). The rest of the
premise under which the specification states the release bound is tracked
for every entry by the reference: no run of cycles with an accepted header
or an injected software op longer than 15 cycles or longer than
``SCAN_INTERVAL`` - 4 cycles, and no scan op without its policer part. An
entry whose wait saw the premise broken is not checked.

The verdict group carries helper assertions that are checked with it: the
number of headers owed a verdict equals the headers in the pipeline plus the
verdict FIFO count, their sequence numbers are consecutive in both, and the
FIFO pointers agree with the count.

Results
-------

``make vol-formal`` runs every group and fails when any of them fails, errs
or times out, unless the group is listed in ``formal/known_failures.txt``.
Each ``.sby`` file sets a timeout, so an undecided proof is a failure. A
bounded check covers every input sequence of its depth, counted in cycles
from the reset cycle.

A clocked assertion is evaluated on the values of the cycle before, so a
depth of N cycles checks the values of cycles 0 to N - 2. From a warm start
a header accepted in cycle 1 reaches S8 in cycle 9, so an item checked in
cycle n at S8 can follow n - 9 items accepted back to back. The sketch
forwards from up to five items ahead and the policer from up to six. Items
further ahead reach the item through the table memory, which a read sees one
cycle (policer) or three cycles (sketch) after the write. The depths are
chosen so that every group sees every distance behind a full run:

* vol_cms, 17 cycles: S8 checks up to cycle 15, six items ahead, the first
  of them written to memory before the read,
* vol_cms_rule, 12 cycles: the rules depend only on the item at S8 and the
  write of the item one ahead, which the check of cycle 10 already has,
* vol_pol, 24 cycles: every distance up to 13 items,
* vol_skip, 15 cycles: the S8 check of cycle 13 has a header behind four
  items, which covers every item that decides between the header's early
  lookup and its S8, but not the items five to seven ahead whose decisions
  reach the early lookup through the S9 and S10 registers and the memory,
* vol_expiry, 20 cycles: the S10 check up to cycle 18,
* vol_release, 21 cycles: an entry that expires in cycle 2 at an interval of
  4 can be late under ``f_release_lag`` from cycle 19, the last cycle that
  the depth checks, so the group checks the first cycle past the lag bound
  of such an entry and no more,
* vol_verdict, 28 cycles: verdicts leave from cycle 12 on, so the checks
  cover 15 cycles of verdicts under any pattern of ready, including a stall
  that closes the input and the drain of the verdict FIFO behind it,
* vol_decide, 12 cycles: the S8 checks of cycles 9 and 10 and the S9 check
  of cycle 10. The decision reads only the item, the row and cut values, and
  the row is the reference row of an arbitrary starting table, so one item
  of each kind at S8 already meets every row that the invariants allow. A
  scan op can reach S8 in cycle 9 because the due count is cut,
* vol_records, 16 cycles: records leave S9 from cycle 10 and the event
  output from cycle 11, so the checks cover the records of up to five items
  in a row and their passage through the event FIFO under any pattern of
  ready. Each item meets a row of the arbitrary starting table, so one step
  of the count is checked for every row that the invariants allow. A run of
  20 cycles (smtbmc bitwuzla) timed out at 1,200 s on the shared host, and
  a run of 24 cycles (abc bmc3) was stopped after it had passed 16 cycles
  in 11 minutes.

.. list-table::
   :header-rows: 1
   :widths: 16 10 18 28 28

   * - Group
     - Start
     - Engine
     - Depth
     - Result
   * - vol_cms
     - warm
     - abc bmc3
     - 17 cycles
     - Pass, 314 s
   * - vol_cms_rule
     - warm
     - smtbmc bitwuzla
     - 12 cycles
     - Pass, 44 s (run on its own)
   * - vol_pol
     - warm
     - abc bmc3
     - 24 cycles
     - Pass, 350 s
   * - vol_skip
     - warm
     - smtbmc bitwuzla
     - 15 cycles
     - Pass, 520 s
   * - vol_keys
     - warm
     - smtbmc bitwuzla
     - unbounded (k-induction of length 3)
     - Proved, 107 s (run on its own)
   * - vol_expiry
     - warm
     - abc bmc3
     - 20 cycles
     - Pass, 167 s
   * - vol_release
     - warm
     - smtbmc bitwuzla
     - 21 cycles
     - Pass, 628 s
   * - vol_verdict
     - warm
     - abc bmc3
     - 28 cycles
     - Pass, 625 s
   * - vol_commit
     - reset
     - abc pdr
     - unbounded
     - Proved, 178 s
   * - vol_decide
     - warm
     - smtbmc bitwuzla
     - 12 cycles
     - Pass, 280 s
   * - vol_records
     - warm
     - abc bmc3
     - 16 cycles
     - Pass, 310 s

Each run time is the wall time of one group, run by ``make vol-formal`` with
at most three groups at a time on a shared host with a load average of 35 to
43 on 8 cores, where a group got about a fifth of a processor. vol_keys,
for example, took 860 s of wall time and 168 s of processor time. The final
``make vol-formal`` reports 11 groups passed and none failed.

vol_cms_rule and vol_keys were later moved to smtbmc with bitwuzla, the
engine that reached the same result in the least processor time. Each
engine was run alone with ``sby`` on a host with a load average of 30 to
40. vol_cms_rule passed its 12 cycles in 25 s of processor time with
bitwuzla and 81 s with abc bmc3, and vol_keys was proved in 62 s with
bitwuzla and 170 s with yices. The table gives the wall times of the
bitwuzla runs.

A bounded pass says nothing about behaviour that the assumptions rule out.
To show that the new checks reach the logic they are meant for, the
deliberate test bugs below were each applied to a copy of the RTL, never to
the product, and the group was run on the copy with its own script. Each
failure is given as the depth of the first failing check.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Deliberate test bug
     - Group
     - Result
   * - S7 same-set flag of ``shm_vol_pol`` held at 1
     - vol_pol
     - Fails ``f_pol_row`` at 12 cycles
   * - Set compare of the S6 forwarding hop ignored
     - vol_pol
     - Fails ``f_pol_row`` at 15 cycles
   * - Insert takes a free way before the key's own expired way
     - vol_decide
     - Fails ``f_ref_insert`` at 11 cycles
   * - Bucket limit compare made strict (TAT below the limit)
     - vol_decide
     - Fails ``f_ref_bucket`` at 11 cycles
   * - No overflow record for a full set whose stamp is from another
       window
     - vol_decide
     - Fails ``f_ref_overflow`` at 11 cycles
   * - No release record when an insert reuses the key's own expired way
       beside a free way
     - vol_records
     - Fails ``f_record_entry`` at 12 cycles
   * - Policer read or delete of an expired entry reports the fields of
       way 0's empty match
     - vol_decide
     - Fails ``f_ref_sw`` at 12 cycles
   * - Overflow stamp retired only past 64 windows
     - vol_decide
     - Fails ``f_ref_scan`` at 11 cycles

With ``shm_vol_props`` bound into ``shm_vol_top``, all 47 scenarios of the
meter's testbench pass at the full and the formal size, so no concurrent
assertion of the checker fires on them. The same holds with
``shm_vol_ref_bind.sv`` added to the testbench's file list, which binds
``shm_vol_pol_ref`` (``p_ref_bucket``, ``p_ref_insert``, ``p_ref_overflow``,
``p_ref_sw``, ``p_ref_scan``, ``p_ref_other``) and ``shm_vol_record_chk``
(``p_record_entry``, ``p_record_pair``). In simulation the reference reads
the row that the RTL carries to S8, which ``p_pol_row`` checks, and the cost
figures of the real cost unit.

What was not proved
-------------------

The checks leave out the following:

* the live-copy tables and bank selects of the product size, which the RAM
  wrapper uses only above its flop limit,
* the key, hash and cost units, which are cut,
* values beyond those of ``NARROW_DATA`` in the table groups,
* the empty row that an initialization item writes, because the warm groups
  inject none. ``p_ref_other`` checks it in every simulation,
* the result of a sketch read, apart from the counts that vol_cms_rule
  checks,
* the cost figures themselves. vol_decide assumes that the cut figures
  follow the bucket arithmetic from a free cost, so the product of frame
  length and rate is left to simulation,
* records beyond the event FIFO entry when a record has been dropped, and
  the release that an entry still held at the end of a trace will get.
  ``f_record_entry`` shows that no entry leaves a way without its release
  record, but not that the scanner reaches it, which the release groups
  bound,
* ``f_skip_listed`` with headers in both policer sets, and beyond 15
  cycles, where the early lookup of a header meets the decisions of items
  five to seven ahead. The statement is checked in every simulation as
  ``p_skip_listed``, and the policer unit checks it as ``a_listed_kept``,
* software ops in the release premise,
* ``f_release_bound`` on its own, which needs at least 31 cycles after the
  expiry and cannot fail within 21 cycles. ``f_release_lag`` implies it and
  can fail within the depth at an interval of 4 only. The bound at every
  interval and at the full size is checked in simulation by
  ``p_release_bound`` and ``p_release_lag``,
* traces longer than the stated depths, so a state that takes longer to
  build is covered only as far as the arbitrary starting tables hold it.
