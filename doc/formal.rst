Formal verification
===================

The formal checks run SymbiYosys on the whole block at the formal size
(``SHM_SIZE_FORMAL``): 4 sketch sets of 2 ways, 1 blacklist set of 4 ways and
16-bit bitmaps. At this size both tables are small enough for the RAM wrapper
to hold them in flops, so the formal model has no live-copy tables. The
harness ``shm_formal`` instantiates ``shm_top`` with every input free:
descriptors, the time bus, both ready inputs and all AXI4-Lite channels. It
reaches internal signals by hierarchical reference and changes no port or
behaviour of the RTL.

A reference module, ``shm_shadow``, holds what a sequential machine would
hold: a copy of each table written with every table write at S9, the count
of verdicts sent, the number of headers still owed a verdict, the settings
sampled at S0 for each stage, and the wait of every expired blacklist entry
(see Release bound checker). It also applies the sketch rules of the
specification to the reference row of the item at S8 and predicts the outcome, the insert request and the row that
the item writes at S9. The same module feeds both the one-expression
assertions of the harness and the concurrent assertions of ``shm_props``,
which is bound into ``shm_top`` in the Verilator testbench.

Starting state
--------------

The table groups (forward, blkey, expiry) and the verdict group start warm.
Reset is asserted in the first cycle, so every control register, every valid
bit of the pipeline and every forwarding enable starts in its reset state.
The scripts cut the initialization counter and its done flag, and the
harness holds them at the values they reach when initialization ends. No
initialization item is injected and headers can be accepted from the first
cycle after reset. The table memories, the pipeline data registers, the read
registers of the sketch table and the reference tables are never reset, so
they start with arbitrary contents.

In the first cycle after reset the table contents are constrained only by the
invariants that the design keeps:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Invariant
     - Statement
   * - Reference tables
     - Every reference row equals the row of the table memory.
   * - Blacklist copies
     - The copy read for the other key holds the same rows as the main copy.
   * - Blacklist keys
     - No blacklist row holds one key in two valid ways.
   * - Blacklist expiry
     - The difference of every valid entry's expiry and the current time is
       not between -2^31 and -2^30 ms. The scanner releases an entry long
       before that, and such an entry would read as live again a few
       milliseconds later because the signed compare wraps.
   * - Sketch ages
     - Every valid slot is younger than 128 windows at the current epoch,
       because both pass ages restart at zero with reset and mark no set
       overdue.
   * - Sketch fingerprints
     - No sketch row holds one fingerprint in two held slots.

Ones-counts are not stored in the sketch table. They are computed from the
bitmaps at S7 and carried only by the forwarding registers, whose enables are
reset, so they need no invariant.

The table groups also restrict keys and fingerprints (``NARROW_DATA``). Every
key, other key and software op key has its upper 61 bits zero, and every
fingerprint from the hash cut and in the table has its upper 30 bits zero.
The design only compares these values for equality, and 8 keys and 4
fingerprints are enough to make every way of a row match or differ from the
item. The restriction removes the wide comparators that the solvers cannot
handle at these depths. A restriction removes behaviour, so a pass holds for
the restricted values only.

