Test Plan
=========

The block is verified by simulation of the unit and top-level testbenches in the CI list, each
with its own scoreboard or reference model, and by coverage of that list. This plan ties every
feature and rule of the interface specification to the cover points that show it happened in
simulation and to the tests that reach them. For the tests added with mass cancel and the state
core, and for the directed top-level tests, it also states what each test checks.

Coverage
--------

Every testbench is built once with Verilator line, branch and user coverage. The same build serves
``make test`` and ``make coverage``, and every test writes its own coverage data. ``make coverage``
runs the list, merges the data of every passing test with ``verilator_coverage`` and reports line
and branch coverage per RTL unit and for the whole block. Only the RTL units count. The checkers,
the testbenches and the macro models are instrumented for user cover points only.

Points that are left out of the figures are listed in ``dv/cover/exclusions.txt``, each with its
reason. An entry names its file, the kind of point and the text of its line, or a label comment on
the line where that text is not unique in the file, so that it follows the line when the file is
edited. The report fails when an entry matches no line of its file or more than one, or when the
line has no point of that kind. ``scripts/coverage.py --also`` merges the results of further build
folders of the same RTL into the report, where a test run in a later folder replaces its run in an
earlier one.

.. list-table:: Coverage criteria of ``make coverage``
   :header-rows: 1

   * - Measure
     - Passes when
   * - Line coverage of the block
     - 90% or more of the line points
   * - Branch coverage of the block
     - 90% or more of the branch points
   * - Cover points of this plan
     - every cover point of the coverage data named in this plan and hit at least once, every bin
       of a covergroup point included
   * - Coverage data
     - every passing test of the list wrote data after the last build of its testbench

A unit under 90% is named in the report but does not fail the run. A test that fails is not
counted. A line point is a block of statements (every case item is one), and a branch point is one
arm of an ``if`` or of a conditional operator.

Cover points
------------

The cover points are ``cover property`` statements and covergroups in modules that are bound into
the top level and into a few units, listed in ``dv/cover/files.f`` and built into the top-level
testbenches only. A cover property is named by its module and label, and a covergroup point by its
group and coverpoint. Verilator counts each cover property and each covergroup bin. It ignores
``binsof`` and returns 0 from ``get_coverage()``, so the bins are read from the coverage data and
every cross holds only combinations that the specification allows.

The cover modules of the sequencer, the egress, the walker and control read internal signals of
those units, so a change of those names must be carried into the bind.

Rules and cover points
----------------------

