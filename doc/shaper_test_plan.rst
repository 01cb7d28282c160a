Jesolo-TCM egress shaper test plan
==================================

We verify the shaper against the egress shaper interface specification with
one class-based top-level testbench and two unit testbenches, one for the
calendar (``jt_shp_cal``) and one for the update pipeline (``jt_shp_upd``).
The top-level testbench drives heads from a queue-manager model, the pause and
the host port. Its scoreboard applies every selection and every host op, in
the order of their cycles, to a reference model written from the
specification, exact in 2^-24 clocks, and checks each dequeue and each command
result against it. The directed tests also keep their own token buckets,
apart from the model, and replay every logged selection through them.

Checker modules are bound to every unit in all top-level runs, and the two
unit testbenches bind their own unit's checker. ``make test`` runs the
shaper's test list (166 runs) with assertions on, together with the
policer's. A top-level run starts from a random two-state state of
``jt_shp_top``, and a run marked ``+FOUR_STATE`` starts from X instead.

Test names below are those of the test list. The builds are named by their
queue count: 64 (small), 1,024 and 4,096 (reference). A test that prints a
figure fails when the figure misses its limit. The measured values are in
the results notes, section Egress shaper.

Checks in every top-level test
------------------------------

- Every dequeue names a queue below Q with an outstanding head, taken at least
  two cycles before the selection (the port cycle less five), and carries that
  head's length. The queue-manager model checks the same from its side.
- No queue is selected while its last dequeue is in flight, in the cycle after
  a pause is seen high, or while it or its node is disabled.
- The queue is due at the time of its selection, and its node and the port
  are due with the TAT after every op of cycle s - 8 or earlier.
- Each host op is placed in the first cycle without a selection after a fixed
  request delay, which the scoreboard learns from the results. The slot must
  come within 1,024 cycles of the command, plus the largest request delay and
  two cycles. Its ``READ_*`` profile and TAT must equal the model's, and its
  flags must match wherever they are certain. Reserved bits must read as
  zero.
- An enabled entity read with its ok flag clear, no calendar flag and no
  selection in the last nine cycles is an error.
- Every 16 cycles the scoreboard scans for a queue whose conditions have held
  longer than its bound without a selection. The bound is Q + Q / 1,024 + 1
  plus both lateness bounds and a margin of 16 cycles, and one calendar span
  more after a commit to the queue or its node.
