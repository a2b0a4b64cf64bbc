Coverage
--------

Code coverage is collected by Verilator on coverage builds of the top-level
testbench at the full and the formal size. Both builds use the sources of the
plain testbench build plus ``dv/cov/shm_cover.sv`` and add
``--coverage-line --coverage-user``. They are split by module (``VLT_SPLIT``
in ``dv/tb/tb.mk``), because the top-level mutant rows rebuild them with one
module changed and take every other object from ccache. Every top-level scenario of
``dv/tests/cases`` runs on them through ``dv/run_tests.py``, and every unit
run of ``dv/unit/unit.mk`` is rebuilt with the same options and run once.
Each run writes its own ``coverage.dat``. ``dv/cov/report.py`` merges them with
``verilator_coverage --write``, writes annotated sources with
``verilator_coverage --annotate``, computes the figures and checks the
targets. ``make coverage`` does all of this in ``build/cov``. Toggle
coverage is not collected.

Verilator gives two kinds of code points, and the figures count them
separately. A line point is one straight run of statements, and the source
lines it stands for are listed with it. A branch point is one arm of an
``if``, a ``case`` item or a ``?:`` inside a procedural block. Continuous
assignments carry no points. Points of one source location in several
instances or generate blocks are merged, so a point counts as hit when any
instance hits it. Only ``rtl/*.sv`` is counted, not the macro models in
``rtl/models``.

``make coverage`` fails when total line or branch coverage is under 90%, when
a cover point is not hit, when a run failed or left no coverage data, or when
an exclusion matches no point.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.txt`` lists every exclusion with its reason. An entry
names a region of source (a conditional block or a function), never a single
point that happened to be missed. The meter's coverage reads this list as
well as its own, so the shared modules are excluded alike in both blocks.

.. list-table::
   :header-rows: 1

   * - Region
     - Reason
   * - Every ```ifndef SYNTHESIS`` block in ``rtl/*.sv``
     - Concurrent assertions and their bookkeeping, which synthesis never
       sees
   * - Function ``remainder_matrix`` in ``shm_remainder.sv``
     - Constant function that builds the XOR matrix during elaboration, so
       no simulation executes its lines

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in small modules that are
bound into ``shm_top``, ``shm_sketch``, ``shm_bl``, ``shm_age``, ``shm_cfg``
and ``shm_evt`` and read their internal signals. A hit is a cycle in which
the condition holds, summed over every run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Hits
   * - ``c_sk_forward_hop2``
     - Sketch row at S7 taken from the item two ahead
     - 24,952
   * - ``c_sk_forward_hop3``
     - Sketch row at S7 taken from the item three ahead, none younger
     - 16,087
   * - ``c_sk_forward_hop4``
     - Sketch row at S7 taken from the item four ahead, none younger
     - 14,033
   * - ``c_sk_forward_hop5``
     - Sketch row at S7 taken from the item five ahead, none younger
     - 11,904
   * - ``c_sk_forward_last_hop``
     - Sketch row at S8 taken from the item one ahead
     - 24,569
   * - ``c_sk_reported_old_hit``
     - Header hit on a reported slot of an earlier window
     - 4,091
   * - ``c_sk_restamp``
     - Reported slot of an earlier window restamped after a refused retry
     - 3,741
   * - ``c_sk_restamp_last_hop``
     - Restamp of a reported slot whose row came from the item one ahead
     - 1,643
   * - ``c_sk_refused_free``
     - Counted miss not admitted while a way was not held
     - 722,327
   * - ``c_sk_held_victim``
     - Admitted miss into a set that holds a reported slot of an earlier
       window
     - 2,286
   * - ``c_sk_both_reported``
     - Admitted miss left untracked because both ways were held and
       reported
     - 2,017
   * - ``c_sk_refused``
     - Admitted miss refused because its candidate way was active
     - 24,983
   * - ``c_sk_refused_beside_open``
     - Admitted miss refused while the way beside its candidate was not
       established
     - 22,105
   * - ``c_sk_refused_spent``
     - Admitted miss refused by a candidate way that is not established, at
       an activity above 1, beside an established way, which takes the
       candidate to an activity of 0
     - 426
   * - ``c_sk_replaced_established``
     - Admitted miss that replaced an established candidate way with an
       activity of 0 beside another established way
     - 1,705
   * - ``c_sk_refused_step``
     - Admitted miss refused by an established candidate way
     - 1,871
   * - ``c_sk_refused_unestablished``
     - Admitted miss refused by a candidate way that is not established
     - 23,112
   * - ``c_sk_tie_older_way0``, ``c_sk_tie_older_way1``
     - Admitted miss into two ways at an activity of 0, neither established,
       whose candidate is way 0 or way 1 by the newest flag of way 0
     - 5,177, 3,269
   * - ``c_sk_take_beside_active``
     - Header that takes a way that is not held beside an active held way,
       which starts the new slot at an activity of 1
     - 13,992
   * - ``c_sk_take_capped``
     - Header that takes a way that is not held beside a held way at an
       activity above 1, which lowers that way to 1
     - 7,359
   * - ``c_sk_claim_refused``
     - Miss admitted only by the claim of its set and refused again beside a
       way that is not established
     - 5,095
   * - ``c_sk_claim_waits``
     - Miss admitted only by the claim of its set whose candidate way is active
       beside an established way, which writes nothing
     - 972
   * - ``c_sk_claim_replaced``
     - Miss admitted only by the claim of its set that replaced the candidate
     - 5,839
   * - ``c_sk_claim_taken``
     - Miss admitted only by the claim of its set that took a way that was not
       held
     - 324
   * - ``c_sk_claim_cleared_other``
     - Allocation by a source that does not match the valid claim of its set,
       which clears it
     - 4,953
   * - ``c_sk_uncounted_reported``
     - Header that is not counted blocked by a reported slot
     - 1,604
   * - ``c_sk_scan_retire_reported``
     - Reported slot retired by a scan op at age 128
     - 24
   * - ``c_bl_s4_from_s9``
     - Blacklist row at S4 merged with the write at S9
     - 2,636
   * - ``c_bl_s4_from_s10``
     - Blacklist row at S4 merged with the write at S10
     - 2,637
   * - ``c_bl_update_s5``, ``c_bl_update_s6``, ``c_bl_update_s7``
     - Carried blacklist row updated by a decision at S8 while at S5, S6
       or S7
     - 2,676, 2,737, 2,825
   * - ``c_bl_last_hop``
     - Blacklist row at S8 taken from the item one ahead
     - 2,996
   * - ``c_crossing_at_window_end``
     - Crossing by a header accepted in a window-end cycle
     - 8
   * - ``c_crossing_refused_full``
     - Crossing insert refused on a full set
     - 1,631
   * - ``c_refresh``
     - Insert refreshes an expired entry of its key
     - 676
   * - ``c_replace``
     - Insert replaces an expired entry of another key
     - 442
   * - ``c_retry_done``, ``c_retry_refused``
     - Retry from a reported slot stored or refused
     - 738, 4,010
   * - ``c_stale_refused``
     - Insert refused for an older blacklist salt generation
     - 186
   * - ``c_overdue_read``
     - Header reads an overdue set
     - 54,577
   * - ``c_overdue_cleared``
     - Scan op clears an overdue set
     - 94
   * - ``c_scan_sketch_only``
     - Scan op injected without its blacklist part
     - 1,692
   * - ``c_scan_four_releases``
     - Scan op releases four entries
     - 1,161
   * - ``c_event_loss``
     - Records dropped at a full event FIFO
     - 106
   * - ``c_verdict_fifo_busy``
     - Verdict FIFO not empty
     - 3,394
   * - ``c_hold_flag``
     - Input held closed after verdict backpressure
     - 3,528
   * - ``c_commit_waits``
     - Pending commit waits for items of the inactive bank
     - 84
   * - ``c_mode_commit_at_tick``
     - Commit that changes the key mode or counted field applied at a tick
     - 57
   * - ``c_wsalt_at_window_end``
     - Staged window salt applied at a window end
     - 16
   * - ``c_op_bl_insert``, ``c_op_bl_delete``, ``c_op_bl_read``
     - Blacklist software op at S8
     - 4,777, 21, 23
   * - ``c_op_sk_insert``, ``c_op_sk_delete``, ``c_op_sk_read``
     - Sketch software op at S8
     - 44, 13, 578
   * - ``c_time_step``
     - Time bus step detected
     - 14

Every cover point was hit.

Results
~~~~~~~

The figures below were measured by ``make coverage`` in the coverage stage
of ``make ci`` over every top-level scenario at both sizes and every unit
run.

.. list-table::
   :header-rows: 1

   * - File
     - Line points
     - Branch points
     - Excluded
   * - ``shm_age.sv``
     - 5 of 5
     - 6 of 6
     - 0
   * - ``shm_axil_slave.sv``
     - 5 of 5
     - 12 of 12
     - 0
   * - ``shm_bank_commit.sv``
     - 5 of 5
     - 6 of 6
     - 0
   * - ``shm_bl.sv``
     - 55 of 55
     - 56 of 58
     - 8
   * - ``shm_cfg.sv``
     - 25 of 25
     - 44 of 44
     - 0
   * - ``shm_cfg_bus.sv``
     - 68 of 68
     - 2 of 2
     - 0
   * - ``shm_evt.sv``
     - 11 of 11
     - 10 of 10
     - 0
   * - ``shm_fifo.sv``
     - 4 of 4
     - 14 of 14
     - 0
   * - ``shm_hash.sv``
     - 6 of 6
     - 2 of 2
     - 0
   * - ``shm_key.sv``
     - 4 of 4
     - 16 of 16
     - 0
   * - ``shm_ram_1r1w.sv``
     - 14 of 14
     - 26 of 26
     - 0
   * - ``shm_ram_1rw.sv``
     - 1 of 1
     - 2 of 2
     - 0
   * - ``shm_remainder.sv``
     - 2 of 2
     - 0 of 0
     - 3
   * - ``shm_rf_1r1w.sv``
     - 3 of 3
     - 6 of 6
     - 0
   * - ``shm_scan_sched.sv``
     - 8 of 8
     - 8 of 8
     - 0
   * - ``shm_sketch.sv``
     - 54 of 56
     - 68 of 70
     - 10
   * - ``shm_sweep.sv``
     - 3 of 3
     - 16 of 16
     - 0
   * - ``shm_time_base.sv``
     - 5 of 5
     - 6 of 6
     - 0
   * - ``shm_top.sv``
     - 37 of 37
     - 30 of 30
     - 0
   * - ``shm_verdict_out.sv``
     - 1 of 1
     - 4 of 4
     - 0
   * - Total
     - 316 of 318 (99.4%)
     - 334 of 338 (98.8%)
     - 30

Two line points and two branch points of ``shm_sketch.sv`` are missed. They
are the loop of the function that checks at elaboration that a third of the
threshold is exact, which no simulation runs, and no exclusion has been
written for them. Two branch points of ``shm_bl.sv`` read as missed as well:
the two arms of ``forwarded_listed`` that take the listed flag from the S9
and S10 write registers. The S4 lookup does take those rows, as
``c_bl_s4_from_s9`` and ``c_bl_s4_from_s10`` show, and the scenarios and the
``forward`` and ``blkey`` proofs check the flag, so the count of these two
points was not explained. The figures and the cover point counts above come
from the coverage stage of one ``.ci/run`` at commit f91e557.