The commit and release groups start from reset with the normal
initialization. The table memories and every register without a reset start
with arbitrary contents, and the initialization sweep (4 items, done at
cycle 16) is part of every trace.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Group
     - Assertion
     - Statement
   * - forward
     - ``f_sketch_row``
     - An item that reads the sketch sees at S8 the row of its set that the
       reference table holds, or the row being written at S9 when that write
       is to its set.
   * - forward
     - ``f_sketch_counts``
     - The ones-counts carried with that row equal the popcount of each
       way's bitmap.
   * - forward
     - ``f_sketch_outcome``
     - The sketch outcome, insert request and retry flag at S8 equal those
       that the sketch rules give for the reference row.
   * - forward
     - ``f_sketch_decision``
     - The row that the sketch decides at S8 for the write at S9 is the row
       that the sketch rules give for the reference row. It is written
       whenever the rules change the row or allocate a slot, and nothing is
       written where the rules say so (a hit whose bit is already set and
       that does not cross, a refused retry of a slot that holds the current
       stamp, an untracked miss, a header that is not counted and does not
       hit a reported slot).
   * - forward
     - ``f_sketch_write``
     - The same holds for the row at the write port of the table at S9.
   * - verdict
     - ``f_verdict_seq``
     - Every valid verdict carries a sequence number equal to the number of
       verdicts already taken, modulo 1,024.
   * - verdict
     - ``f_verdict_header``
     - No verdict is valid unless more headers were accepted than verdicts
       taken.
   * - blkey
     - ``f_blacklist_row``
     - An item that reads the blacklist (header, scan op with a blacklist
       part, blacklist software op) sees at S8 the reference row of its set,
       or the row being written at S9 to that set.
   * - blkey
     - ``f_keys_unique``
     - No blacklist row written at S9 holds one key in two valid ways.
   * - skip
     - ``f_skip_listed``
     - A header that skipped the sketch read after the early lookup at S4 is
       listed at S8. This group is not part of ``make formal`` (see below).
   * - expiry
     - ``f_listed_live``
     - A header is listed at S8 only when the reference row of its set holds
       a valid entry of its key that is live at the header's own millisecond
       time, or the reference row of its other key's set holds such an entry
       of the other key.
   * - expiry
     - ``f_live_listed``
     - Such a header is always listed, so the pending-insert bypass leaves no
       gap.
   * - expiry
     - ``f_verdict_listed``
     - A verdict with reason "listed" is formed at S10 only for a header
       that met the condition of ``f_listed_live`` at S8.
   * - release
     - ``f_release_bound``
     - An entry that the reference table first holds as expired in cycle e
       is removed by a write at S9 no later than cycle
       e + ``BL_SETS * SCAN_INTERVAL + 23``, as long as the release premise
       has held since e. ``SCAN_INTERVAL`` is the largest interval in force
       from cycle e - 1 on. At the formal size this is e + ``SCAN_INTERVAL``
       + 23.
   * - release
     - ``f_release_lag``
     - The same with e + ``BL_SETS * SCAN_INTERVAL`` + W + 7, where
       W = min(16, ``SCAN_INTERVAL`` - 3). This equals the bound from an
       interval of 19 on and is smaller below it, so it implies
       ``f_release_bound`` and can fail at a smaller depth. At the formal
       size with an interval of 4 it is e + 12.
   * - commit, release
     - ``f_init_order``
     - Initialization writes end before the input opens.
   * - commit
     - ``f_flip_idle``
     - The active bank never flips while an item of the inactive bank is in
       flight.
   * - commit
     - ``f_action_bank``
     - The block action of every header verdict at S10 equals the action of
       the bank that was active when the header was accepted.
   * - commit
     - ``f_threshold_bank``
     - The threshold used at S8 equals the threshold of the bank that was
       active when the item entered S0.

The sketch rules in the reference follow the Sketch section of the
specification. A slot is held when it is fresh, or valid, reported, in a set
that is not overdue and younger than 128 windows. A header hits a held slot
with its fingerprint. A reported hit blocks every header, counted or not,
and frees the slot when the insert succeeds or otherwise restamps it when
its stamp differs. A hit that sets a new bit raises the activity of its
slot by one, up to 3. A counted miss is admitted by its admission bits, or
by the claim of its set when the claim is valid and its tag equals the low 4
bits of the header's fingerprint. An admitted miss takes the lowest way that
is not held, if there is one. When both ways are held and reported it is untracked
with no write. Otherwise a way is established when it is reported or its
ones-count is at least the threshold of the header's bank divided by 3 and
rounded down, and active when its activity is above 0. The candidate is the
way beside a reported way, else the way beside the only established way,
else the way with the lower activity. At equal activity it is way 1 when the
newest flag of way 0 is set and way 0 when it is clear if neither way is
established and both activities are 0, and otherwise the way with fewer
ones (way 0 on a tie). A
miss that only the claim admits (its admission bits are not zero) and whose
candidate is active beside an established way is untracked with no write.
Any other miss whose candidate is active is refused and untracked, and the
rest replace the candidate. A software sketch insert
that misses takes the lowest way that is not held, or else the way with
fewer ones, reported or not and whatever its activity. Software sketch ops,
sketch scans and initialization items are predicted as well. Overdue is
computed from the sweep position and pass flags that the item carries, as in
the specification. The blacklist outcome (listed, insert possible) and the
threshold are taken from the RTL, because the expiry and commit groups check
them. The ones-counts are also taken from the RTL, because
``f_sketch_counts`` checks them against the row and a popcount on both sides
is slow to prove equal.