- Register reads are compared wherever the value is known: ``ID``,
  ``BUILD``, ``STATUS`` (``INIT_BUSY`` against the init length, ``CMD_BUSY``
  against the command's slot), ``TIME_LO``, ``TIME_HI``, the counts once no
  illegal head has been offered for 16 cycles, ``COMMAND``, the staged profile
  and the ``READ_*`` registers. Unmapped reads must give zero with SLVERR, and
  every write response must follow the access rules.
- The host model delays its valids and stalls ``bready`` and ``rready`` at
  random. The testbench's AXI interface asserts the protocol at the port:
  known values, legal codes, one write and one read at a time, responses only
  after requests, held channels and an answer within 1,024 cycles.
- At its end a test reads back the port, every node and every queue, reads
  the counts, and requires every host op to have been placed.

Features
--------

An assertion is named with its checker: ``hin``, ``sel``, ``mem``, ``upd``,
``cal`` and ``csr`` for the units' checkers, ``top`` for the cross-unit
checker, and ``tb`` and ``axi`` for the testbench's head and host
interfaces. The tests named here are those that target the feature. The checks
above apply in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Feature (specification section)
     - Tests
     - Assertions
   * - Build parameters and the ``BUILD`` register (Parameters)
     - ``smoke`` and ``all_queues`` on all three builds (``BUILD`` and
       ``ID`` read against the build)
     - none
   * - Heads taken, duplicate and out-of-range heads dropped, zero lengths
       (Head protocol)
     - ``head_errors``, ``error_heads`` (zero-length heads on every fourth
       queue), ``h5_duplicate_window``, ``init_heads``, ``calendar_stress``
       (duplicates in some seeds), ``random`` (lengths from zero)
     - hin: ``a_one_outcome``, ``a_no_outcome_without_offer``, ``a_taken``,
       ``a_duplicate``, ``a_out_of_range``, ``a_set_queue``,
       ``a_set_on_clear_flag``, ``a_length_write_with_set``,
       ``a_length_write``. sel: ``a_head``, ``a_head_set_on_clear_flag``,
       ``a_head_clear_on_set_flag``. mem: ``a_length_in_range``. top:
       ``a_dequeue_outstanding``, ``a_heads_taken``. Proof ``sel_heads``
   * - At most one dequeue a clock, selectable two cycles after the head,
       dequeue five cycles after the selection, in flight until the
       write-back, outputs zero when idle (Selection and dequeue timing)
     - every test, ``reselect_10k`` (every reselection exactly eight cycles
       after the last), ``throughput``, ``all_queues``
     - sel: ``a_select_at_most_one``, ``a_select_selectable``, ``a_op``,
       ``a_service``, ``a_finish_in_service``. top:
       ``a_select_not_in_flight``, ``a_select_head``. Proof
       ``sel_ownership``. upd: ``a_dequeue_port``,
       ``a_dequeue_length``, ``a_dequeue_idle_zero``,
       ``a_queue_writeback``, ``a_queue_writeback_fields``,
       ``a_node_writeback``, ``a_node_writeback_fields``. mem:
       ``a_dequeue_in_range``, ``a_reads_by_op``,
       ``a_queue_writeback_in_range``, ``a_node_writeback_in_range``. tb:
       ``a_dequeue_idle_zero``
   * - Round robin over nodes and queues, first choices after reset
       (Selection and dequeue timing)
     - ``round_robin`` (64 and 1,024 queues) and ``all_queues`` (all three
       builds), both with the exact choice of every cycle checked
     - sel: ``a_op`` against the checker's own round robin
   * - Pause (Pause)
     - ``pause_exact``, ``reselect_10k``, ``random``, ``round_robin``,
       ``calendar_stress``
     - sel: ``a_no_select_in_pause``
   * - Host slots in idle cycles, forced after 1,024 cycles (Host slots)
     - ``host_wait`` (longest wait of at least 1,000 cycles), ``forced_slot``
       (every slot exactly 1,024 cycles after the response), ``random``,
       ``h1_commit_dequeue`` and ``h2_walk_race`` (request delay with nothing
       selectable)
     - sel: ``a_grant_when_idle``, ``a_grant_only_idle_or_forced``,
       ``a_forced_grant``, ``a_host_wait_bound``,
       ``a_grant_without_selection``, ``a_grant_requested``,
       ``a_host_op_kind``. csr: ``a_request_while_pending``,
       ``a_request_held``, ``a_grant_requested``
   * - Debit with the clamp at t - tau, refill, kept TAT, exact TATs
       (Buckets, Formats)
     - ``accuracy_queue``, ``accuracy_node``, ``accuracy_port``,
       ``over_rate``, ``slowest_interval`` (M = 2^18 - 1, E = 31, a
       16,383-byte head), ``commit_states``, ``jt_shp_upd``
     - upd: ``a_cost``, ``a_limit``, ``a_clamp_cost``, ``a_debit``,
       ``a_debit_never_decreases``, ``a_refill``, ``a_keep``,
       ``a_port_base``, ``a_port_tat_changes_on_update``, and against a
       record of every op applied one at a time
       ``a_queue_base_sequential``, ``a_node_base_sequential``,
       ``a_queue_writeback_sequential``, ``a_node_writeback_sequential``,
       ``a_queue_result_sequential``, ``a_node_result_sequential``,
       ``a_port_result_sequential``, ``a_port_sequential``. Proof
       ``upd_forward``
   * - Unshaped buckets, and debt kept through a commit to M = 0 (Buckets)
     - ``unshaped_levels`` (queue, node and port), ``round_robin``,
       ``all_queues``, ``jt_shp_upd``
     - upd: ``a_cost``, ``a_keep``
   * - Length adjustment of the node and the port (Formats)
     - ``unshaped_levels`` (adjust -32 and +31 with lengths from 0 to
       16,380), ``slowest_interval``, ``jt_shp_upd``, ``random`` and
       ``calendar_stress`` (random adjusts)
     - upd: ``a_cost``
   * - Queue exact, node and port with seven dequeues set aside, ok flags
       from write-backs (Eligibility)
     - every test, the replays of the directed tests, ``node_burst``,
       ``over_rate``, ``accuracy_node``, ``accuracy_port``, ``jt_shp_upd``
       (port ok flag of every cycle)
     - sel: ``a_ok``, ``a_node_ok``. upd: ``a_queue_due``, ``a_node_due``,
       ``a_port_ok``. top: ``a_queue_accounted``, ``a_node_accounted``
   * - Calendar release never early, within the lateness bound, one entry
       per entity (Calendar)
     - ``jt_shp_cal_64``, ``jt_shp_cal_256``, ``jt_shp_cal_1k``,
       ``h3_calendar_load``, ``far_entries``, ``calendar_stress``
     - cal: ``a_release_due``, ``a_release_bound``, ``a_shadow``,
       ``a_release_entry``, ``a_release_entry_1``, ``a_release_distinct``,
       ``a_writeback_index``, ``a_take_when_idle``, ``a_take_not_written``,
       ``a_insert_one_source``, ``a_entry_moves``, ``a_visit_listed``,
       ``a_list_visited``, ``a_flag_place``, ``a_decide_bound``,
       ``a_entry_overdue``. upd: ``a_queue_wake``, ``a_node_wake``. Proofs
       ``cal_lists``, ``cal_lag``, ``cal_wait``, ``cal_peak``,
       ``cal_place``, ``cal_lateness``
   * - Far entries, re-inserts and the re-insert wait (Calendar)
     - ``far_entries``, ``slowest_interval``, ``h3_calendar_load``,
       ``calendar_stress``, ``jt_shp_cal`` (starve and flood phases)
     - cal: ``a_hold_no_visit``, ``a_reinsert_wait``, ``a_release_bound``
   * - Disabled entities and queues in flight dropped, enable by commit
       (Calendar, Commit)
     - ``h4_disable``, ``disable_drop`` (calendar flag dropped on disable and
       set again on enable), ``jt_shp_cal``, ``calendar_stress``, ``random``
       (one commit in 20 disables)
     - cal: ``a_release_enabled``, ``a_release_enabled_1``. sel:
       ``a_enable``, ``a_node_enable``. top: ``a_queue_accounted``,
       ``a_node_accounted``
   * - A refill that moves a TAT earlier, a wake late by up to one span plus
       L max (Calendar)
     - ``wake_moved``, ``refill_parked``, ``commit_states``
     - cal: ``a_release_bound``, measured from the latest wake the entity
       had while on the calendar, and ``a_entry_turn``, measured from the
       newest wake. Proof ``cal_refill``
   * - A selectable queue chosen within its bound (Calendar)
     - every test (the scan above), ``h4_disable``, ``h1_commit_dequeue``,
       ``h2_walk_race``, ``h3_calendar_load``, ``node_burst``
     - sel: ``a_selection_bound``. Proof ``sel_round_robin``
   * - Register map, reset values and access rules (Host access, Access
       rules)
     - ``registers``, ``smoke``, and the reads and writes of every test
     - csr: ``a_b_code``, ``a_r_code``, ``a_r_slverr_zero``, ``a_aw_held``,
       ``a_w_held``, ``a_ar_held``, ``a_b_held``, ``a_r_held``,
       ``a_one_write``, ``a_one_read``, ``a_b_requested``,
       ``a_r_requested``, ``a_ready_when_empty``. axi: the protocol
       assertions above
   * - Time base and ``TIME_HI`` (Host access, Formats)
     - ``registers``, ``time_carry`` (time base moved by a backdoor to just
       below each carry into bit 32, ``TIME_HI`` latched across it)
     - csr: ``a_time_from_zero``, ``a_time_advances``,
       ``a_time_high_latched``, ``a_time_high_held``. upd:
       ``a_time_counts``
   * - ``DUPLICATE_COUNT`` and ``RANGE_COUNT``, read and cleared (Access
       rules)
     - ``head_errors``, ``error_heads``, ``h5_duplicate_window``,
       ``registers``, ``count_saturation`` (both counts preloaded by a
       backdoor to about 2^32 - 16, saturated and cleared), ``range_edge``
       (heads for queue Q itself)
     - csr: ``a_duplicate_step``, ``a_duplicate_clear``, ``a_range_step``,
       ``a_range_clear``, ``a_counts_saturate``, ``a_range_saturates``
   * - Commands refused while busy or in init, and for an unknown opcode or
       target or an index out of range. Reserved bits ignored, the port's
       index ignored, ``CMD_BUSY`` (Commands)
     - ``registers``, and every command through the ``STATUS`` reads
     - csr: ``a_accept_when_idle``, ``a_busy_status``,
       ``a_no_request_in_init``, ``a_op_matches_command``,
       ``a_op_in_range``, ``a_done_after_slot``, ``a_done_granted``. mem:
       ``a_host_op_in_range``. upd: ``a_host_done``
   * - Commit: the staged profile copied at acceptance, one op at its slot,
       enable from the next cycle, ``READ_*`` after a commit (Commit)
     - ``staged_copy``, ``h1_commit_dequeue``, ``commit_states``,
       ``h4_disable``, ``unshaped_levels`` (30 port commits under traffic),
       ``smoke``, ``random``, ``calendar_stress``
     - csr: ``a_profile_copied``, ``a_profile_stable``. sel: ``a_enable``,
       ``a_node_enable``. upd: ``a_limit``
   * - Read of a queue, a node and the port (Read)
     - the readback at the end of every test, ``random``,
       ``calendar_stress``, ``slowest_interval`` (flags on each turn of the
       calendar)
     - csr: ``a_readback_loaded``, ``a_readback_held``. sel:
       ``a_read_flags``
   * - Reset in mid-traffic, an access offered in the first cycle after it
       and taken at the second edge, init (Reset and init)
     - ``reset_traffic``, ``reset_mid_traffic``, ``init_heads``,
       ``registers`` (a command refused during init)
     - mem: ``a_init_after_reset``, ``a_init_in_order``,
       ``a_init_full_pass``, ``a_init_bounded``, ``a_init_once``,
       ``a_init_writes_every_port``, ``a_no_op_in_init``,
       ``a_no_writeback_in_init``. csr: ``a_quiet_in_reset``,
       ``a_ready_after_reset``, ``a_init_once``. sel:
       ``a_no_select_in_init``. axi: ``a_reset_quiet``,
       ``a_ready_first_cycle``
   * - Control known from the first cycle after reset (Reset and init)
     - the 14 runs from X
     - top: ``a_flags_known``, ``a_op_known``, ``a_writeback_known``,
       ``a_release_known``, ``a_host_known``, ``a_dequeue_known``. tb:
       ``a_dequeue_known``. axi: ``a_slave_known``, ``a_bresp_known``,
       ``a_rdata_known``
   * - A head and the dequeue of its queue in one cycle (Meetings)
     - the directed tests (each next head offered in its dequeue cycle),
       ``random``,
       ``round_robin``, ``host_wait``
     - hin: ``a_taken``
   * - Duplicates between a head and its dequeue (Meetings)
     - ``h5_duplicate_window``, ``head_errors``
     - hin: ``a_duplicate``
   * - A commit and a dequeue of one queue or node in nearby cycles
       (Meetings)
     - ``h1_commit_dequeue``, ``commit_states``, ``jt_shp_upd``, ``random``
     - upd: ``a_debit``, ``a_keep``, ``a_refill``
   * - A write-back and the calendar's check of one entity in one cycle, and
       the check of a queue in flight (Meetings)
     - ``h2_walk_race``, ``jt_shp_cal`` (write-backs in each of five phases
       around the walk, every phase required)
     - cal: ``a_shadow``, ``a_release_due``. top: ``a_queue_accounted``,
       ``a_node_accounted``
   * - A pause and a selection (Meetings)
     - ``pause_exact``
     - sel: ``a_no_select_in_pause``
   * - A read and an update of one entity (Meetings)
     - ``jt_shp_upd`` (read after a dequeue at every distance), ``random``
     - upd: ``a_keep``
   * - Two commands (Meetings)
     - ``registers`` (a second command refused while the first runs)
     - csr: ``a_accept_when_idle``. upd: ``a_host_alone``
   * - Init and heads (Meetings)
     - ``init_heads``, ``reset_mid_traffic``
     - sel: ``a_no_select_in_init``. mem: ``a_no_op_in_init``

Basic and random tests
----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Test
     - Builds
     - What it checks
   * - ``smoke``
     - 64, 1,024, 4,096
     - 20 packets of one shaped queue behind a shaped node, all dequeued
   * - ``registers``
     - 64
     - reset values, unmapped and unaligned offsets, read-only registers,
       partial strobes, reserved profile bits, refused commands, a command
       during init and during another command, ``TIME_LO`` and ``TIME_HI``,
       counts cleared
   * - ``staged_copy``
     - 64
     - a staged profile rewritten after its commit is accepted does not reach
       that commit
   * - ``init_heads``
     - 64
     - heads taken during init wait for a commit, and a reset with a head in
       its first cycle
   * - ``host_wait``
     - 64
     - every cycle selected, so each command waits for its forced slot
   * - ``head_errors``
     - 64
     - duplicate and out-of-range heads among legal traffic, counts read and
       cleared four times
   * - ``round_robin``
     - 64, 1,024 (two runs)
     - unshaped buckets with pauses and host traffic, the exact choice of
       every cycle, at least one check every other cycle
   * - ``random``
     - 64 (four seeds), 1,024 (two seeds)
     - mixed rates over at most 256 queues, hot queues and nodes, pauses,
       commits and reads under traffic, four traffic mixes a run
   * - ``reset_traffic``
     - 64 (two seeds), 1,024
     - three resets in mixed traffic, each with a first-cycle access

Directed tests
--------------

Each directed test fails on its own checks as well as on the scoreboard's.
Those that replay their selections require each dequeue to find its queue
due, and its node and the port due once the debits of the seven cycles before
it are set aside, in the test's own buckets. Where a wait check is named, a
lone queue (or a backlogged node) must be selected within both lateness
bounds and the selection bound of the cycle it became due. The first five
tests hold the cases of the design review's findings H1 to H5.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Test
     - Builds
     - What it checks
   * - ``h1_commit_dequeue``
     - 64 (two seeds)
     - a commit with and without refill placed from 16 cycles before to 16
       after a selection of the same queue, both orders at every distance
       from 1 to 8 required, replayed with the wait check, and the TAT read
       back
   * - ``h2_walk_race``
     - 64 (two seeds), 1,024
     - a lone queue given every debt from zero to 80 clocks past the
       smaller of L max and 400, and a backlogged node of 16 queues, both
       replayed with the wait check. Then commits to a queue and to a node in
       debt at every cycle from 48 before the wake to 80 after it, and in
       coarser steps past the lateness bound. Commits from 40 cycles before
       the wake to the bound after it are required
   * - ``h3_calendar_load``
     - 64, 1,024, and both again with ``+LOAD=110``
     - three quarters of the queues at 0.9 dequeues a clock in all with
       64-byte packets, slow queues with 9,216-byte heads parked 1.5 to 9.5
       calendar spans ahead. Figures: the wait of every shaped queue once
       due, at most L max plus the selection bound, and below full load no
       credit lost by a fast queue in debt and its bytes within its rate less
       one packet and the wait. Over full load only the wait is checked.
   * - ``h4_disable``
     - 64, 1,024
     - every queue unshaped and backlogged, a node and then a queue disabled
       three times: no selection of theirs after the slot, the other queues
       kept busy in 90% of the cycles, and every queue chosen within eight
       cycles plus the selection bound of being enabled again
   * - ``h5_duplicate_window``
     - 64
     - duplicates with another length at one to six and eight cycles after
       a head, one a trial and then all in one trial, each legal head
       dequeued once and ``DUPLICATE_COUNT`` exact, then 30% duplicates
       under traffic with the counts compared
   * - ``reselect_10k``
     - 64
     - one backlogged unshaped queue for 10,000 cycles with eight pauses of
       1 to 200 cycles: each selection exactly eight cycles after the last
       or in the first cycle after a pause, at least 1,000 checked. Figure:
       the longest gap outside pauses, at most 12
   * - ``all_queues``
     - 64, 1,024, 4,096
     - every queue unshaped and backlogged after all commits, the exact round
       robin checked. Figures: no idle cycle and shares within one dequeue
   * - ``over_rate``
     - 64
     - one node of 16 backlogged queues above its rate, then every node
       above the port's rate: bytes within B + R x t plus eight frames and
       above R x t less one frame, and the TATs of the node, the port and
       every node read back exact
   * - ``slowest_interval``
     - 64
     - M = 2^18 - 1, E = 31 and a 16,383-byte head with adjust +31: the
       entry kept through twelve turns of the calendar (TAT exact, head and
       calendar flags set and ok clear), and a refill that releases the next
       head within L max plus the selection bound
   * - ``small_tolerance``
     - 64, 1,024
     - probe queues with tolerances of zero and of L max / 2 among fast
       queues that keep the calendar busy. Figure: the credit lost at each
       wake, at most L max plus the selection bound less tau, plus one
   * - ``commit_states``
     - 64
     - commits without refill to a queue waiting on the calendar (its wake
       must not move), then with refill (released at the write-back), and 40
       commits to a node under traffic, at least 10 of them with a dequeue
       of the node in flight
   * - ``wake_moved``
     - 64
     - a refill that moves a wake ahead of the old entry, then a commit that
       moves it behind, with old entries inside and beyond the calendar span,
       each dequeue within one span plus both bounds of its wake
   * - ``refill_parked``
     - 64, 1,024, 4,096 (two seeds)
     - two queues of one node parked beyond the wheel at 8 kb/s
       (M = 166,500, E = 25) with 64-byte heads, each then refilled with
       10 clocks a byte. The first dequeue after the refill must come at
       once and leave the queue in debt with its old entry in place. The wake
       of the second is taken from the reference model's TAT. One queue is
       refilled at a random point of its entry's turn, and its flags are read
       before that wake (head and calendar set, ok clear, TAT exact). The
       other is refilled just after its entry was put back, with a debt of
       32 clocks, which leaves the old entry about one span ahead of the
       wake. Figures: the delay of each second dequeue after its
       wake, at most 32 S + L max (139,584 clocks at 4,096 queues)
   * - ``held_levels``
     - 64, 1,024
     - 24 trials each for a queue and for a node that is enabled by a
       commit while a head is offered around its slot, with the slot at
       four phases of the scan. At least one dequeue must be held by the
       disable and come within 8 cycles of its head, and one within 32. On
       1,024 queues a parked queue is refilled, briefly put in debt and
       offered a head after its wake, which must then wait over 2,048 cycles
       for the old entry with nothing held in the reference model. Then 16
       parked queues are refilled with a tolerance of 632 clocks, so that
       each first dequeue leaves its queue due from the cycle after the
       write-back. At least one next head must be held only by that dequeue
       and wait over 2,048 cycles
   * - ``unshaped_levels``
     - 64
     - debt kept through a commit to M = 0 without refill at the queue, the
       node and the port, the adjust extremes, and 30 port profile changes
       under traffic, each replayed
   * - ``error_heads``
     - 64
     - duplicate and out-of-range heads at rising rates with zero lengths,
       ``RANGE_COUNT`` against the heads seen at the port, cleared in every
       other round
   * - ``pause_exact``
     - 64
     - eight pauses of 1 to 300 cycles under full traffic: a selection in the
       cycle the pause rises and in the cycle after it falls, none between.
       After a 5,000-cycle pause four shaped queues pass no more than their
       bursts allow
   * - ``reset_mid_traffic``
     - 64, 1,024
     - three resets in mixed traffic with a first-cycle access, heads through
       init, and no dequeue in the 200 cycles after init before a commit

Measured targets
----------------

These tests print the figures of the results notes and fail when a figure
misses its limit.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Test
     - Builds
     - What it checks
   * - ``accuracy_queue``, ``accuracy_node``, ``accuracy_port``
     - 64, 16 runs each. 1,024, three runs each (``+RATE`` 0, 7 and 15)
     - one queue, one node of 16 queues or the port (32 queues) saturated
       with 64 to 9,216-byte frames for 2,000,000 cycles at one of 16 rates
       from 8 kb/s to 200 Gb/s (``+RATE``), every dequeue replayed. Figures:
       bytes at most B + R x t plus one frame (eight for a node or the port)
       and at least R x t less one frame, the TAT read back equal to the
       test's own bucket, debt reached, no credit lost to the clamp in debt,
       and the TAT advance equal to the exact sum of the debits. The two TAT
       figures are the size of the difference in 2^-24 clocks, and an
       unknown difference counts as the largest. On 1,024 queues the
       calendar spans 32,768 clocks, so the slowest rate parks its bucket
       beyond the wheel for about 60 turns
   * - ``throughput``
     - 64
     - 16 and then 24 unshaped backlogged queues for 20,000 cycles each.
       Figures: no cycle without a selection while eight queues are
       certainly selectable, and a lone queue selected again within 12
       cycles
   * - ``node_burst``
     - 64
     - a node with a tolerance of zero at 2,000 clocks a packet over 16
       backlogged queues, replayed with the node's wait check. Figure: at
       most D = 7 dequeues of the node after the one that put it in debt,
       and the node's TAT read back exact
   * - ``reselect_10k``, ``all_queues``, ``h3_calendar_load``,
       ``small_tolerance``, ``refill_parked``
     - as above
     - the reselection distance, idle cycles and shares, the wait once due,
       the credit lost per wake and the delay of a wake after a refill

Stress tests
------------

Both stress tests rely on the scoreboard and the checkers, chiefly the
calendar checker's release bound and re-insert wait. They hold the case of
the design review's finding C1, in which a re-insert lost the insert port to
write-back inserts for as long as traffic lasted.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Test
     - Runs
     - What it checks
   * - ``far_entries``
     - six, on 64 and 1,024 queues (``+DEBT`` 12 to 300, ``+FAR`` 0 to 512,
       one with ``+NODE_DEBT=4``)
     - far queues at 40 clocks a byte with 1,000-byte heads, re-inserted on
       every turn of the walkers, while fast queues with 64-byte heads and
       debts of about ``DEBT`` clocks put a write-back insert on the port in
       almost every cycle
   * - ``calendar_stress``
     - 64 (four seeds), 1,024 (two seeds), one of each with ``+MODE=1``
     - debts of tens to hundreds of clocks on up to 256 queues and every
       node, slow queues parked beyond the wheel, disabled entities, pauses
       and duplicates chosen per seed, and 300 to 600 commits and reads, about
       half of them aimed at one node and its queues. ``+MODE=1`` uses short
       packets and intervals with every mantissa bit in use. At least 1,000
       dequeues must be checked

Runs from X
-----------

Fourteen runs carry ``+FOUR_STATE`` (seed 11), so the design starts from X
instead of a random two-state state. They find control that depends on an
unwritten memory word or an unreset register, which a two-state start hides.

- Top level: ``smoke`` on all three builds, ``registers``, ``host_wait``,
  ``head_errors``, ``random`` on 64 and 1,024 queues, ``round_robin`` on
  1,024 queues and ``reset_traffic`` on 64 and 1,024 queues.
- Unit: ``jt_shp_cal_64``, ``jt_shp_cal_1k`` and ``jt_shp_upd``.

At the top level the known-value assertions of ``top``, ``tb`` and ``axi``
(see the features) can fail only in these runs. In the unit runs only the
unit's checker and the bench's own comparisons apply.

Unit testbenches
----------------

``jt_shp_cal`` drives one calendar at 64 entities and 64 slots, 256 entities
and 64 slots, and 1,024 entities and 1,024 slots. Its own model of every
entity's calendar flag and newest wake checks each cycle that no entity is
released early, twice, while disabled, without an entry or while in service
without a same-cycle write-back, that none is released later than the
lateness bound or left past it, and that a flag falls without a release only
where a drop is allowed. The phases are:

- walk races, a write-back of either kind in each of five phases around the
  walk of its entity, every phase required
- random traffic with selections and enables, a reset, and random traffic
  again
- full load with and without far wakes, a saturated insert port and a
  starved walker
- floods, in which a write-back insert is offered in every cycle it can be
  while a few far entries, then one entity in eight, need re-inserts. At
  least one re-insert must wait behind a write-back insert.

Every phase ends with a drain that must empty the calendar.

``jt_shp_upd`` drives the update pipeline with a behavioural memory at 64
queues against a model exact in 128 bits. It checks every dequeue port
output, every write-back (TAT, due and wake), every host result and the port
ok flag of every cycle. Directed plans cover two ops on one bucket at every
distance from 1 to 8, bursts, every exponent, the adjust and length extremes,
the largest cost, TATs on and just past the time of the write-back, and the
port's reset state. A random plan runs around a reset. A list of required
cases (for each bucket the base and clamp taken, unshaped, each op pair at
each distance, and every exponent) must all be hit.

Cover points
------------

The top-level testbench samples three covergroups and keeps its own tally of
each, which it prints at the end of a run (with ``+COVERAGE_DETAIL`` it also
lists the bins not hit). ``make coverage`` merges the bins of every shaper run
under Verilator and requires each of them and each cover property of the
checkers to be hit, apart from the known misses listed with their reasons in
``dv/coverage/jt_shp_misses.list``.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Covergroup
     - Sampled
     - Bins
   * - ``held_cg``
     - at each dequeue
     - what last held the queue back (nothing, its own bucket, its node, the
       port, a pause, a disable, its dequeue in flight) with six bins of the
       head's wait, from two cycles or less to more than 2,048, 37 bins. A
       head that waited two cycles was selected in the first cycle it could
       be, so only "nothing" is counted with that wait
   * - ``commit_cg``
     - at each host op
     - target, opcode (commit, commit with refill, read) and the target's
       state (idle, head waiting, in service, in debt), as one value with a
       bin for each of the 33 combinations that can occur. The port has no
       head state
   * - ``pause_cg``
     - when a pause falls
     - four length bins (1, 2 to 7, 8 to 63, 64 or more cycles) crossed with
       whether a dequeue was selected in its first cycle, 8 bins, and
       whether a command was waiting
   * - ``backlog_cg`` (calendar checker)
     - every cycle out of reset, in each calendar
     - slots whose last clock has passed and that the walkers have not
       taken: 0, 1, 2 to 3, 4 to 15, 16 to 63, 64 or more

The calendar checker also prints its worst lateness and worst re-insert wait
at the end of a run, and the selector's checker its selections and forced
host grants.

The checkers carry cover properties: ``c_forced_grant``,
``c_grant_in_pause`` and ``c_selection_after_grant`` in the selector's, and
``c_duplicate``, ``c_out_of_range`` and ``c_back_to_back_set`` in the head
intake's. The simulator does not report their hits, and ``make coverage``
does.

The unit testbenches require their own cases, as above: every walk phase for
both kinds of write-back and a re-insert turned away in ``jt_shp_cal``, and
the list of required cases in ``jt_shp_upd``.

Mutants
-------

The shaper's rows of the mutant table are deliberate test bugs, one line each,
applied to a copy of the tree (see Mutants, section Shaper rows). Each row
names the cheapest test that fails with the fault and passes without it.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Rows
     - Line changed
     - Caught by
   * - M33, M42, M50
     - head intake's take, duplicate and range decode
     - ``init_heads``
   * - M35, M36, M37
     - duplicate and range counts, their step and clear
     - ``head_errors``
   * - M31, M45
     - ``CMD_BUSY`` and the command wait
     - ``init_heads``
   * - M40, M41, M46, M49, M56, M61
     - AXI write handshake and response, write and read decode
     - ``init_heads`` (M40, M41, M46, M56), ``registers`` (M49, M61)
   * - M39, M55, M57, M58
     - node TAT write enable, a memory hold, init busy and init address
     - ``init_heads``
   * - M44
     - host wait count clear
     - ``host_wait``
   * - M47, M62
     - host wait count step
     - proved equivalent (``make mutants-equiv``)
   * - M59
     - chosen queue offset of the selector
     - ``init_heads``
   * - M32, M34, M51, M53
     - calendar slot take, re-insert turn, walker loop, pending insert
       reset
     - ``h3_calendar_load`` (M32), ``head_errors`` (M34, M51),
       ``init_heads`` (M53, seen by the calendar checker alone)
   * - M38, M43
     - walker decision register and re-insert valid
     - ``staged_copy`` (M38), ``init_heads`` (M43)
   * - M52, M60
     - update loop compare and bucket write enable
     - ``init_heads``
   * - M54
     - update decode loop bound
     - proved equivalent (``make mutants-equiv``)

Of the 31 rows, 28 are killed and three are proved equivalent, and none is
waived. A kill shows only that
the named test catches the fault. Several rows are seen first by the
checkers.

Not yet covered
---------------

- ``make coverage`` leaves out the 4,096-queue build, the backdoor tests
  (Verilator cannot force their registers), 45 of the 48 accuracy runs of the
  64-queue build and those of the 1,024-queue build, for run time. The else
  arm of the selector's host wait count (a command waiting during init, which
  the registers refuse) is never taken and is counted as uncovered.
