Jesolo-TCM egress shaper test plan
==================================

We verify the shaper against the egress shaper interface specification with
one class-based top-level testbench and two unit testbenches, one for the
calendar (``jt_shp_cal``) and one for the update pipeline (``jt_shp_upd``).
The top-level testbench drives heads from a queue-manager model, the pause and
the host port. Its scoreboard applies every selection and every host op, in
the order of their cycles, to a reference model written from the
specification, and checks each dequeue and each command result against it.
``make test`` runs the test list with the checkers bound in, and starts each
top-level test from a random initial state of ``jt_shp_top``.

Test names below are those of the test list. A top-level test runs on the
small build unless the list also names the 1,024-queue or the reference
build.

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
- At its end a test reads back the port, every node and every queue.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature (specification section)
     - Tests
     - Assertions
   * - Heads taken, duplicate and out of range, a head in its queue's dequeue
       cycle, zero lengths (Head protocol)
     - ``random``, ``round_robin``, ``host_wait``, ``head_errors``,
       ``init_heads``
     - hin: ``a_one_outcome``, ``a_taken``, ``a_duplicate``,
       ``a_out_of_range``, ``a_length_write``. sel: ``a_head``,
       ``a_head_set_on_clear_flag``, ``a_head_clear_on_set_flag``
   * - Selectable two cycles after the head, dequeue five cycles after the
       selection, in flight until the write-back, outputs zero when idle
       (Selection and dequeue timing)
     - every test, ``round_robin`` (the exact choice of every cycle)
     - sel: ``a_select_selectable``, ``a_select_at_most_one``, ``a_op``,
       ``a_finish_in_service``. upd: ``a_dequeue_port``,
       ``a_dequeue_length``, ``a_dequeue_idle_zero``
   * - Round robin over nodes and queues, first choices after reset
       (Selection and dequeue timing)
     - ``round_robin`` (small and 1,024 queues)
     - sel: ``a_op`` against the checker's own round robin
   * - Pause (Pause)
     - every test, ``round_robin`` (selection resumes in the cycle after the
       pause falls), ``random``
     - sel: ``a_no_select_in_pause``
   * - Host slots in idle cycles, forced after 1,024 cycles (Host slots)
     - ``host_wait`` (longest wait of at least 1,000 cycles), ``random``
     - sel: ``a_grant_when_idle``, ``a_grant_only_idle_or_forced``,
       ``a_forced_grant``, ``a_host_wait_bound``,
       ``a_grant_without_selection``
   * - Debit, clamp, refill, unshaped buckets, adjust, exact TATs (Buckets,
       Formats)
     - ``jt_shp_upd``, ``smoke``, ``staged_copy``, ``random``
     - upd: ``a_cost``, ``a_limit``, ``a_clamp_cost``, ``a_debit``,
       ``a_debit_never_decreases``, ``a_refill``, ``a_keep``,
       ``a_queue_wake``, ``a_node_wake``
   * - Queue exact, node and port with seven dequeues set aside, ok flags
       from write-backs (Eligibility)
     - every test, ``jt_shp_upd`` (port ok)
     - sel: ``a_ok``, ``a_node_ok``, ``a_service``. upd: ``a_queue_due``,
       ``a_node_due``, ``a_port_ok``. top: ``a_queue_accounted``,
       ``a_node_accounted``
   * - Calendar: never early, lateness bound, one entry, drops, far entries
       (Calendar)
     - ``jt_shp_cal_64``, ``jt_shp_cal_256``, ``jt_shp_cal_1k``, and every
       top-level test through the calendar checker
     - cal: ``a_release_due``, ``a_release_bound``, ``a_shadow``,
       ``a_release_enabled``, ``a_release_entry``, ``a_release_distinct``,
       ``a_take_when_idle``, ``a_take_not_written``, ``a_insert_one_source``
   * - A selectable queue chosen within its bound (Calendar)
     - every test (the scan above)
     - none
   * - Register map, reset values and access rules (Host access, Access
       rules)
     - ``registers``, ``smoke``, and the reads and writes of every test
     - csr: ``a_b_code``, ``a_r_code``, ``a_r_slverr_zero``, the five
       ``_held`` handshake assertions, ``a_one_write``, ``a_one_read``
   * - Time base and ``TIME_HI`` (Host access)
     - ``registers``
     - csr: ``a_time_from_zero``, ``a_time_advances``,
       ``a_time_high_latched``, ``a_time_high_held``. upd: ``a_time_counts``
   * - ``DUPLICATE_COUNT`` and ``RANGE_COUNT``, read and cleared (Access
       rules)
     - ``head_errors``, ``registers``
     - csr: ``a_duplicate_step``, ``a_duplicate_clear``, ``a_range_step``,
       ``a_range_clear``, ``a_counts_saturate``, ``a_range_saturates``
   * - Commands refused while busy or in init, and for an unknown opcode or
       target or an index out of range. Reserved bits ignored, the port's
       index ignored (Commands)
     - ``registers``
     - csr: ``a_accept_when_idle``, ``a_busy_status``,
       ``a_no_request_in_init``, ``a_op_matches_command``, ``a_op_in_range``
   * - Commit: the staged profile copied at acceptance, order by cycle,
       enable from the slot on, ``READ_*`` after a commit (Commit)
     - ``staged_copy``, ``smoke``, ``random`` (one commit in 20 disables),
       ``host_wait``
     - csr: ``a_profile_copied``, ``a_profile_stable``. sel: ``a_enable``,
       ``a_node_enable``, ``a_read_flags``. upd: ``a_host_alone``,
       ``a_host_done``
   * - Read of a queue, a node and the port, and ``CMD_BUSY`` (Read,
       Commands)
     - ``random``, and the readback at the end of every test
     - csr: ``a_readback_loaded``, ``a_readback_held``,
       ``a_done_after_slot``, ``a_done_granted``
   * - Reset in mid-traffic, an access offered in the first cycle after it
       and taken at the second edge, init (Reset and init)
     - ``reset_traffic``, ``init_heads``, ``registers`` (a command refused
       during init)
     - mem: ``a_init_after_reset``, ``a_init_in_order``,
       ``a_init_full_pass``, ``a_init_once``, ``a_no_op_in_init``,
       ``a_no_writeback_in_init``. csr: ``a_quiet_in_reset``,
       ``a_ready_after_reset``
   * - A head and the dequeue of its queue in one cycle (Meetings)
     - ``random``, ``round_robin``, ``host_wait``
     - hin: ``a_taken``
   * - Duplicates between a head and its dequeue (Meetings)
     - ``head_errors`` (duplicates at random points, counts compared)
     - hin: ``a_duplicate``
   * - A commit and a dequeue of one queue or node in nearby cycles
       (Meetings)
     - ``jt_shp_upd`` (a commit or refill before a dequeue, and a refill
       after one, at every distance from 1 to 8), ``random``
     - upd: ``a_debit``, ``a_keep``, ``a_refill``
   * - A write-back and the calendar's check of one entity in one cycle, and
       the check of a queue in flight (Meetings)
     - ``jt_shp_cal`` (write-backs before, at, between and after the read and
       decision of the walk, each phase required, and selections in its
       random phase, whose drops are counted but not required)
     - cal: ``a_shadow``, ``a_release_due``. top: ``a_queue_accounted``
   * - A read and an update of one entity (Meetings)
     - ``jt_shp_upd`` (read after a dequeue at every distance), ``random``
     - upd: ``a_keep``
   * - Two commands, and init with heads (Meetings)
     - ``registers``, ``init_heads``
     - csr: ``a_accept_when_idle``

