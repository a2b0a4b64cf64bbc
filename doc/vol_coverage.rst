Volumetric meter coverage
=========================

Code coverage of the meter is collected by Verilator on coverage builds of
the testbench (``tb_top`` built with the meter's file list) at the full and
the formal size. Both builds use the sources of the plain testbench build, add
``--coverage-line --coverage-user`` and bind the cover points of
``dv/vol/cov/shm_vol_cover.sv`` into the meter. They are split by module
like the scan detector's coverage builds, for the same reason. Every scenario of
``dv/tests/cases/vol`` runs on them through ``dv/vol/run_tests.py``, with
assertions on and the random initial state of the plain runs. The unit
testbenches of ``shm_vol_cms`` and ``shm_vol_pol`` are rebuilt with the same
options at both sizes and run once each, without the cover points, which
bind into the top level only. Each run writes its own ``coverage.dat``.

``make vol-coverage`` does all of this in ``build/vol_cov`` and then calls
``dv/cov/report.py``, the report of the scan detector's coverage, with the
meter's file list, its cover point file and its exclusions. The report
merges the data with ``verilator_coverage --write``, writes annotated
sources with ``verilator_coverage --annotate`` and computes the figures.
Line and branch points are counted as in the Coverage document, so points of
one source location in several instances are merged, and continuous
assignments carry no points.

``make ci`` runs ``make vol-coverage`` in its coverage stage. Because it runs
every scenario and unit run of ``make vol-test`` with assertions on,
``make vol-test`` is not part of CI.

Counted files
-------------

Only the files of ``rtl/shm_vol.f`` are counted. They include the shared
modules that the meter instantiates (``shm_remainder``, ``shm_fifo``,
``shm_ram_1rw``, ``shm_rf_1r1w``, ``shm_ram_1r1w``, ``shm_axil_slave``,
``shm_bank_commit``, ``shm_time_base`` and ``shm_evt``), so these are counted
for the meter, with figures from the meter's own runs alone. The scan
detector's data is never merged in. The macro models in ``rtl/models`` are not
counted, and the two packages (``shm_vol_pkg`` and ``shm_vol_hash_pkg``) carry
no points.

``make vol-coverage`` fails when total line or branch coverage is under 90%,
when a cover point is not hit, when a scenario or unit run failed or left no
coverage data, when a line of the merged data cannot be parsed, or when an
exclusion matches no point. A scenario listed in
``dv/vol/known_failures.txt`` is handled as in ``make vol-test``, but a run
that left no coverage data fails the report even when it is listed.

Exclusions
----------

Each entry names a region of source, never a single point that happened to
be missed. Both rules are in the scan detector's list
(``dv/cov/exclusions.txt``), which the meter's coverage reads before its own
(``dv/vol/cov/exclusions.txt``, which holds no rule), so the shared modules
are excluded alike in both blocks.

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
------------

The cover points are ``cover property`` statements in small modules that are
bound into ``shm_vol_top``, ``shm_vol_cfg``, ``shm_vol_cms`` and
``shm_vol_pol`` and read their internal signals (the policer's decision
signals through ``u_decide``). A hit is a cycle in which the condition holds,
summed over every run.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
     - Hits
   * - ``c_cms_row0_ahead1`` to ``c_cms_row3_ahead1``
     - Sketch counter of row 0 to 3 taken at S8 from the write of the item
       one ahead
     - 6,551, 6,510, 6,609, 6,458
   * - ``c_cms_row0_ahead2`` to ``c_cms_row3_ahead2``
     - Counter taken at S7 from the item two ahead
     - 6,458, 6,335, 6,480, 6,303
   * - ``c_cms_row0_ahead3`` to ``c_cms_row3_ahead3``
     - Counter taken at S7 from the item three ahead, no younger write to the
       same index
     - 4,764, 4,680, 4,680, 4,621
   * - ``c_cms_row0_ahead4`` to ``c_cms_row3_ahead4``
     - Counter taken at S7 from the item four ahead, no younger write to the
       same index
     - 3,805, 3,872, 3,857, 3,814
   * - ``c_cms_row0_ahead5`` to ``c_cms_row3_ahead5``
     - Counter taken at S7 from the item five ahead, no younger write to the
       same index
     - 3,142, 3,139, 3,201, 3,209
   * - ``c_pol_ahead6``, ``c_pol_ahead5``
     - Policer row at S4 merged with the write at S10 or S9
     - 30,322, 29,476
   * - ``c_pol_ahead4``, ``c_pol_ahead3``, ``c_pol_ahead2``
     - Carried policer row updated by the write at S9 while at S5, S6 or S7
     - 30,348, 29,490, 30,438
   * - ``c_pol_ahead1``
     - Policer row at S8 taken from the decision of the item one ahead
     - 29,717
   * - ``c_pol_insert_reuse``
     - Insert reuses the expired, unreleased way of its own key
     - 1,729
   * - ``c_pol_insert_free``
     - Insert takes a free way
     - 4,136
   * - ``c_pol_insert_replace``
     - Insert replaces an expired auto entry of another key
     - 660
   * - ``c_pol_refused_record``
     - Header insert refused on a full set, with an overflow record
     - 554
   * - ``c_pol_refused_quiet``
     - Header insert refused on a full set whose overflow stamp is already
       the item's epoch, so no record
     - 8,726
   * - ``c_pol_refused_stale``
     - Insert by an item of an older policer salt generation
     - 2
   * - ``c_pol_conform_behind``
     - Conforming header with TAT behind now
     - 56,329
   * - ``c_pol_conform_ahead``
     - Conforming header with TAT at or ahead of now
     - 28,532
   * - ``c_pol_exceed_refresh``
     - Exceeding header that refreshes the hold of its entry
     - 821
   * - ``c_pol_exceed_held``
     - Exceeding header without a refresh
     - 110,856
   * - ``c_pol_sw_update``
     - Software insert of a live key, updated in place
     - 36
   * - ``c_pol_sw_delete``, ``c_pol_sw_read``
     - Software delete or read that finds its key
     - 64, 71
   * - ``c_cms_sw_read``
     - Sketch read by software
     - 94
   * - ``c_pol_scan_release1`` to ``c_pol_scan_release4``
     - Scan op that releases one, two, three or four entries
     - 485, 176
   * - ``c_cms_overdue_read``
     - Counted header that reads an overdue index in some row
     - 17,656
   * - ``c_cms_overdue_retire``
     - Scan op that retires a counter at an overdue index
     - 2,059
   * - ``c_cms_saturate``
     - Counted header whose add saturates in some row
     - 2,541
   * - ``c_event_loss``
     - Records dropped at a full event FIFO
     - 305
   * - ``c_commit_mode_flip``
     - Commit that changes the key mode or metric, applied at a tick
     - 45
   * - ``c_wsalt_staged``
     - Staged window salt waiting for the window end
     - 11,201
   * - ``c_wsalt_applied``
     - Staged window salt applied at a window end
     - 17
   * - ``c_verdict_stall``
     - Verdict offered while ``m_axis_verdict`` ready is low
     - 2,360
   * - ``c_input_held``
     - Descriptor offered while the input is held closed after a stall
     - 4,101

Every cover point was hit.

Results
-------

The figures below were measured by ``make vol-coverage`` over the 47
scenarios of ``dv/tests/cases/vol`` (42 at the full size and 5 at the formal
size) and the four unit runs, all of which passed.

.. list-table::
   :header-rows: 1

   * - File
     - Line points
     - Branch points
     - Excluded
   * - ``shm_axil_slave.sv``
     - 5 of 5
     - 12 of 12
     - 0
   * - ``shm_bank_commit.sv``
     - 5 of 5
     - 6 of 6
     - 0
   * - ``shm_evt.sv``
     - 11 of 11
     - 10 of 10
     - 0
   * - ``shm_fifo.sv``
     - 4 of 4
     - 14 of 14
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
     - 1 of 1
     - 2 of 2
     - 0
   * - ``shm_scan_sched.sv``
     - 8 of 8
     - 8 of 8
     - 0
   * - ``shm_sweep.sv``
     - 3 of 3
     - 16 of 16
     - 0
   * - ``shm_time_base.sv``
     - 5 of 5
     - 6 of 6
     - 0
   * - ``shm_verdict_out.sv``
     - 1 of 1
     - 4 of 4
     - 0
   * - ``shm_vol_age.sv``
     - 7 of 7
     - 12 of 12
     - 0
   * - ``shm_vol_cfg.sv``
     - 18 of 18
     - 62 of 62
     - 0
   * - ``shm_vol_cfg_regs.sv``
     - 79 of 79
     - 8 of 8
     - 0
   * - ``shm_vol_cms.sv``
     - 27 of 27
     - 36 of 36
     - 16
   * - ``shm_vol_cost.sv``
     - 2 of 2
     - 4 of 4
     - 9
   * - ``shm_vol_hash.sv``
     - 5 of 5
     - 2 of 2
     - 2
   * - ``shm_vol_key.sv``
     - 1 of 1
     - 8 of 8
     - 0
   * - ``shm_vol_pol.sv``
     - 16 of 16
     - 26 of 28
     - 14
   * - ``shm_vol_pol_decide.sv``
     - 49 of 49
     - 52 of 52
     - 0
   * - ``shm_vol_top.sv``
     - 35 of 35
     - 24 of 24
     - 0
   * - Total
     - 299 of 299 (100.0%)
     - 340 of 342 (99.4%)
     - 53

Two branch points of ``shm_vol_pol.sv`` read as missed: the two arms of
``forwarded_listed`` that take the listed flag from the S9 and S10 write
registers. The S4 lookup does take those rows, as the cover points of the
S4 forwarding show, and the scenarios and the ``vol_pol`` proof check the
flag, so the count of these two points was not explained. The file rows, the
totals and the cover point counts come from the coverage stage of one
``.ci/run`` at commit f91e557.

Not run
-------

Toggle and expression coverage are not collected. The layout size is not
built for coverage, and the cover points are not bound into the unit
testbenches. The detection accuracy script (``make vol-accuracy``) runs the
model alone, so it adds no coverage. Points in the meter's packages, in the
testbenches and in the macro models are not counted.