.. list-table:: Rules, cover points and tests
   :header-rows: 1
   :widths: 18 34 26 22

   * - Section
     - Rule
     - Cover points
     - Tests that reach them
   * - Order ingress, Flow control
     - ``s_order_tready`` falls only at a message boundary, and a held message waits there
     - ``ptg_ingress_cover.order_held``
     - ``gate_book_exhaust``, ``gate_book_full``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_egress``, ``gate_cancel_kill_stream`` and 51 more
   * - Order ingress, Flow control
     - Beats waiting in the egress FIFO hold the next message back
     - ``ptg_ingress_cover.held_for_egress``
     - ``gate_cancel_commit``, ``gate_cancel_latency_recovery``, ``gate_cancel_long_image``, ``gate_cancel_random_1``, ``gate_cancel_random_2``, ``gate_cancel_rate`` and 27 more
   * - Order ingress, Flow control
     - The notice and audit FIFOs must have room for every message in the pipeline plus one
     - ``ptg_ingress_cover.held_for_notice``, ``ptg_ingress_cover.held_for_audit``
     - ``gate_cancel_commit``, ``gate_cancel_long_image``, ``gate_cancel_random_1``, ``gate_cancel_rate``, ``gate_notice_hold``, ``gate_random_2`` and 1 more
   * - Order ingress, Flow control
     - A message shorter than 48 bytes is followed by a low ``s_order_tready`` until c6
     - ``ptg_ingress_cover.short_message_spacing``
     - ``gate_features_off``, ``gate_framing``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3``, ``gate_reset`` and 12 more
   * - Order ingress
     - A message of 192 bytes (24 beats) is accepted
     - ``ptg_ingress_cover.longest_message``
     - ``gate_egress_stall``, ``gate_features_off``, ``gate_framing``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3`` and 15 more
   * - Order ingress, Framing faults
     - A gap, a change of ``tuser``, a 24th beat without ``tlast``, a partial ``tkeep`` before the last beat and a bad last ``tkeep`` are framing faults
     - ``ptg_ingress_cover.fault_gap``, ``ptg_ingress_cover.fault_session_change``, ``ptg_ingress_cover.fault_too_long``, ``ptg_ingress_cover.fault_partial_keep``, ``ptg_ingress_cover.fault_last_keep``
     - ``gate_features_off``, ``gate_framing``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3``, ``gate_reset`` and 17 more
   * - Order ingress, Timing
     - After an egress stall the released beats leave from the egress FIFO and the latency returns to 32 cycles
     - ``ptg_egress_cover.egress_stall``, ``ptg_egress_cover.released_from_fifo``
     - ``gate_cancel_commit``, ``gate_cancel_egress``, ``gate_cancel_latency_recovery``, ``gate_cancel_long_image``, ``gate_cancel_long_stall``, ``gate_cancel_random_1`` and 30 more
   * - Templates and extraction, Template match
     - The lowest-numbered matching template is used, for sessions of every layout
     - ``ptg_extract_cover.later_template``, ``extract_cg.layout``
     - ``gate_book_exhaust``, ``gate_book_full``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_egress``, ``gate_cancel_kill_stream`` and 66 more
   * - Templates and extraction, Truncation and length
     - A present field past the message or past byte 63 rejects it with ``TRUNCATED``
     - ``ptg_extract_cover.field_past_message``
     - ``gate_features_off``, ``gate_framing``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3``, ``gate_reset`` and 18 more
   * - Templates and extraction, Required fields
     - An account or instrument out of range and a saturated price are field errors
     - ``ptg_extract_cover.account_out_of_range``, ``ptg_extract_cover.instrument_out_of_range``, ``ptg_extract_cover.price_saturated_seen``
     - ``gate_features_off``, ``gate_kill_account_range``, ``gate_kill_account_range_default``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3`` and 17 more
   * - Checks
     - Every reason code is produced, and released messages as well
     - ``verdict_cg.reason``
     - ``gate_bank_commit_exposure``, ``gate_book_exhaust``, ``gate_book_full``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor`` and 80 more
   * - Checks
     - New orders, cancels and replaces are each released and rejected
     - ``verdict_cg.kind``, ``verdict_cg.outcome``, ``verdict_cg.kind_outcome``
     - ``gate_bank_commit_exposure``, ``gate_book_exhaust``, ``gate_book_full``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor`` and 80 more
   * - Checks
     - The lowest code wins when a stateless check and a state check fail together, when two state checks fail, and when a throttle fails beside a book, position or exposure check
     - ``ptg_verdict_cover.stateless_over_state``, ``ptg_verdict_cover.two_state_checks``, ``ptg_verdict_cover.throttle_under_state_check``
     - ``gate_features_off``, ``gate_kill_account_range``, ``gate_kill_account_range_default``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3`` and 24 more
   * - Checks, Parity
     - A parity error in each table an order-side message uses is one parity event logged with that table
     - ``parity_cg.order_table``
     - ``gate_parity``, ``gate_parity_together``, ``gate_state_parity``, ``gate_throttle_tables``
   * - Checks, Parity
     - A report with a bad template, session, account config, exposure, position or throttle entry is not applied and counted invalid
     - ``parity_cg.report_table``, ``ptg_control_cover.report_config_parity_seen``, ``ptg_state_cover.report_parity_rejected``
     - ``gate_cancel_report_store_parity``, ``gate_ratio_commit_order``, ``gate_ratio_commit_order_default``, ``gate_report_parity``, ``gate_state_parity``, ``gate_throttle_tables``
   * - Checks, Parity
     - A parity error in the scope lists and in the free list is an event of its own
     - ``ptg_state_cover.list_parity_seen``, ``ptg_state_cover.free_list_parity_seen``
     - ``gate_cancel_head_parity``, ``gate_cancel_list_parity``, ``gate_cancel_marks_parity``, ``gate_cancel_store_parity``, ``gate_free_list_parity``
   * - Checks, Parity
     - A host read of a bad entry is a parity event
     - ``ptg_control_cover.host_read_parity``
     - ``gate_held_write_inject``, ``gate_parity``, ``gate_parity_together``, ``gate_reset``, ``gate_reset_2``, ``gate_state_parity`` and 1 more
   * - Checks, Parity
     - A parity error in the cancel image, cancel template or session entry read by a cancel build is a parity event
     - ``ptg_control_cover.cancel_build_parity``
     - ``gate_cancel_build_parity``
   * - Checks, Parity
     - Events of several sources in one cycle are all counted
     - ``ptg_control_cover.parity_events_together``
     - ``gate_parity_together``
   * - Reference prices
     - The reference-price port is not ready in the cycle an order reads the table
     - ``ptg_ingress_cover.reference_held``
     - ``gate_features_off``, ``gate_latency``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3``, ``gate_reference`` and 10 more
   * - Reports
     - Reports of every kind extract and apply
     - ``report_cg.kind``
     - ``gate_book_exhaust``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity`` and 65 more
   * - Reports
     - Reports may have gaps, and at most one enters the extractor every six cycles
     - ``ptg_ingress_cover.report_gap``, ``ptg_ingress_cover.report_held``
     - ``gate_features_off``, ``gate_held_write_staging``, ``gate_held_write_staging_two_commits``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3`` and 19 more
   * - Reports
     - Invalid and unknown reports are counted and change nothing
     - ``ptg_state_cover.report_invalid_seen``, ``ptg_state_cover.report_unknown_seen``
     - ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_kill_stream``, ``gate_cancel_long_image``, ``gate_cancel_random_1``, ``gate_cancel_random_2`` and 34 more
   * - State and commit order
     - Reports and host state writes commit in the commit window
     - ``ptg_commit_cover.report_commit_seen``, ``ptg_commit_cover.host_commit_seen``
     - ``gate_book_exhaust``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity`` and 71 more
   * - State and commit order
     - A report and a host write ready in the same cycle are served report first
     - ``ptg_commit_cover.report_host_tie``
     - ``gate_report_host_wait``, ``gate_report_load``, ``gate_state_churn``, ``gate_state_edges``, ``gate_throttle_tables``
   * - State and commit order
     - A waiting report or host write keeps 2 cycles from every order commit and from the previous served commit, and waits at most 8 cycles
     - ``ptg_commit_cover.wait_for_order``, ``ptg_commit_cover.wait_for_commit``, ``ptg_commit_cover.two_waiting``, ``ptg_commit_cover.long_wait``
     - ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity``, ``gate_cancel_kill_stream``, ``gate_cancel_layouts`` and 41 more
   * - State and commit order
     - Served commits packed 2 cycles from order commits on either side, and a host write 2 cycles after a report
     - ``ptg_commit_cover.report_after_order``, ``ptg_commit_cover.order_after_report``, ``ptg_commit_cover.host_after_report``
     - ``gate_book_exhaust``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity``, ``gate_cancel_kill_stream`` and 46 more
   * - State and commit order, Throttles
     - Session and account buckets and the ratio window reject, alone and together
     - ``ptg_state_cover.session_throttle_fail``, ``ptg_state_cover.account_throttle_fail``, ``ptg_state_cover.both_buckets_fail``, ``ptg_state_cover.ratio_fail``, ``ptg_state_cover.ratio_and_bucket_fail``
     - ``gate_ratio_commit_order``, ``gate_ratio_commit_order_default``, ``gate_ratio_window``, ``gate_throttle_buckets``, ``gate_throttle_buckets_default``, ``gate_throttle_off`` and 9 more
   * - Kill and mass cancel
     - Kills of every scope are set and cleared through ``KILL_CONTROL``, with and without ``MASS_CANCEL``, and scope 3 has no effect
     - ``kill_cg.scope``, ``kill_cg.action``, ``kill_cg.scope_action``, ``ptg_state_cover.kill_with_mass_cancel``, ``ptg_state_cover.kill_scope_three``
     - ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_features_off``, ``gate_cancel_head_parity`` and 25 more
   * - Kill and mass cancel
     - A kill written in cycle w applies from c0 = w + 4 and not at w + 3
     - ``ptg_state_cover.kill_last_before``, ``ptg_state_cover.kill_first_after``
     - ``gate_cancel_commit``, ``gate_cancel_long_image``, ``gate_cancel_random_1``, ``gate_cancel_random_2``, ``gate_cancel_rate``, ``gate_cancel_release_race`` and 5 more
   * - Kill and mass cancel
     - A report that meets a bad book entry raises the global kill, and one that meets a bad account-side entry raises its account's kill
     - ``ptg_state_cover.kill_raised_global``, ``ptg_state_cover.kill_raised_account``
     - ``gate_cancel_report_store_parity``, ``gate_ratio_commit_order``, ``gate_ratio_commit_order_default``, ``gate_state_parity``, ``gate_throttle_tables``
   * - Kill and mass cancel
     - Passes of every scope run, a pass over a scope without live orders ends without a cancel, and a pending scope waits for the running pass
     - ``pass_cg.scope``, ``ptg_pass_cover.pass_without_cancel``, ``ptg_pass_cover.pass_waits_for_pass``
     - ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity``, ``gate_cancel_kill_stream`` and 13 more
   * - Kill and mass cancel
     - The cursor moves on when its order leaves the lists
     - ``ptg_walk_cover.cursor_order_leaves``
     - ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity``, ``gate_cancel_kill_stream`` and 38 more
   * - Kill and mass cancel
     - A list parity error found by the walk switches the pass to the scan, and later passes start as scans
     - ``ptg_pass_cover.walk_finds_list_error``, ``ptg_walk_cover.walk_switches_to_scan``, ``ptg_pass_cover.pass_starts_as_scan``
     - ``gate_cancel_head_parity``, ``gate_cancel_list_parity``, ``gate_cancel_marks_parity``
   * - Kill and mass cancel
     - A cancel waits to be built until the audit FIFO has room for its record, and a cancel record waits behind an order verdict
     - ``ptg_pass_cover.cancel_waits_for_audit_room``, ``ptg_pass_cover.cancel_record_waits``
     - ``gate_cancel_audit_stall``, ``gate_cancel_commit``, ``gate_cancel_long_image``, ``gate_cancel_random_1``, ``gate_cancel_rate``
   * - Kill and mass cancel
     - A due cancel takes the next message boundary ahead of released messages, waits behind a message in flight or a presented first beat, and overdue cancels leave back to back, also under egress stalls
     - ``ptg_egress_cover.cancel_ahead_of_release``, ``ptg_egress_cover.cancel_after_message``, ``ptg_egress_cover.cancel_behind_presented``, ``ptg_egress_cover.cancels_back_to_back``, ``ptg_egress_cover.cancel_stalled``
     - ``gate_cancel_commit``, ``gate_cancel_egress``, ``gate_cancel_head_parity``, ``gate_cancel_latency_recovery``, ``gate_cancel_long_image``, ``gate_cancel_long_stall`` and 3 more
   * - Control
     - A ``COMMIT`` written in cycle w flips the bank from c0 = w + 4 and not at w + 3
     - ``ptg_state_cover.bank_last_before``, ``ptg_state_cover.bank_first_after``
     - ``gate_bank_commit_exposure``, ``gate_commit``, ``gate_features_off``, ``gate_random_1``, ``gate_random_2``, ``gate_random_3`` and 7 more
   * - Control
     - Banked table writes wait for the shadow hold of orders and of reports that sampled the old bank
     - ``ptg_control_cover.write_held_by_shadow``, ``ptg_control_cover.hold_by_report``
     - ``gate_commit``, ``gate_held_write_commit_race``, ``gate_held_write_hold_edge``, ``gate_held_write_inject``, ``gate_held_write_order_hold``, ``gate_held_write_staging`` and 8 more
   * - Control, Reset and init
     - The init sweep ends and the ports become ready
     - ``ptg_control_cover.init_done``
     - ``gate_bank_commit_exposure``, ``gate_book_exhaust``, ``gate_book_full``, ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor`` and 94 more
   * - Host interface, Interrupts
     - ``irq`` rises for an enabled status bit
     - ``ptg_extract_cover.interrupt_raised``
     - ``gate_cancel_build_parity``, ``gate_cancel_commit``, ``gate_cancel_cursor``, ``gate_cancel_egress``, ``gate_cancel_head_parity``, ``gate_cancel_kill_stream`` and 20 more