Directed tests
--------------

These tests are in ``dv/shaper/tests/directed`` but not yet in the test list
or the testbench's file list, so none of them has run in ``make test`` and
none is counted above. Each one fails on its own checks as well as on the
scoreboard's. A test that prints a figure fails when the figure misses its
limit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``h1_commit_dequeue``
     - a commit with and without refill placed from 16 cycles before to 16
       after a selection of the same queue, both orders at every distance
       from 1 to 8 required, dequeues replayed through the test's own buckets
   * - ``h2_walk_race``
     - write-backs of a lone queue and a backlogged node whose debts end
       around the walk, and commits placed at every cycle from 48 before a
       wake to past the lateness bound, against the test's buckets and the
       wait bound
   * - ``h3_calendar_load``
     - fast queues at 0.9 dequeues a clock with slow queues parked beyond the
       calendar span: the wait once due, credit lost by the fast queues and
       their rates
   * - ``h4_disable``
     - no selection of a disabled node or queue after the commit's slot under
       full traffic, and every queue of it chosen within the bound once
       enabled again
   * - ``h5_duplicate_window``
     - duplicates from one to eight cycles after a head, one at a time and
       all at once, each legal head dequeued once and ``DUPLICATE_COUNT``
       exact
   * - ``reselect_10k``
     - one backlogged queue selected exactly every eight cycles for 10,000
       cycles, with pauses at every phase
   * - ``all_queues``
     - every queue backlogged: no idle cycle and an equal share within one
       dequeue
   * - ``over_rate``
     - a node, then the port, above its rate: bytes within the burst, the
       rate and eight packets, and the TATs read back exact
   * - ``slowest_interval``
     - M = 2^18 - 1, E = 31 and a 16,383-byte head: the entry stays through
       twelve turns of the calendar, and a refill releases the next head
   * - ``small_tolerance``
     - tolerances of zero and of half the lateness bound: the credit lost at
       each wake
   * - ``commit_states``
     - commits to a queue waiting on the calendar, with and without refill,
       and to a node with dequeues in flight
   * - ``wake_moved``
     - a refill that moves a wake ahead of the old entry, then behind it,
       with old entries inside and beyond the calendar span
   * - ``unshaped_levels``
     - debt kept through a commit to M = 0 without refill at each level, the
       adjust extremes, and port profile changes under traffic
   * - ``error_heads``
     - duplicate and out-of-range heads with zero lengths under traffic,
       ``RANGE_COUNT`` against the heads offered
   * - ``pause_exact``
     - a selection in the first pause cycle and in the cycle after the fall,
       none between, and bursts after a long pause
   * - ``reset_mid_traffic``
     - resets with a first-cycle access, and no dequeue before a commit
       after reset
   * - ``accuracy_queue``, ``accuracy_node``, ``accuracy_port``
     - 16 rates from 8 kb/s to 200 Gb/s (``+RATE``): bytes within the burst
       and the rate, no credit lost to the clamp in debt, and the TAT equal
       to the exact sum of the debits
   * - ``throughput``
     - no idle cycle while eight queues are selectable, and a lone queue
       selected again within 12 cycles
   * - ``node_burst``
     - at most seven dequeues of a node after the one that put it in debt