The proofs compare whole rows with the claim of their set, so the reference
writes the activity, the newest flag and the claim exactly. The tag of an
invalid claim is not compared, because a cleared claim is told by its valid
bit alone, and a set whose only change would be that tag need not be
written. A header that
takes or replaces a way clears the newest flag of the other way and the
claim. A take of a free way lowers the activity of the other way to 1 when
it is above 1, whether that way is held or not, and a replacement lowers it
by one when it is above 0. The other way and the claim change in this way
also when the header crosses and frees its slot. The slot that such a header
writes has the newest flag set and an activity of 0, except that a take of a
free way beside a held way whose activity is then 1 writes an activity of 1. A software
insert, on a hit or a miss, writes an activity of 0 and the newest flag
clear and leaves the other way alone. A hit that sets a new bit writes its
activity plus one, up to 3, also when it crosses and its insert is refused,
and keeps its newest flag. A refused crossing without a new bit and a
restamp leave the activity unchanged, and a hit whose bit is already set and
that does not cross writes nothing. A refused miss writes the row with the
claim set valid with the low 4 bits of its fingerprint as the tag and the
candidate's activity set to 0 when the candidate is not established and the
other way is, or lowered by one otherwise, and nothing else changed. Hits, software
sketch ops and scans leave the claim alone. A slot freed by a crossing or a retry,
deleted or retired keeps every field but the valid bit, which is cleared.
Initialization writes zero rows and an invalid claim.

The warm start allows every activity with every count and every pair of
newest flags. This includes a valid slot with an activity above its
ones-count and a row with both newest flags set, neither of which the design
writes, because every allocation clears the flag of the other way and
software and initialization only clear flags. No invariant excludes such
rows, because the specification names a candidate for every pair of flags
(way 1 when both are set), so the rule is checked on a wider set of rows
than it meets.

The release bound follows from the scanner rules. Let the last scan op
before the expiry be injected in cycle x, at most e - 1. Scan ops fall due
every ``SCAN_INTERVAL`` cycles, so the j-th scan op after it has fallen due
by x + j * ``SCAN_INTERVAL``. Under the premise a free cycle comes within
every W = min(16, ``SCAN_INTERVAL`` - 3) cycles, and a waiting op can use a
free cycle once the 4-cycle gap after the previous op has passed. Because
W + 3 is at most ``SCAN_INTERVAL``, the j-th op is then injected by
x + j * ``SCAN_INTERVAL`` + W - 1 for every j. One of the next ``BL_SETS``
ops visits the entry's set, and its write at S9 follows 9 cycles after
injection, which gives e - 1 + ``BL_SETS * SCAN_INTERVAL`` + W - 1 + 9. With
W at most 16 this is the bound, and with W itself it is the lag form.

Release bound checker
---------------------

The reference keeps, for every blacklist way, the wait, the premise flag and
the largest scan interval of its current expired run as they stand in the
cycle after the last visit of its set. The wait restarts when a write at S9 puts
another entry into the way, because a refresh or replacement can store an
entry that is already expired on arrival (its item sampled the millisecond
clock at S0, up to 9 ticks earlier). The way then stays expired without a
break, but the new entry's wait starts with its write. The
``refresh_expired`` scenario produces such chains of refreshes.