Results
-------

.. list-table:: Coverage of the CI list, measured by ``make ci`` (its coverage phase, ``make coverage-report``)
   :header-rows: 1

   * - Measure
     - Target
     - Figure
   * - Line coverage of the block
     - 90%
     - 100.0% (911 of 911 points, 11 lines excluded)
   * - Branch coverage of the block
     - 90%
     - 99.9% (1,339 of 1,340 points, the branches of 1 line excluded)
   * - Units under 90% of lines or branches
     - none named
     - none, the lowest is ``ptg_cancel_builder.sv`` at 97.9% of branches
   * - Cover points of this plan
     - all hit
     - 85 of 85 hit

The figures and the tests that reach each cover point are those of the two-core ``.ci/run`` given
in Sign-off, CI time, which merged 171 tests. ``cancel_gen_scan_scope`` is a known issue, so it
was not counted.


Rules checked without a cover point
-----------------------------------

The scoreboards and reference models of the tests check the following on every message or entry,
so they have no cover point: the departure cycle of every egress beat, the content of every reject
notice and audit record, every counter, the image of every generated cancel, and the state read
back through the host interface after the state, throttle and mass-cancel tests.

Coverage holes
--------------

Every cover point of this plan is hit. One branch point of the RTL is still not reached by the CI
list. It is not excluded and stays in the figures above.