Unit testbenches
----------------

``jt_shp_cal`` drives one calendar at 64 entities and 64 slots (two seeds),
256 entities and 64 slots, and 1,024 entities and 1,024 slots. Its own model
of every entity's calendar flag and newest wake checks each cycle that no
entity is released early, twice, while disabled, without an entry or while
in service without a same-cycle write-back, that none is released later than
the lateness bound or left past it, and that a flag falls without a release
only where a drop is allowed. It runs walk races (a write-back in each of five
phases around the walk of its entity, every phase required), random traffic
with selections and enables and a reset, full load with and without far
wakes, a saturated insert port and a starved walker, each followed by a drain
that must empty the calendar.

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

The testbench samples three covergroups and keeps its own tally of each,
which it prints at the end of a test. No bin is required yet.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled
     - Bins
   * - ``held_cg``
     - at each dequeue
     - what last held the queue back (nothing, its own bucket, its node, the
       port, a pause, a disable, its dequeue in flight) crossed with six bins
       of the head's wait, 42 bins
   * - ``commit_cg``
     - at each host op
     - target, opcode (commit, commit with refill, read) and the target's
       state (idle, head waiting, in service, in debt), 36 bins
   * - ``pause_cg``
     - when a pause falls
     - four length bins crossed with whether a dequeue was selected in its
       first cycle, 8 bins, and whether a command was waiting

The checkers also carry cover properties: ``c_forced_grant``,
``c_grant_in_pause`` and ``c_selection_after_grant`` in the selector's, and
``c_duplicate``, ``c_out_of_range`` and ``c_back_to_back_set`` in the head
intake's. Their hits are not collected yet.

Not yet covered
---------------

- Line and branch coverage of the shaper is not measured, and no coverage run
  includes it.
- There are no formal proofs of the shaper. The lateness bound and the
  forwarding are checked in simulation only.
- The shaper has no mutant rows yet.
- The directed tests above have not run in ``make test``.
- The reference build runs ``smoke`` only.
- Saturation of ``DUPLICATE_COUNT`` and ``RANGE_COUNT`` at 2^32 - 1 is not
  reached, so their saturation assertions have not fired on a real case.
- The counts are compared only once no illegal head has been offered for 16
  cycles, so a head counted in the cycle a clear takes effect is not checked.
- The ok flag in ``READ_FLAGS`` of a queue or node is checked one way. It
  must not be set while the bucket is in debt, but a clear flag is checked
  only through the calendar flag, as above. The head and in-flight flags are
  left unchecked near a selection or a dequeue of the queue.
- The known-value assertions of ``jt_shp_top_checker`` (``a_flags_known``,
  ``a_op_known``, ``a_writeback_known``, ``a_release_known``,
  ``a_host_known``, ``a_dequeue_known``) can fail only in a four-state run,
  and the test list has none.
- Covergroup bins and cover properties have no goal yet.