A set is visited in a cycle when it is written at S9, when a cursor that
takes ``CHECK_SETS`` sets per cycle reaches it, and in every cycle with reset
or a new scan interval. A visit checks every cycle since the previous visit
of the set. The run is late in cycle t when its wait in t exceeds the bound
and the premise held from its first expired cycle to t - 1, and the earliest
such t is the one tested, because the wait grows and the premise only
breaks. A run that began after the previous visit began in the cycle after
it or, for an entry that was live at that visit, at the millisecond tick
that reached its expiry. That cycle is read from a ring of recent tick
cycles, which relies on the millisecond clock of the time base stepping by
at most one per cycle and restarting at zero with reset. Whether the premise
held is read from a ring of the premise run lengths of recent cycles. The
scan interval cannot change between two visits of a set, because a new
interval visits every set.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Size
     - Sets visited per cycle
     - Cycles between cursor visits
     - Late entry reported
   * - formal (1 set)
     - 1
     - 1
     - in the cycle it passes the bound
   * - layout (256 sets)
     - 16
     - 16
     - up to 15 cycles later
   * - full (1,024 sets)
     - 16
     - 64
     - up to 63 cycles later

At the formal size the gap between two visits is the constant one, so the
formal model holds neither ring and keeps the per-way state of a check of
every entry in every cycle.

A write at S9 adds one visit, so the work per cycle does not depend on the
table size, except in the cycles with reset or a new interval, which visit
every set. At the full size, a check of every entry in every cycle took most
of the simulation time. The scenarios ``expire_4096`` (74,300 cycles) and
``release`` (17,300 cycles) took 55 s and 14.5 s of processor time with it,
and take 1.3 s and 0.3 s with the visits (Verilator's own figure for one run
of the testbench that ``make tb`` builds, on the stimulus of ``make test``).

A late entry is reported by the next visit of its set, which gives the
verdict that a check of every entry in every cycle gives, later by up to the
cursor period. With the scanner changed on a copy of the RTL to skip
blacklist set 5, ``expire_4096`` fails ``p_release_lag`` 8 cycles after the
cycle in which the check of every entry failed it. When a simulation ends, the cycles since each set's
last visit are checked once more (``p_release_end``), so a scenario that ends
before the next visit still fails. The cycles before a reset in the middle of
a scenario are not covered in this way, because the assertions are disabled
during reset, so at the full size a late release in the last 63 cycles before
such a reset is not reported.

Assumptions and abstractions
----------------------------

Every group assumes that reset is asserted in the first cycle only. No
AXI4-Lite or AXI4-Stream protocol is assumed, so the registers and streams
are checked against any input sequence. The RTL is read with ``SYNTHESIS``
defined, which leaves out its own concurrent assertions because Yosys reads
only one-expression assertions. They run in simulation.

The release group also assumes that no software op is pending. With software
ops free, abc bmc3 did not finish frame 40, the first in which a release can
be late, within 9 minutes, while it takes about 2 minutes without them.
Software ops in the premise are therefore covered by simulation only
(``p_release_bound`` and ``p_release_lag`` in every scenario). The rest of
the premise under which the specification states the release bound is
tracked for every entry by the reference: no run of cycles with an accepted
header or an injected software op longer than 15 cycles or longer than
``SCAN_INTERVAL`` - 4 cycles, and no scan op without its blacklist part. An
entry whose wait saw the premise broken is not checked. The collector's
ready input and the scan interval are free, and the interval can be changed
by commits.

The scripts cut the outputs of ``shm_key`` and ``shm_hash`` (key, other
key, counted flag and all hash results), so every header gets a free key and
other key, sketch set, fingerprint, bitmap bit and admission bit, with both
blacklist sets kept below ``BL_SETS``. The properties do not depend on the hash function, and the cut
removes the XOR networks that the solvers cannot handle. A cut only adds
behaviour, so a pass also holds for the real hashes, while a failure must be
checked against them. Further cuts per group remove logic that the
properties do not depend on:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Group
     - Signals cut to free values
   * - forward, blkey, expiry
     - Event FIFO count seen by the room rule, blacklist occupancy seen by
       the blacklist salt check. Maintenance ops and salt changes can then
       happen at any time. Initialization counter and done flag (warm start).
   * - forward
     - The same, plus the early lookup at S4 and the listed and insert
       outcomes at S8, so every header can read the sketch or skip it and
       every insert can succeed or be refused.
   * - verdict
     - The same, plus the S4 and S8 table outcomes and the software op
       completion. None of them reaches a sequence number.
   * - release
     - Insert request and retry flag from the sketch, so any header can
       insert at S8. Event FIFO count and blacklist occupancy as for the
       table groups, so a scan op can lose its blacklist part in any cycle,
       which breaks the premise of every entry waiting then.

