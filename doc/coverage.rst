Coverage
--------

Code coverage is collected by Verilator on coverage builds of the top-level
testbench at the full and the formal size. Both builds use the sources of the
plain testbench build plus ``dv/cov/shm_cover.sv`` and add
``--coverage-line --coverage-user``. Every top-level scenario of
``dv/tests/cases`` runs on them through ``dv/run_tests.py``, and every unit
run of ``dv/unit/unit.mk`` is rebuilt with the same options and run once.
Each run writes its own ``coverage.dat``. ``dv/cov/report.py`` merges them with
``verilator_coverage --write``, writes annotated sources with
``verilator_coverage --annotate``, computes the figures and checks the
targets. ``make coverage`` does all of this in ``build/cov`` and takes about
three minutes, half of it for the builds. Toggle coverage is not collected.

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
point that happened to be missed.

.. list-table::
   :header-rows: 1

   * - Region
     - Reason
   * - Every ```ifndef SYNTHESIS`` block in ``rtl/*.sv``
     - Concurrent assertions and their bookkeeping, which synthesis never
       sees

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
     - 44,437
   * - ``c_sk_forward_hop3``
     - Sketch row at S7 taken from the item three ahead, none younger
     - 29,363
   * - ``c_sk_forward_hop4``
     - Sketch row at S7 taken from the item four ahead, none younger
     - 20,468
   * - ``c_sk_forward_hop5``
     - Sketch row at S7 taken from the item five ahead, none younger
     - 16,142
   * - ``c_sk_forward_last_hop``
     - Sketch row at S8 taken from the item one ahead
     - 44,921
   * - ``c_bl_s4_from_s9``
     - Blacklist row at S4 merged with the write at S9
     - 1,995
   * - ``c_bl_s4_from_s10``
     - Blacklist row at S4 merged with the write at S10
     - 1,969
   * - ``c_bl_update_s5``, ``c_bl_update_s6``, ``c_bl_update_s7``
     - Carried blacklist row updated by a decision at S8 while at S5, S6
       or S7
     - 19, 26, 24
   * - ``c_bl_last_hop``
     - Blacklist row at S8 taken from the item one ahead
     - 2,349
   * - ``c_crossing_at_window_end``
     - Crossing by a header accepted in a window-end cycle
     - 9
   * - ``c_crossing_refused_full``
     - Crossing insert refused on a full set
     - 2,277
   * - ``c_refresh``
     - Insert refreshes an expired entry of its key
     - 322
   * - ``c_replace``
     - Insert replaces an expired entry of another key
     - 262
   * - ``c_retry_done``, ``c_retry_refused``
     - Retry from a reported slot stored or refused
     - 4, 26
   * - ``c_stale_refused``
     - Insert refused for an older blacklist salt generation
     - 184
   * - ``c_overdue_read``
     - Header reads an overdue set
     - 57,287
   * - ``c_overdue_cleared``
     - Scan op clears an overdue set
     - 97
   * - ``c_scan_sketch_only``
     - Scan op injected without its blacklist part
     - 1,282
   * - ``c_scan_four_releases``
     - Scan op releases four entries
     - 1,154
   * - ``c_event_loss``
     - Records dropped at a full event FIFO
     - 541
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
     - 55
   * - ``c_wsalt_at_window_end``
     - Staged window salt applied at a window end
     - 8
   * - ``c_op_bl_insert``, ``c_op_bl_delete``, ``c_op_bl_read``
     - Blacklist software op at S8
     - 4,635, 7, 12
   * - ``c_op_sk_insert``, ``c_op_sk_delete``, ``c_op_sk_read``
     - Sketch software op at S8
     - 10, 7, 13
   * - ``c_time_step``
     - Time bus step detected
     - 4

Every cover point was hit.

Results
~~~~~~~

The figures below were measured by ``make coverage`` over every top-level
scenario at both sizes and every unit run.

.. list-table::
   :header-rows: 1

   * - File
     - Line points
     - Branch points
     - Excluded
   * - ``shm_age.sv``
     - 18 of 18
     - 30 of 30
     - 0
   * - ``shm_bl.sv``
     - 54 of 54
     - 54 of 54
     - 8
   * - ``shm_cfg.sv``
     - 107 of 107
     - 68 of 68
     - 0
   * - ``shm_evt.sv``
     - 5 of 5
     - 6 of 6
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
   * - ``shm_rf_1r1w.sv``
     - 3 of 3
     - 6 of 6
     - 0
   * - ``shm_sketch.sv``
     - 40 of 40
     - 44 of 44
     - 0
   * - ``shm_top.sv``
     - 38 of 38
     - 34 of 34
     - 9
   * - Total
     - 294 of 294 (100.0%)
     - 302 of 302 (100.0%)
     - 17

No line or branch point is missed.