.. list-table:: Points not reached
   :header-rows: 1
   :widths: 34 66

   * - Point
     - Stimulus it needs, and why it is still open
   * - ``ptg_cancel_builder.sv``, line 122, branch
     - the lead held at its floor of -2^30. The lead is 0 after reset and positive after a pass
       start. It rises by 7 with each take and falls by one in each cycle without one, so the floor
       needs at least 2^30 (1,073,741,824) cycles without a take, 2.75 s at 390.625 MHz. An idle
       gate gets there in normal use, but a unit run of that length is about 7,000 times that of
       ``cancel_builder_1``. A check that tells the floor from a wrap of the 32-bit lead needs a
       stall of at least 2^31 cycles within a pass. ``gate_cancel_long_stall`` holds the egress for
       three quarters of a 300-cancel pass and stays far from the floor

The host read of the scope lists at an index past the table is reached only by the unit tests of
the lists (``lists_1``, ``lists_2``, ``lists_default``), because the table access answers such a
read with ``SLVERR`` and never passes it to the lists. The figures above include those reads.

Rules with tests from the verification of mass cancel and of the state core
---------------------------------------------------------------------------

The verification of mass cancel and of the state core adds the tests below, some of them new and
some extending tests of the list. All of them were counted in the measured run above, except
``cancel_gen_kill_release``, ``cancel_gen_spoil_race``, ``lists_head_inject_race``,
``store_walk_2``, ``gate_cancel_random_8``, ``gate_cancel_random_18``, ``gate_cancel_random_23``,
``gate_cancel_random_25``, ``gate_cancel_audit_stall``, ``gate_throttle_random_5`` and
``gate_throttle_random_6``, which joined the list after it.

