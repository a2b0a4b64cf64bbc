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
   * - ``remainder_matrix`` in ``shm_hash`` and ``shm_key``
     - A constant function that only initializes localparams, so it runs
       during elaboration and never in simulation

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
     - 3,522
   * - ``c_sk_forward_hop3``
     - Sketch row at S7 taken from the item three ahead, none younger
     - 2,405
   * - ``c_sk_forward_hop4``
     - Sketch row at S7 taken from the item four ahead, none younger
     - 269
   * - ``c_sk_forward_last_hop``
     - Sketch row at S8 taken from the item one ahead
     - 3,904
   * - ``c_bl_s4_from_s9``
     - Blacklist row at S4 merged with the write at S9
     - 28
   * - ``c_bl_s4_from_s10``
     - Blacklist row at S4 merged with the write at S10
     - 22
   * - ``c_bl_update_s5``, ``c_bl_update_s6``, ``c_bl_update_s7``
     - Carried blacklist row updated by a decision at S8 while at S5, S6
       or S7
     - 19, 26, 24
   * - ``c_bl_last_hop``
     - Blacklist row at S8 taken from the item one ahead
     - 26
   * - ``c_crossing_at_window_end``
     - Crossing by a header accepted in a window-end cycle
     - 2
   * - ``c_crossing_refused_full``
     - Crossing insert refused on a full set
     - 588
   * - ``c_refresh``
     - Insert refreshes an expired entry of its key
     - 1
   * - ``c_replace``
     - Insert replaces an expired entry of another key
     - 2
   * - ``c_retry_done``, ``c_retry_refused``
     - Retry from a reported slot stored or refused
     - 4, 26
   * - ``c_stale_refused``
     - Insert refused for an older blacklist salt generation
     - 4
   * - ``c_overdue_read``
     - Header reads an overdue set
     - 3,354
   * - ``c_overdue_cleared``
     - Scan op clears an overdue set
     - 5
   * - ``c_scan_sketch_only``
     - Scan op injected without its blacklist part
     - 1,282
   * - ``c_scan_four_releases``
     - Scan op releases four entries
     - 1,152
   * - ``c_event_loss``
     - Records dropped at a full event FIFO
     - 541
   * - ``c_verdict_fifo_busy``
     - Verdict FIFO not empty
     - 1,556
   * - ``c_hold_flag``
     - Input held closed after verdict backpressure
     - 1,618
   * - ``c_commit_waits``
     - Pending commit waits for items of the inactive bank
     - 84
   * - ``c_mode_commit_at_tick``
     - Commit that changes the key mode or counted field applied at a tick
     - 44
   * - ``c_wsalt_at_window_end``
     - Staged window salt applied at a window end
     - 5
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

The figures below were measured by ``make coverage`` on 35 top-level
scenarios. The three ``random_formal`` scenarios failed and left no data, and
none of the five unit runs built, so none of these runs is in the figures and
the target reported a failure for each of them.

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
     - 50 of 51
     - 44 of 44
     - 5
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
     - none
     - 3
   * - ``shm_key.sv``
     - 6 of 6
     - 10 of 10
     - 3
   * - ``shm_ram_1r1w.sv``
     - 9 of 9
     - 16 of 16
     - 0
   * - ``shm_ram_1rw.sv``
     - 1 of 1
     - 2 of 2
     - 0
   * - ``shm_rf_1r1w.sv``
     - 1 of 1
     - 2 of 2
     - 0
   * - ``shm_sketch.sv``
     - 35 of 35
     - 42 of 42
     - 1
   * - ``shm_top.sv``
     - 38 of 38
     - 34 of 34
     - 9
   * - Total
     - 280 of 281 (99.6%)
     - 268 of 268 (100%)
     - 21

The one line point missed is the stale result of a software blacklist
insert in ``shm_bl``. It needs a blacklist salt write accepted while a
software insert is between S0 and S8. Because the salt can only change while
the blacklist is empty, a scenario would write ``OP_CMD`` with a blacklist
insert into an empty table and the salt a few cycles later, before the op
reaches S8.