The forward group assumes that a header that skipped the sketch read is
listed at S8. Without it a free outcome could send a header that has no row
into the sketch rules. The same statement is ``f_skip_listed``. It ran
inside the expiry group at 20 cycles and held for the first 16 frames before
that run reached its timeout, because it brings the early lookup at S4 into
the cone of the check. It was therefore moved to a group of its own
(``CHECK_SKIP``) that ``make formal`` does not run, and it is checked in
every simulation as ``p_skip_listed``.

The software op completion is left intact in the table groups. A free
completion lets a new command replace the operands of an op still in the
pipeline, which the block never does, and gives false failures.

The verdict group carries helper assertions that are checked with it: the
number of headers owed a verdict equals the headers in the pipeline plus the
verdict FIFO count, their sequence numbers are consecutive in both, and the
FIFO pointers agree with the count.

Results
-------

``make formal`` runs every group and fails when any of them fails, errs or
times out, unless the group is listed in ``formal/known_failures.txt``. Each
``.sby`` file sets a timeout, so an undecided proof is a failure. A bounded
check covers every input sequence of its depth, counted in cycles from the
reset cycle.

A clocked assertion is evaluated on the values of the cycle before, so a
depth of N cycles checks the values of cycles 0 to N - 2. From a warm start a
header accepted in cycle 1 reaches S8 in cycle 9 and S9 in cycle 10. An item
checked in cycle n at S8 can therefore follow n - 9 items that were accepted
back to back, each of which can write its set. The sketch forwards from up to
five items ahead and the blacklist from up to seven, and the depths are
chosen so that every group sees every distance behind a full run:

* forward, 16 cycles: S8 checks up to cycle 14, five items ahead,
* blkey, 19 cycles: S8 and S9 checks up to cycle 17, seven items ahead or
  more,
* expiry, 20 cycles: the S10 check up to cycle 18, seven items ahead,
* verdict, 28 cycles: 16 headers are owed a verdict from cycle 17, so the
  room rule closes the input and the verdict FIFO fills behind it.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 22 40

   * - Group
     - Start
     - Engine
     - Depth
     - Result
   * - forward
     - warm
     - smtbmc (bitwuzla)
     - 16 cycles
     - Pass, 74 s
   * - verdict
     - warm
     - abc bmc3
     - 28 cycles
     - Pass, 77 s
   * - blkey
     - warm
     - smtbmc (bitwuzla)
     - 19 cycles
     - Pass, 79 s
   * - expiry
     - warm
     - abc bmc3
     - 20 cycles
     - Pass, 76 s
   * - release
     - reset
     - smtbmc (bitwuzla)
     - 42 cycles
     - Pass, 115 s
   * - commit
     - reset
     - abc pdr
     - unbounded
     - Proved, 19 s

The run times are wall times of one ``make -j2 formal`` run, 268 s in all,
on a shared host with a load average of 10 to 11 on 8 cores.

forward, blkey and release run smtbmc with bitwuzla, the engine that reached
the same depth in the least processor time. Each engine was run alone with
``sby`` on a host with a load average of 30 to 40, two groups at a time on
two processors. forward took 143 s of processor time with bitwuzla and 301 s
with abc bmc3, blkey 159 s and 241 s, and release 211 s with bitwuzla and
518 s with yices. The table gives the wall times of the bitwuzla runs.

The checks leave out the following:

* the live-copy tables and bank selects of the product size, which the RAM
  wrapper uses only above its flop limit,
* the hash and key networks, which are cut,
* keys and fingerprints beyond the few values of ``NARROW_DATA`` in the table
  groups,
* traces longer than the stated depths, so a state that takes longer to
  build is covered only as far as the arbitrary starting tables hold it,
* the scanner's retirement guarantee, which enters only as the age and
  expiry invariants of the starting state.

Reachability
------------