.. list-table:: Rules and tests of the mass-cancel and state-core verification
   :header-rows: 1
   :widths: 50 22 28

   * - Rule
     - Sections
     - Tests
   * - Cancel k of a pass leaves at the pass start + 8k, one cancel every 8 cycles, at default sizes for session, account and global passes over at least 1,000 orders of their scope beside 48-byte orders that are released or rejected, and for lists of one order (global pass over 64 single-order sessions, account pass over one order of every session)
     - Kill and mass cancel
     - ``gate_cancel_rate``
   * - A pass never builds a cancel from an order-store entry with bad parity, skips the order and goes on, and the error is logged as table 9 with the slot, in a session walk and an account walk
     - Kill and mass cancel; Checks, Parity
     - ``gate_cancel_store_parity``
   * - A bad word of the record of cancelled slots that the scan after a list parity error reads counts every slot in it as cancelled, is logged as table 15 with the word number, and no order is cancelled twice; a pass that starts as a scan of untrusted lists reads no record
     - Kill and mass cancel; Checks, Parity
     - ``gate_cancel_marks_parity``
   * - Request queue release (w + 36 and drained, oldest first, one per cycle), one pending-pass bit per scope, the walker's choice in rank order from releases up to s - 2, a second pass only for a request released after the first was taken, with kill writes 2 to 10 cycles apart over global, session and account scopes, with and without MASS_CANCEL
     - Kill and mass cancel
     - ``gate_cancel_kill_stream``
   * - A release from the cycle before the choice to the take, of a lower account in the chosen group, of a lower group, of a session or of the chosen account, never changes an account pass's choice; a release of the chosen scope up to the take cycle is served by that pass and one in the cycle after causes a second pass, for account and session passes
     - Kill and mass cancel
     - ``kill_1``, ``kill_2``, ``kill_default``
   * - The walker counts a kill only once the write that set it is released, so no cancel is built for an order before it has left the egress and none leaves ahead of it (Design Review case T3)
     - Kill and mass cancel
     - ``gate_cancel_release_race``
   * - A parity error in the cancel image, cancel template or session entry read by a build is a parity event per cancel, logged with that table and index, and the cancel is still built from the stored data
     - Kill and mass cancel; Checks, Parity
     - ``gate_cancel_build_parity``
   * - The cancel image, cancel template and LAYOUT are read in the bank active when the cancel is built, with a COMMIT during the pass
     - Kill and mass cancel; Control
     - ``gate_cancel_commit``
   * - A cancel image of 57 bytes or more takes every message boundary and released messages wait until the pass ends
     - Kill and mass cancel
     - ``gate_cancel_long_image``
   * - The audit stream is stalled and 32-byte orders of one session, offered back to back, are taken 6 cycles apart until the audit FIFO holds 16 order records, after which the ingress holds the next order. A session pass over six live orders written 400 cycles later builds, counts and sends no cancel while the stream stays stalled for 1,500 cycles. ``CANCELS_GENERATED`` is polled throughout the stall, and ``KILL_STATUS`` shows the pass pending or active with ``PASS_DONE`` clear. Once the stream moves, no cancel is built before the FIFO has a free place, by the time in its record, and cancel k leaves no later than the first cancel + 8k plus the three further beats of an order in flight. Every cancel and its record equal the model in list order, ``CANCELS_GENERATED`` equals the number of cancels, the 16 held order records leave ahead of every later record, and the held orders are taken only after the FIFO has a free place and are released
     - Kill and mass cancel; Order ingress, Flow control
     - ``gate_cancel_audit_stall``
   * - A cancel is built from the cancel image and cancel template of the session's LAYOUT, for layouts 2 and 3, absent fields left as the image has them and PRICE in ticks whatever the scale
     - Kill and mass cancel; Entry layouts
     - ``gate_cancel_upper_layouts``
   * - Every pass cancels exactly the live orders of its scope whose kill is set, in list order, with audit records, under random books, load, egress and audit backpressure, a session and an account pass in turn, and a clearing write with MASS_CANCEL that cancels nothing. No pass cancels an order twice, and an order that both passes of a round cover is cancelled once by each pass at most
     - Kill and mass cancel
     - ``gate_cancel_random_1``, ``gate_cancel_random_2``, ``gate_cancel_random_8``, ``gate_cancel_random_18``, ``gate_cancel_random_23``, ``gate_cancel_random_25``
   * - In the walker unit, a pass cancels every order of its scope that is live for the whole pass and whose kill the registers show for the whole pass, if its visit comes after the release of the request that set the kill, and cancels no order whose kill was not released before its visit, with drain stalls that hold releases back past the visits
     - Kill and mass cancel
     - ``cancel_gen_1``, ``cancel_gen_2``, ``cancel_gen_3``, ``cancel_gen_wide``, ``cancel_gen_kill_release``
   * - In the walker unit, order-store entries spoiled at random times are judged by the parity of the read. No cancel is built from an entry read with bad parity, and an entry read good before it was spoiled is still cancelled
     - Kill and mass cancel; Checks, Parity
     - ``cancel_gen_1``, ``cancel_gen_2``, ``cancel_gen_3``, ``cancel_gen_wide``, ``cancel_gen_spoil_race``
   * - The walker's order-store read answers four cycles later with the last write to the slot and the parity of the stored word. Every run has at least 10 answers with bad parity, and a run whose random flips gave fewer ends with reads of one flipped slot
     - Kill and mass cancel; Checks, Parity
     - ``store_walk_1``, ``store_walk_2``
   * - The session-head prefetch of the scope lists holds the head as left by the list change of the cycle before, with its parity, while session heads are spoiled between clock edges
     - Kill and mass cancel; Checks, Parity
     - ``lists_1``, ``lists_2``, ``lists_default``, ``lists_head_inject_race``
   * - A report held mid-message across a COMMIT keeps SHADOW_HOLD and the TABLE_BUSY of a banked write until its ready cycle r_sched + T_R, with no time limit, and TABLE_BUSY clears within 64 cycles of the end of the hold; before the banked write, state-table reads and writes, reads of both banks and a reference-price write complete in their usual time during the hold; while the write waits, table commands answer SLVERR and register writes, COUNTER_CLEAR, kill writes and orders on the new bank go on; the report is applied with the entries of its first beat's bank
     - Control, Shadow hold; Table access; Design Review case T8
     - ``gate_report_hold_commit``, ``gate_shadow_hold_report`` (short gap)
   * - A further COMMIT during that hold flips the bank at its own w + 4 and the held banked write lands in the shadow bank after the second flip
     - Control, Shadow hold; Design Review case T8
     - ``gate_report_hold_two_commits``
   * - A banked write held by a report keeps the entry and index it took when its TABLE_CONTROL write was accepted while DATA and TABLE_INDEX are rewritten, every other table command answers SLVERR and changes neither a table nor DATA, and the entry lands in the shadow bank of the end of the hold, also after a second COMMIT during the hold, where its readback and the verdicts of orders on it after the next COMMIT show it. The same holds for a write held by the order-side hold alone, with the DATA writes and a second COMMIT inside its 24 cycles
     - Control, Shadow hold; Table access
     - ``gate_held_write_staging``, ``gate_held_write_staging_two_commits``, ``gate_held_write_order_hold``
   * - After a COMMIT in cycle w with no report in progress, STATUS reads SHADOW_HOLD set in w + 24 and clear in w + 25. A banked write accepted in w + 24 is held and keeps the entry and index of its TABLE_CONTROL write while DATA and TABLE_INDEX are rewritten, and one accepted in w + 25 completes as an ordinary write. Both land in the shadow bank of that COMMIT with TABLE_BUSY clear within 64 cycles of the end of the hold or of the write. A write held when a second COMMIT is written in w + 24 lands in the shadow bank after the second flip. Readbacks of both banks and the verdicts of orders after the next COMMITs show each entry in its bank
     - Control, Shadow hold; Table access
     - ``gate_held_write_hold_edge``
   * - A banked write is held by the order-side hold of a COMMIT in w alone, so its release cycle h is w + 25. A second COMMIT in w + 24 holds it again, and the entry lands in the shadow bank after the second flip. A second COMMIT in w + 25, w + 26, w + 29 or w + 40, while the write may still be busy, does not move it, and the entry is in the bank that this COMMIT makes active. An order starting at each flip with a quantity one above the new limit is rejected with MAX_QUANTITY when the entry is in the newly active bank and released on the old entry otherwise. The model's release cycle matches the rule, both banks read back with the entry in the predicted bank and the old entry in the other, TABLE_BUSY clears within 64 cycles of h, and orders at and above the limit show the entry once its bank is active
     - Control, Shadow hold; Table access
     - ``gate_held_write_commit_race``
   * - A banked write is held by the order-side hold of a COMMIT in w alone, so its release cycle h is w + 25. PARITY_INJECT armed for its table just after its TABLE_CONTROL write or in w + 24 is taken by the held write, whose entry reads back intact with TABLE_PARITY set, and ARM reads clear once TABLE_BUSY has cleared. ARM written in h is not taken. With ARM set just after the TABLE_CONTROL write and PARITY_INJECT written again in h with ARM at 1 or at 0, the held write takes the injection and ARM keeps the value written in h. Whenever ARM is left set, the next write to the table stores inverted parity and clears it. The model's release cycle, injection and ARM match the rule, TABLE_BUSY clears within 64 cycles of h, and a later write without an injection stores good parity
     - Host interface; Control, Shadow hold; Table access
     - ``gate_held_write_inject``
   * - With no report in progress, STATUS reads SHADOW_HOLD clear in the cycle w of a COMMIT that meets no hold, set in every cycle from w + 1 to w + 24 and clear from w + 25 to w + 29. With a second COMMIT in w2 = w + 2, w + 12, w + 24 or w + 25, a read in cycle r = w2 - 1, w2, w2 + 1, w2 + 23, w2 + 24 or w2 + 25 shows SHADOW_HOLD set exactly when w + 1 <= r <= w + 24 or w2 + 1 <= r <= w2 + 24, so a read in the cycle of the second COMMIT shows the hold of the first alone
     - Control, Shadow hold
     - ``gate_shadow_hold_status``
   * - The live count of a pair is kept modulo 2^16 and reads as zero with all 65,536 orders of a full book on one pair, goes back to 65,535 when one ends, and the entry is not freed at the wrap
     - Exposure and position
     - ``gate_live_count_wrap``
   * - A report committed less than 32 cycles after the insert of its key, or a fill after a replace ack committed less than 32 cycles after its replace, is either applied or counted in REPORTS_UNKNOWN without effect, and counters and state read back match the outcome chosen; at 32 cycles and more it is applied
     - State and commit order
     - ``gate_race_unknown``
   * - A report whose key is deleted after its prefetch, by the commit of a report that ends the order, and inserted again before its own commit by a new order of another account, in 54 cases: the ending report's commit moved by 0 to 3 cycles by an unrelated order, the racing report 6 to 10 cycles behind it and the insert in every cycle between the two report commits. Every case must fall in that window by the recorded cycles, the commit rules and the prefetch deadline of r_sched + 16 (State Core Design, Timeline of a report). The racing report is either applied to the new order or counted in REPORTS_UNKNOWN without effect, and the new order's state and the old order's slot, exposure and position read back equal to the outcome chosen (Design Review case S4)
     - State and commit order; Open-order book
     - ``gate_race_reinsert``
   * - A bad free-list entry is dropped, is one parity event logged as table 14 index 0, and its slot is lost until reset, so the book fills one order short of NUM_ORDERS until a reset
     - Checks, Parity; Open-order book
     - ``gate_free_list_parity``
   * - After a run of dropped free-list entries empties the prefetch stage with slots still stored or being read, a new order whose C0 meets a freed slot fails with BOOK_FULL, the freed slot joins the list, and no slot is ever held by an order and free at once; with the list empty and no fault a new order takes the slot freed in its own C0
     - Checks, Parity; Open-order book; review case B1
     - ``free_list_drain``
   * - A ``KILL_CONTROL`` write with scope 3 changes no kill bit, ``KILL_STATUS`` or ``IRQ_STATUS.KILL``, with no kill set, with every scope killed and with only an account killed
     - Kill and mass cancel
     - ``gate_kill_scope_three``
   * - Reports offered back to back start 6 cycles apart when shorter than 6 beats and at the full beat rate otherwise
     - Reports
     - ``gate_report_spacing``
   * - A stopped notice stream holds orders at the message boundary, and every order and notice is delivered once the stream runs again
     - Order ingress, Flow control
     - ``gate_notice_hold``
   * - A report on a bad session entry or a bad report template is invalid and a parity event logged with that table, and valid again once both banks are repaired
     - Checks, Parity; Reports
     - ``gate_report_parity``
   * - A report that meets a bad order-store entry is invalid, is a parity event logged as table 9 with the slot, and raises the global kill, while reports on other orders still apply
     - Checks, Parity; Kill and mass cancel
     - ``gate_cancel_report_store_parity``
   * - After every random run the account exposure, positions, order store, book index and scope lists read back equal to the model, at reduced sizes entry by entry in full and at default sizes for every entry the run wrote plus 256 random others per table
     - State and commit order; Open-order book; Exposure and position
     - ``gate_state_random_1``, ``gate_state_random_2``, ``gate_state_random_3``, ``gate_state_random_4``, ``gate_state_random_default``, ``gate_state_random_default_2``
   * - Throttle and ratio-window state under random traffic, every verdict and counter equal to the model and tables 10 and 11 read back after the run, at reduced and default sizes. Every run fails a session bucket and an account bucket, and a run whose traffic failed no account bucket ends with orders on one account inside its interval until one gets ``ACCOUNT_THROTTLE``
     - Throttles
     - ``gate_throttle_random_1``, ``gate_throttle_random_2``, ``gate_throttle_random_3``, ``gate_throttle_random_4``, ``gate_throttle_random_5``, ``gate_throttle_random_6``, ``gate_throttle_wrap``, ``gate_throttle_random_default``, ``gate_throttle_random_default_2``
   * - Book unit at the default sizes: every book result, host read and parity event against the unit model, with a directed host read of a bad index way and of a bad order-store entry
     - Open-order book; Checks, Parity; Table access
     - ``book_full_size``
   * - A cancel confirm and a host exposure write ready in the same cycle are served report first, and an order on that account committing from 4 cycles before to 6 cycles after them keeps 2 cycles from both. With the order 3 cycles after the tie the write commits 5 cycles after its ready cycle, after four cycles in a row without a served commit, and the exposure read back shows which commits came first
     - State and commit order
     - ``gate_report_host_wait``
   * - Parity events of an order-side message on a bad instrument entry and of a host read of a bad account entry are both counted when they fall in one cycle, with the read started one cycle later in each of 49 rounds, from 8 cycles before the order's first beat to 40 after it
     - Checks, Parity
     - ``gate_parity_together``
   * - A bad account-list head met at the walk's first read makes the account pass a scan that cancels every live order of the account in slot order, the error is logged as table 13 with the head's index (``NUM_ORDERS`` + 64 + account), and the next pass starts as a scan
     - Kill and mass cancel; Checks, Parity
     - ``gate_cancel_head_parity``
   * - An egress stall of three quarters of a 300-cancel session pass leaves most of its cancels overdue. No cancel is presented before its due cycle, and overdue cancels leave back to back, or once the audit FIFO is full at the pace of the audit stream, one 5-beat record for every cancel
     - Kill and mass cancel
     - ``gate_cancel_long_stall``
   * - An account pass of ten orders under full load of 48-byte orders on every session, with the egress always ready, leaves released beats waiting behind its cancels. Every message admitted after the egress FIFO has drained, up to 3,000 cycles after the last cancel left, leaves exactly 32 cycles after it arrived, and at least 400 such messages are checked (Design Review case R5)
     - Order ingress, Flow control; Order ingress, Timing; Kill and mass cancel
     - ``gate_cancel_latency_recovery``
   * - Host reads of the scope lists at the first two indexes past the table, at its size rounded up to a power of two and 64 above that, and at the largest ``TABLE_INDEX`` answer ``SLVERR``
     - Host interface; Table access
     - ``gate_state_tables``
   * - The lists unit answers a host read at an index past its table within 50 cycles with zero data and no parity error, at the first two indexes past the table, at its size rounded up to a power of two, 64 above that, that size plus the slot of a linked order, and the largest ``TABLE_INDEX``, and its lists read back equal to the model afterwards
     - Table access
     - ``lists_1``, ``lists_2``, ``lists_default``
   * - Kills of every scope are set and cleared through ``KILL_CONTROL`` while random new orders, cancels, replaces and fills run on all 64 sessions with the report port kept full and the output streams stalled at random. COMMITs with new account and instrument config land in the traffic, each with the copy for the other bank written at once so that it meets the shadow hold, and the host replaces account exposure entries. Every verdict, egress beat, notice, audit record and counter, the kill registers read during the run and ``IRQ_STATUS`` are checked against the model, and the exposure, position, order-store, book-index and scope-list entries are read back after the run
     - Kill and mass cancel; Control; State and commit order
     - ``gate_state_churn``
   * - The same traffic with field and limit values at their edges: quantities of 1, 2^31 and 2^32 - 1, prices near plus and minus 2^62 whose notionals saturate, prices on the collar boundary and one tick beyond it, a zero collar, a ``MAX_QUANTITY`` of 1, ``MAX_NOTIONAL`` at 2^63 - 1 and one below, open limits of 0, 1 and the top of their fields, account exposure written by the host near the top of its 48-bit and 64-bit fields so that the limit sum must not wrap, fills of 0, of the open quantity and of 2^32 - 1, and the last session, account and instrument
     - Checks; Exposure and position; Open-order book
     - ``gate_state_edges``