- The proofs run at small sizes (32 queues in 2 nodes, and a calendar of 4
  entities and 16 slots). The lateness bound is proved at E = 4 only, and at
  the larger builds it rests on the argument of the microarchitecture notes
  and on the calendar checker. The forwarding proof cuts the cost operands to
  a few live bits, and the full-width arithmetic is checked by the update
  testbench, the checker's 128-bit computations and the accuracy tests.
- The scoreboard alone would pass a selector that ignored the in-flight flag
  in ``random`` and ``h4_disable``, because the ok flag that the selection
  clears usually hides it. Only ``h1_commit_dequeue`` sees it at the ports.
  The top checker's ``a_select_not_in_flight``, which runs in every test, and
  the proof ``sel_ownership`` catch it.
- The saturation of ``DUPLICATE_COUNT`` and ``RANGE_COUNT`` at 2^32 - 1 and
  the carry into ``TIME_HI`` are reached only through a backdoor that writes
  the registers (``count_saturation``, ``time_carry``), because 2^32 heads or
  clocks cannot be simulated. Verilator cannot force those registers, so the
  two tests fail there instead of running.
- Every test clears the counts while illegal heads are held back, so a head
  counted in the cycle a clear takes effect is never exercised.
- The accuracy runs use one seed a rate, all 16 rates on the 64-queue build
  and three on the 1,024-queue build, and none on the reference build. The
  random tests configure at most 256 queues on the 1,024-queue build, and the
  reference build runs ``smoke`` (also from X), ``all_queues`` and
  ``refill_parked`` only. Most directed tests run on the 64-queue build alone.
- ``refill_parked`` puts the old entry about one span ahead of the wake, but
  the walkers are not behind when it comes up, so its delays stay below one
  span and the L max part of the bound is not reached.
- The ok flag in ``READ_FLAGS`` of a queue or node is checked one way. It
  must not be set while the bucket is in debt, but a clear flag is checked
  only through the calendar flag, as above. The head and in-flight flags of a
  queue are left unchecked near a selection or a dequeue of it.
- ``small_tolerance`` adds the selection bound to its limit, because the
  probe also waits for its turn, so it does not bound the calendar's share,
  L max - tau, on its own.
- ``h3_calendar_load`` over full load checks the wait once due but not the
  fast queues' rates.
- No coverage run puts a walker 64 or more slots behind (the ``deep`` bin of
  ``backlog_cg``). It is a known miss of ``make coverage``.
- The directed, stress and accuracy tests do not start from X.
- ``jt_shp_hin``, ``jt_shp_sel``, ``jt_shp_mem`` and ``jt_shp_csr`` have no
  testbench of their own and are tested at the top level only.
- The gate-level test runs ``smoke`` alone, on the 1,024-queue layout build
  (``make pnr-shp``).
