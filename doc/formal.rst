Formal verification
===================

The formal checks run SymbiYosys on the whole block at the formal size
(``SHM_SIZE_FORMAL``): 4 sketch sets of 2 ways, 1 blacklist set of 4 ways and
16-bit bitmaps. The harness ``shm_formal`` instantiates ``shm_top`` with every
input free: descriptors, the time bus, both ready inputs and all AXI4-Lite
channels. It reaches internal signals by hierarchical reference and changes
no port or behaviour of the RTL. The table memories and every register
without a reset start with arbitrary contents, so the initialization sweep
(4 items) is part of every trace.

A reference module, ``shm_shadow``, holds what a sequential machine would
hold: a copy of each table written with every table write at S9, the count
of verdicts sent, the number of headers still owed a verdict, the settings
sampled at S0 for each stage, and the wait of every expired blacklist entry.
The same module feeds both the one-expression assertions of the harness and
the concurrent assertions of ``shm_props``, which is bound into ``shm_top``
in the Verilator testbench.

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
     - ``f_blacklist_row``
     - An item that reads the blacklist (header, scan op with a blacklist
       part, blacklist software op) sees at S8 the reference row of its set,
       or the row being written at S9 to that set.
   * - verdict
     - ``f_verdict_seq``
     - Every valid verdict carries a sequence number equal to the number of
       verdicts already taken, modulo 1,024.
   * - verdict
     - ``f_verdict_header``
     - No verdict is valid unless more headers were accepted than verdicts
       taken.
   * - blkey
     - ``f_keys_unique``
     - No blacklist row written at S9 holds one key in two valid ways.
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

The reference keeps a wait counter, a premise flag and the largest scan
interval seen for every blacklist way. The wait restarts when a write at S9
puts another entry into the way, because a refresh or replacement can store
an entry that is already expired on arrival (its item sampled the
millisecond clock at S0, up to 9 ticks earlier). The way then stays expired
without a break, but the new entry's wait starts with its write. The
``refresh_expired`` scenario produces such chains of refreshes.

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
       happen at any time.
   * - verdict
     - The same, plus the S4 and S8 table outcomes and the software op
       completion. None of them reaches a sequence number.
   * - release
     - Insert request and retry flag from the sketch, so any header can
       insert at S8. Event FIFO count and blacklist occupancy as for the
       table groups, so a scan op can lose its blacklist part in any cycle,
       which breaks the premise of every entry waiting then.

The software op completion is left intact in the table groups. A free
completion lets a new command replace the operands of an op still in the
pipeline, which the block never does, and gives false failures.

The verdict group carries helper assertions that are checked with it: the
number of headers owed a verdict equals the headers in the pipeline plus the
verdict FIFO count, their sequence numbers are consecutive in both, and the
FIFO pointers agree with the count. Every group checks that initialization
has ended before the input opens.

Results
-------

``make formal`` runs every group and fails when any of them fails, errs or
times out. Each ``.sby`` file sets a timeout, so an undecided proof is a
failure. A bounded check covers every input sequence of its depth, counted
in cycles from the reset cycle. Initialization ends at cycle 16, a header
accepted then reaches S8 at cycle 24 and its verdict leaves at cycle 27, so
the bounded checks cover the first few items after initialization only. The
run times below were measured with ``make -j`` on a shared host under heavy
load.

.. list-table::
   :header-rows: 1
   :widths: 12 16 18 54

   * - Group
     - Engine
     - Depth
     - Result
   * - forward
     - abc bmc3
     - 30 cycles
     - Pass, 176 s
   * - verdict
     - abc bmc3
     - 40 cycles
     - Pass, 80 s
   * - blkey
     - abc bmc3
     - 30 cycles
     - Pass, 39 s
   * - expiry
     - abc bmc3
     - 28 cycles
     - Pass, 45 s
   * - release
     - abc bmc3
     - 42 cycles
     - Pass, 710 s
   * - commit
     - abc pdr
     - unbounded
     - Proved, 31 s

The release group is shallow for what it checks. The earliest entry is
written at S9 by a header accepted when initialization ends, and a late
release under ``f_release_lag`` can show from frame 40 at a scan interval of
4, where the lag bound is 12 cycles. At 42 cycles that is the only interval
covered, and ``f_release_bound``, whose bound is at least 27 cycles, cannot
fail within the depth. Each frame from 40 on took abc bmc3 several minutes,
so the depth was not raised. The bound at every interval and at the full
size is checked by ``p_release_bound`` and ``p_release_lag`` in simulation,
in every scenario and in particular in the release scenarios of the
verification document.

With the scanner's gap rule changed to six cycles on a copy of the RTL, the
group fails at frame 40 (``f_release_lag``), so the depth is enough to catch
a scanner that falls behind at an interval of 4.

Unbounded proofs were also tried and are not part of ``make formal``. The
abc pdr engine did not converge within 20 minutes on the forward, verdict,
blkey and expiry groups. A k-induction of the forward group with smtbmc
(yices), helped by the assertion that the reference tables equal the table
memories, passed its base case to depth 10 but had not finished the
induction step after 30 minutes. A k-induction of the verdict group with the
helpers above did not finish in 9 minutes. On the release group abc pdr
had reached frame 16 without converging after 5 minutes and was stopped,
smtbmc with yices did not finish step 29 in 2 minutes, and btormc did not
accept the model.
