SYN-cookie proxy coverage
=========================

Code coverage of the proxy is collected by Verilator on coverage builds of
the testbench (``tb_top`` built with the proxy's file list) at the full and
the formal size. Both builds use the sources of the plain testbench build, add
``--coverage-line --coverage-user`` and bind the cover points of
``dv/syn/cov/shm_syn_cover.sv`` into the proxy. Every scenario of
``dv/tests/cases/syn`` runs on them through ``dv/syn/run_tests.py``, with
assertions on and the random initial state of the plain runs. The unit
testbenches of ``shm_syn_sip`` (full size) and ``shm_syn_flow`` (full and
formal size) are rebuilt with the same options and run once each, without
the cover points, which bind into the top level only. Each run writes its own
``coverage.dat``.

``make syn-coverage`` does all of this in ``build/syn_cov`` and then calls
``dv/cov/report.py`` with the proxy's file list, its cover point file, its
exclusions and a target of 100%. Line and branch points are counted as in the
Coverage document, so points of one source location in several instances are
merged, and continuous assignments carry no points. The generated scenarios
stay in ``build/syn_cov/tests``, in the layout of the other blocks' coverage
stages.

``make ci`` runs ``make syn-coverage`` in its coverage stage. Because it runs
every scenario and unit run of ``make syn-test`` with assertions on,
``make syn-test`` is not part of CI.

Counted files
-------------

Only the files of ``rtl/shm_syn.f`` are counted. They include the shared
modules that the proxy instantiates (``shm_fifo``, ``shm_ram_1rw``,
``shm_rf_1r1w``, ``shm_ram_1r1w``, ``shm_axil_slave``, ``shm_time_base``,
``shm_scan_sched``, ``shm_sweep``, ``shm_verdict_out``,
``shm_verdict_check``, ``shm_evt`` and ``shm_bank_commit``), with figures
from the proxy's own runs alone. The other blocks' data is never merged in.
The macro models in ``rtl/models`` are not counted, and ``shm_syn_pkg``
carries no points.

``make syn-coverage`` fails when total line or branch coverage is under 100%,
when a cover point is not hit, when a scenario or unit run failed or left no
coverage data, when a line of the merged data cannot be parsed, or when an
exclusion matches no point. A scenario listed in ``dv/syn/known_failures.txt``
is handled as in ``make syn-test``, but a run that left no coverage data
fails the report even when it is listed. The list is empty.

Exclusions
----------

Each entry of ``dv/syn/cov/exclusions.txt`` names a region of source: an
```ifndef`` block, a function, or a statement that starts on a line holding
a given text, through the end of its ``begin`` block. The proxy keeps its own
list and does not read the scan detector's, whose rule for
``shm_remainder`` would match no point here and fail the report. The
``SYNTHESIS`` rule is therefore repeated. The statement entries cover code of
shared modules that the proxy's constant inputs make dead, and they apply to
the proxy's figures only.

.. list-table::
   :header-rows: 1

   * - Region
     - Reason
   * - Every ```ifndef SYNTHESIS`` block in ``rtl/*.sv``
     - Concurrent assertions and their bookkeeping, which synthesis never
       sees
   * - Function ``hash_set`` in ``shm_syn_flow.sv``
     - Its branch on ``SET_BITS`` is a constant of the size profile, so one
       arm is dead in each build
   * - Function ``scan_cause`` in ``shm_syn_flow_commit.sv``
     - Verilator counts a line that ends in a ``return`` after the return,
       so the arms read zero although scan releases of every cause pass
       through them. The release cover points below show each cause.
   * - ``if (i_scan_long)`` in ``shm_sweep.sv``
     - The proxy ties ``i_scan_long`` low, because its scanner has one
       pointer and no table pointer
   * - Both ``if (i_window_end ...)`` statements in ``shm_sweep.sv``
     - The proxy ties ``i_window_end`` low, because it has no windows, so
       the pass ages never count
   * - ``if (window_end)`` in ``shm_time_base.sv``
     - The proxy sets a window of 1 ms, so every tick ends a window and the
       arm of a plain tick is dead

The ``scan_cause`` entry was checked on the annotated source of the run
below, in which the function's block was counted 2,002,592 times at the top
level and its ``else`` arm 1,868,476 times, so its ``if`` arm ran in the
other 134,116 calls, while that arm and every ``case`` arm read zero.

Cover points
------------

The cover points are ``cover property`` statements in small modules bound
into ``shm_syn_flow``, ``shm_syn_top``, ``shm_syn_age``, ``shm_syn_cfg_ctrl``
and ``shm_syn_cfg_regs``. The commit stage (``shm_syn_flow_commit`` and
``shm_syn_decide``) has no clock of its own, so its points are bound into
``shm_syn_flow`` and read the commit stage through ``u_commit`` and
``u_commit.u_decide``. The forwarding points are bound into
``shm_syn_flow`` too and read the stage registers of its four
``shm_syn_flow_table`` instances. A hit is a cycle in which the condition holds, summed
over every run. The state table points count headers that reach the table,
so spoofed and unprotected headers are left out of them but counted by the
action and reason points. The hits of a state table row are given in the
column order no live entry, OPENING, OPEN, PASSTHRU, CLOSING after both FINs
and CLOSING reached by an RST, and a list of hits follows the order of its
points. There are 123 cover points.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Cover point
     - Case
     - Hits
   * - ``c_cell_in_syn_none`` to ``c_cell_in_syn_closing_rst``
     - Row inbound SYN
     - 156160, 658, 543, 52, 586, 144
   * - ``c_cell_in_ack_none`` to ``c_cell_in_ack_closing_rst``
     - Row inbound ACK-bearing
     - 39978, 5510, 15762, 15709, 2689, 552
   * - ``c_cell_in_rst_none`` to ``c_cell_in_rst_closing_rst``
     - Row inbound RST
     - 1049, 688, 580, 44, 627, 125
   * - ``c_cell_in_other_none`` to ``c_cell_in_other_closing_rst``
     - Row inbound, other flags
     - 1096, 645, 525, 59, 583, 129
   * - ``c_cell_out_synack_none`` to ``c_cell_out_synack_closing_rst``
     - Row outbound SYN-ACK
     - 1010, 1786, 1756, 66, 617, 131
   * - ``c_cell_out_rst_none`` to ``c_cell_out_rst_closing_rst``
     - Row outbound RST
     - 924, 703, 545, 63, 586, 138
   * - ``c_cell_out_other_none`` to ``c_cell_out_other_closing_rst``
     - Row outbound, other flags
     - 3421, 2081, 13915, 16178, 3002, 385
   * - ``c_act_pass`` to ``c_act_reset``
     - Verdict action PASS, DROP, SYNACK, OPEN, ESTABLISH, FORWARD and RESET
     - 44394, 40131, 156898, 9386, 3664, 36999, 703
   * - ``c_rsn_unprotected`` to ``c_rsn_syn_closing``
     - Each of the 23 verdict reasons, in the order of their codes
     - 368, 7, 7423, 155938, 6241, 17, 31979, 223, 856, 879, 5705, 2531, 657,
       688, 1786, 1878, 703, 81, 2, 72274, 1022, 614, 303
   * - ``c_insert_free_sub0`` to ``c_insert_free_sub3``
     - Insert into a free way of sub-table 0 to 3
     - 3551, 1177, 901, 553
   * - ``c_insert_replace_sub0`` to ``c_insert_replace_sub3``
     - Insert that replaces an expired entry of another flow in sub-table 0
       to 3, because its set has the most available ways and no free one
     - 34, 21, 6, 1
   * - ``c_insert_own_expired_sub0`` to ``c_insert_own_expired_sub3``
     - Insert that reuses the expired, unreleased way of its own flow in
       sub-table 0 to 3
     - 33, 33, 28, 30
   * - ``c_reuse_closing``
     - Valid cookie that reuses the way of a CLOSING entry
     - 627
   * - ``c_refused_record``, ``c_refused_quiet``
     - Cookie insert refused on full candidate sets, with an overflow record,
       or without one because a record was written in the same millisecond
     - 31, 29
   * - ``c_refused_learned``, ``c_refused_software``
     - Learning insert or software insert refused on full candidate sets
     - 4, 5
   * - ``c_sw_insert_new``, ``c_sw_insert_update``
     - Software insert of a new flow, or of a stored flow rewritten in place
     - 48, 70
   * - ``c_sw_delete_found`` to ``c_sw_read_missing``
     - Software delete or read that finds its flow, or not
     - 68, 37, 43, 23
   * - ``c_fwd_ahead1``, ``c_fwd_ahead1_hit``
     - Rows at the commit stage taken from the write of the item one ahead,
       and a hit on the way that it wrote
     - 9,258, 3,410
   * - ``c_fwd_ahead2`` to ``c_fwd_ahead4``
     - Row taken from the write of the item two ahead (at S19) or three or
       four ahead (at S18, four only without a younger write)
     - 7908, 7829, 7016
   * - ``c_release_idle`` to ``c_release_clear``
     - Release record of each cause: idle expiry, handshake expiry, closed,
       client reset, server reset, reuse, replacement, software delete and
       clear
     - 6, 46, 94, 688, 703, 738, 62, 68, 201
   * - ``c_event_loss``
     - Records dropped at a full event FIFO
     - 141
   * - ``c_verdict_stall``, ``c_input_held``
     - Verdict offered while ready is low, and a descriptor offered while the
       input is held closed after a stall
     - 106, 200
   * - ``c_slot_advance``, ``c_slot_length_change``
     - Slot advance, and one that takes a new slot length
     - 54, 7
   * - ``c_grace_start``, ``c_grace_end``
     - Grace period started by a commit, and its last millisecond
     - 106, 10
   * - ``c_time_step``
     - Step of the time bus
     - 5
   * - ``c_clear_pass_start``, ``c_scan_wait``
     - Clear pass starting at a pass boundary, and a scan op waiting for a
       free cycle or event room
     - 8, 341,550
   * - ``c_commit_waits``, ``c_commit_refused``
     - Commit waiting for the other bank to drain, and a commit written while
       one waits, which is refused
     - 143, 3
   * - ``c_key_accepted``, ``c_key_refused``
     - Key commit accepted, and one refused
     - 82, 8

Every cover point was hit. The refused software insert is reached only by
``sw_insert_full`` and the replacement in sub-table 3 only by
``replace_last_subtable``, both at the formal size.

Results
-------

The figures below were measured by the coverage stage of one ``.ci/run`` at
commit f91e557 (``make syn-coverage``) over the 79 scenarios of
``dv/tests/cases/syn`` (62 at the full size and 17 at the formal size) and
the three unit runs, all of which passed (82 passed, 0 failed).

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
     - 9 of 9
     - 10 of 10
     - 0
   * - ``shm_fifo.sv``
     - 4 of 4
     - 14 of 14
     - 0
   * - ``shm_ram_1r1w.sv``
     - 4 of 4
     - 10 of 10
     - 0
   * - ``shm_ram_1rw.sv``
     - 1 of 1
     - 2 of 2
     - 0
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
     - 8 of 8
     - 8
   * - ``shm_syn_age.sv``
     - 10 of 10
     - 18 of 18
     - 0
   * - ``shm_syn_cfg_count.sv``
     - 12 of 12
     - 12 of 12
     - 0
   * - ``shm_syn_cfg_ctrl.sv``
     - 15 of 15
     - 16 of 16
     - 0
   * - ``shm_syn_cfg_regs.sv``
     - 102 of 102
     - 12 of 12
     - 0
   * - ``shm_syn_class.sv``
     - 34 of 34
     - 40 of 40
     - 4
   * - ``shm_syn_decide.sv``
     - 40 of 40
     - 50 of 50
     - 0
   * - ``shm_syn_flow.sv``
     - 3 of 3
     - 0 of 0
     - 3
   * - ``shm_syn_flow_commit.sv``
     - 39 of 39
     - 48 of 48
     - 6
   * - ``shm_syn_flow_pipe.sv``
     - 7 of 7
     - 40 of 40
     - 0
   * - ``shm_syn_flow_table.sv``
     - 12 of 12
     - 26 of 26
     - 15
   * - ``shm_syn_sip.sv``
     - 0 of 0
     - 0 of 0
     - 4
   * - ``shm_syn_sip_rounds.sv``
     - 7 of 7
     - 14 of 14
     - 0
   * - ``shm_syn_top.sv``
     - 21 of 21
     - 34 of 34
     - 0
   * - ``shm_time_base.sv``
     - 4 of 4
     - 4 of 4
     - 3
   * - ``shm_verdict_check.sv``
     - 0 of 0
     - 0 of 0
     - 9
   * - ``shm_verdict_out.sv``
     - 1 of 1
     - 4 of 4
     - 0
   * - Total
     - 347 of 347 (100.0%)
     - 390 of 390 (100.0%)
     - 52

No line or branch point is missed. A first run of the other scenarios,
without the flood trace and the unit runs, left four line points: the refusal of an
unaligned address and of the unused word of a service block in the register
decode, the read of ``OP_SERVER``, and the full result of a software insert.
``regmap_holes`` and ``sw_insert_full`` reach them, and
``replace_last_subtable`` reaches the replacement in sub-table 3. No
closure scenario failed, so no bug was found and no RTL or model change was
needed.

The stage took 1,098 s of wall time and 1,311 s of processor time in that
run, on an 8-core machine shared with the synthesis runs.

Not run
-------

Toggle and expression coverage are not collected. The layout size is not
built for coverage, and the cover points are not bound into the unit
testbenches. The target traces of ``make syn-targets`` are not run on the
coverage builds, so they add no coverage. Points in ``shm_syn_pkg``, in the
testbenches and in the macro models are not counted.