Directed tests of timing, state and review cases
------------------------------------------------

The top-level tests below set up each case at fixed cycle distances and check every verdict,
counter and egress beat against the model, as every top-level test does. Most of them answer a case
of the Design Review.

.. list-table:: Directed top-level tests
   :header-rows: 1
   :widths: 50 22 28

   * - Rule
     - Sections
     - Tests
   * - An order of every kind on both layouts cut to every length from 1 byte to its template's minimum length is rejected with ``TEMPLATE`` while the type field is incomplete, with ``TRUNCATED`` while a present field is incomplete and with ``LENGTH`` below the minimum length, and it is released at that length
     - Templates and extraction, Truncation and length
     - ``gate_truncation``
   * - Under 48-byte orders on all 64 sessions, egress stalls of 1, 7 and 40 cycles at several beat positions leave released beats waiting, ``s_order_tready`` is low at a boundary only while a released beat waits, every beat is released, and every message admitted after the egress FIFO has drained leaves with exactly 32 cycles of latency
     - Order ingress, Flow control; Order ingress, Timing
     - ``gate_latency_recovery``
   * - Reports of every kind on both layouts with a gap before each beat position, gaps before every beat, long gaps before ``tlast`` followed by short reports, lengths up to 192 bytes and beyond, a partial ``tkeep`` before ``tlast``, a bad last ``tkeep`` and a ``tuser`` change, beside orders. Every report is seen, the framing faults are exactly those intended, and a valid report right behind each fault applies
     - Reports
     - ``gate_reports``, ``gate_reports_2``
   * - An order taking the whole quantity or notional limit of an account, buying or selling short, and a second order on that account 6 cycles later rejected with ``EXPOSURE``. The exposure is read back, and the cancel confirm of the first order frees the limit
     - State and commit order; Exposure and position
     - ``gate_limit_race``
   * - A fill of an order with a replace in flight, committing 2 to 8 cycles before and after the replace, applied exactly and with no report under the race rule, the order state read back
     - State and commit order; Open-order book
     - ``gate_fill_replace_race``
   * - A fill committing 2 to 8 cycles after a replace ack of its order, with an order commit and a host write holding the ack back for the shorter distances, and a replace committing 2 to 8 cycles after a fill, the order state read back
     - State and commit order; Open-order book
     - ``gate_replace_ack_fill``
   * - A second replace of an order before the answer to the first is rejected with ``REPLACE_PENDING``, and after the ack or the reject of the first it is released
     - Open-order book
     - ``gate_replace_pending``
   * - A ninth pair in a full position bucket is rejected with ``POSITION_FULL``, also while a fully filled pair with a net position holds its way, and it is released once a sell brings that pair to zero and is fully filled. The bucket is read back
     - Exposure and position
     - ``gate_position_full``
   * - 24 orders on four pairs of one position bucket, each filled in full and some beyond the open quantity, with the bucket and its live counts read back after every fourth fill
     - Exposure and position
     - ``gate_position_live_counts``
   * - An order that ends with a replace pending, by a full fill or a cancel confirm, keeps its key. A new order on its ID is rejected with ``DUPLICATE`` and a cancel with ``UNKNOWN_ORDER`` until the replace reject or ack deletes it, and then the ID is released
     - Open-order book
     - ``gate_ended_pending_duplicate``
   * - A kill of each scope written in cycle w, with an order of that scope at every c0 from w - 2 to w + 6, rejects from w + 4. While the kill is set, ``KILL_STATUS``, ``SESSION_KILL_LO``, ``SESSION_KILL_HI``, ``ACCOUNT_KILL_STATE``, ``IRQ_STATUS`` and ``irq`` read as the model gives them, a replace is rejected with ``KILLED``, and a fill, a cancel and a cancel confirm still apply. Kill writes beyond the session and account tables change nothing
     - Kill and mass cancel
     - ``gate_kill_timing``
   * - With an account and account 0 killed, a new order on either layout whose ``ACCOUNT`` lies beyond the table and matches one of them in its low bits (``NUM_ACCOUNTS``, the account plus m x ``NUM_ACCOUNTS`` for m of 1 to 4 and each further power of two within the field's width, and the largest such alias the field holds) is rejected with ``FIELD``, and so is a replace of the killed account's live order with an alias. A new order and a replace of a template without ``ACCOUNT`` are rejected with ``FIELD`` while the bytes where layout 0 places the field hold a killed account. An order and a replace for the killed account itself are rejected with ``KILLED``, an order for an unkilled account is released, and an order beyond the table in a killed session is rejected with ``KILLED``
     - Kill and mass cancel; Templates and extraction, Required fields
     - ``gate_kill_account_range``, ``gate_kill_account_range_default``
   * - An order committing 2 to 8 cycles before or after the cancel confirm of an order at the account's limit, and a sell committing 2 to 8 cycles before or after the fill that gives its position, see the report only when they commit after it (``EXPOSURE`` and ``SHORT_SELL`` before it). The exposure and the order state are read back
     - State and commit order
     - ``gate_report_order_spacing``
   * - A cancel, a replace, a new order on the same ID and a replace of the other side 6 cycles after a new order, each followed by a replace 12 cycles after the order, and a new order on an ID committing 2 to 8 cycles before its cancel confirm (``DUPLICATE``) or after it (released)
     - State and commit order; Open-order book
     - ``gate_same_key_spacing``
   * - An order committing 2 to 8 cycles before or after a host exposure write that brings its account near the limit is released before the write and rejected with ``EXPOSURE`` after it. The exposure is read back
     - State and commit order
     - ``gate_host_write_spacing``
   * - The ratio credits of an account saturate at 2^32 - 1 under 65,540 fills of one order, and the next order leaves 2^32 - 2. The account throttle entry is read back
     - Throttles
     - ``gate_ratio_saturation``
   * - Reset and the init sweep empty every session and account bucket and ratio window. The first order after reset is released on empty buckets and the second is rejected with ``SESSION_THROTTLE``, as before the reset, and tables 10 and 11 are read back after the sweep
     - Throttles; Control, Reset and init
     - ``gate_throttle_reset``
   * - A power-up reset of one edge (``gate_short_reset``) or two (``gate_short_reset_2``) from random flop and RAM contents, the init sweep and random traffic, then resets of one and two edges in traffic with bank 1 active and a few cycles after a ``COMMIT`` that switched to bank 1. After each reset a register write and read, an order, a report and a price update are presented in the first cycle, and every reset lasts exactly its edges. No bound checker may fire
     - Control, Reset and init
     - ``gate_short_reset``, ``gate_short_reset_2``
   * - In-scope orders at every c0 from w - 26 to w + 6 around a kill write with ``MASS_CANCEL``, for session, account and global scope. Orders from w + 4 are rejected with ``KILLED``, every released one gets exactly one cancel that leaves after it, the pass starts no earlier than w + 36 and after every message with c0 <= w + 3 has left, and a cancel and a report of the killed scope still pass
     - Kill and mass cancel
     - ``gate_cancel_window``
   * - 3,000 kill writes with ``MASS_CANCEL``, most of them for accounts, some accounts more than once and three for sessions, back to back during a global pass over 3,000 orders at default sizes. Every write answers ``OKAY``, ``KILL_STATUS`` then shows a pass active and passes pending, and the session and account passes follow the global one in the specified order, every cancel equal to the model
     - Kill and mass cancel
     - ``gate_cancel_requests``
   * - A new ack, fills, a cancel reject, a replace ack, a replace reject and a cancel confirm of a released order, an order reject, fills of quantity 0 and of a template without ``QUANTITY``, and cancel rejects of keys the book does not hold, each sent alone without order traffic while the counter it changes is read every other cycle. No read accepted up to the report's commit cycle r_sched + T_R shows it counted, a read accepted in that cycle is always among them, and a read within 100 cycles of the latest commit cycle the rule allows shows it counted once
     - Reports; State and commit order; Host interface
     - ``gate_report_count_timing``
   * - After a reset with no traffic and no table access, ``s_order_tready``, ``s_report_tready`` and ``s_ref_ready`` are low through the init sweep, rise in the same cycle and stay high. Every ``STATUS`` read, one every other cycle from two phases in two resets, shows ``INIT_DONE`` equal to each ready of the cycle in which the read is accepted, and one of them is accepted in the cycle of the rise
     - Reference prices; Control, Reset and init
     - ``gate_ref_ready_init``