A bounded pass says nothing about cases that the assumptions rule out, so the
forward harness has a ``REACH`` option that turns one case of the sketch
rules into an assertion that is expected to fail. Cases 0 to 4 are a header
at S8 that hits a reported slot with an older stamp while its insert is
refused (a restamp), cases 5 to 9 an admitted miss whose way 0 is held,
cases 10 to 14 an admitted miss that is refused, and cases 15 to 19 an
admitted miss that replaces an established way with an activity of 0 beside
another established way. Case k, k + 5, k + 10 and k + 15 also require that
the item k + 1 ahead wrote the same set, so the row reaches the header
through that forwarding distance. These runs use the forward script with
``-D REACH=k`` added and are not part of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Case
     - Distance
     - Result
   * - 0, 5
     - 1
     - Both reached at frame 11.
   * - 1, 6
     - 2
     - Both reached at frame 12.
   * - 4, 9
     - 5
     - Both reached at frame 15.
   * - 2, 3, 7, 8
     - 3, 4
     - Not run for lack of time.
   * - 10, 15
     - 1
     - Both reached at frame 11.
   * - 14, 19
     - 5
     - Both reached at frame 15.
   * - 11 to 13, 16 to 18
     - 2 to 4
     - Not run.


The release group is shallow for what it checks. The earliest entry is
written at S9 by a header accepted when initialization ends, and a late
release under ``f_release_lag`` can show from frame 40 at a scan interval of
4, where the lag bound is 12 cycles. At 42 cycles that is the only interval
covered, and ``f_release_bound``, whose bound is at least 27 cycles, cannot
fail within the depth. Each frame from 40 on took abc bmc3 several minutes,
so the depth was not raised. With the release-bound checker that visits sets
by cursor, abc bmc3 once needed 1,499 s of the 1,500 s time-out and once
reached it, while smtbmc with yices finished the same depth in 432 s. On a
shared host with a load average of 17 to 19 on 8 cores, each engine was then
run alone, pinned to one processor. smtbmc with yices passed in 577 s of
processor time (1,100 s of wall time), and abc bmc3 reached the 1,500 s
time-out in frame 41, after frame 40 had ended at 271 s. Later, on a host
with a load average of 30 to 40, smtbmc with bitwuzla passed in 211 s of
processor time and smtbmc with yices in 518 s, within the same hour on the
same two processors. The group now runs smtbmc with bitwuzla only, because
a race of engines costs the processor time of all of them until the first
one ends. The bound at every interval and at the full size is checked by ``p_release_bound`` and ``p_release_lag`` in simulation,
in every scenario and in particular in the release scenarios of the
verification document.

With the scanner's gap rule changed to six cycles on a copy of the RTL, the
group fails at frame 40 (``f_release_lag``), so the depth is enough to catch
a scanner that falls behind at an interval of 4.

Unbounded proofs
----------------

None of the warm groups is proved unbounded. The following were tried and
are not part of ``make formal``:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Group
     - Method
     - Outcome
   * - verdict
     - smtbmc (yices) k-induction, depth 1
     - The induction step fails in 1 s, because the clocked assertions are
       checked one cycle late and the first cycle is left unconstrained.
   * - verdict
     - smtbmc (yices) k-induction, depth 2 and 4
     - Induction step undecided after 5 minutes.
   * - verdict
     - abc pdr, warm start
     - Undecided after 15 minutes.
   * - forward, blkey
     - smtbmc (yices, bitwuzla), bounded, warm start without the restricted
       keys and fingerprints
     - Stalled at step 10 to 13 for over 5 minutes.
   * - forward, blkey
     - abc bmc3, warm start without the restricted keys and fingerprints
     - Frame 11 (forward) and frame 17 (blkey) took 150 s and 190 s, with
       each frame about twice as long as the one before.

Earlier attempts from reset gave the same picture: abc pdr did not converge
within 20 minutes on the forward, verdict, blkey and expiry groups, and a
k-induction of the forward group passed its base case to depth 10 but had not
finished the induction step after 30 minutes. On the release group abc pdr
had reached frame 16 without converging after 5 minutes and was stopped,
smtbmc with yices did not finish step 29 in 2 minutes, and btormc did not
accept the model.
