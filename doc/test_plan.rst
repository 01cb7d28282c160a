Jesolo-TCM test plan
====================

We verify the block against the interface specification with one
class-based testbench and three unit testbenches. The top-level testbench
drives descriptors, the hold and the host port, and its scoreboard compares
every verdict, every meter's state and every counter with a reference model
written from the specification. The unit testbenches of ``jt_haz``, ``jt_dec``
and ``jt_cnt`` check their unit against a model of their own. ``make test``
runs the test list in the simulator with assertions on, and ``make coverage``
runs most of it again under Verilator for line, branch and cover-point
figures (see the coverage README for the runs it takes and leaves out).

Test names below are those of the test list and of the host tests. A unit
testbench is named by its unit.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Feature (interface specification section)
     - Tests
     - Cover points
   * - Verdict 14 unheld cycles after its descriptor, in order, one per
       descriptor, outputs zero when idle (Descriptor and verdict timing)
     - ``smoke``, ``random``, ``same_meter``, ``distance``,
       ``worst_upstream``, ``full_size``
     - ``cover_verdict_held``, ``cover_hold_released``
   * - Hold freezes the packet path but not the time base, the sweeper or
       the host port (Descriptor and verdict timing)
     - ``random`` (four hold modes), ``same_meter``, ``wrap`` with 88% hold,
       ``jt_dec``
     - ``cover_verdict_held``, ``cover_loop_packet_held``,
       ``cover_hold_released``
   * - Idle-slot and hold limits of the neighbours (Traffic limits)
     - ``worst_upstream``, ``wrap``
     - ``cover_sweep_granted_over_host``, ``cover_host_granted_over_sweep``
   * - Time base, its wrap and its load (Time base)
     - ``wrap``, ``time_load``
     - ``cover_time_wrap``
   * - Pass ops with metering off or an index at or above ``METER_LIMIT``,
       and ``ERROR_COUNT`` (Ops)
     - ``random``, ``register_timing``, ``init_traffic``,
       ``error_saturate`` (from 2^32 - 5 to saturation and clear)
     - ``cover_out_of_range``
   * - Accrual in 2^-36 byte, caps and RFC 4115 coupling (Arithmetic,
       Accrual)
     - ``accuracy`` (16 rates on the small and the 1,024-meter build),
       ``model_check``, ``sweep_equivalence``, ``random``, ``jt_dec``
     - ``packet_cg.mode_cp``, ``cover_coupled_packet``
   * - Colors in color-blind and color-aware operation for the three modes
       (Decision)
     - ``smoke``, ``random``, ``distance``, ``jt_dec``
     - ``packet_cg.precolor_cp``, ``packet_cg.color_cp``,
       ``packet_cg.mode_precolor_color``
   * - A frame larger than both bursts (Decision)
     - ``big_frame``, ``jt_dec``
     - ``cover_frame_over_both_caps``
   * - Pass, remark and drop per color (Actions)
     - ``smoke``, ``random``
     - ``packet_cg.action_cp``, ``cover_verdict_dropped``
   * - Packets to one meter in consecutive cycles and at every distance in
       the state window (Where requests meet)
     - ``same_meter``, ``distance``, ``random``, ``jt_haz``, ``jt_dec``
     - ``packet_cg.distance_cp``, ``packet_cg.mode_distance``,
       ``cover_loop_packet``
   * - Counters, read and read-and-clear with no packet lost, and their wrap
       at 2^32 packets and 2^40 bytes (Counters)
     - ``commit_window``, ``random``, ``count_clear``, ``count_wrap``,
       ``jt_cnt``
     - ``cover_clear_after_packet``, ``cover_packet_after_clear``
   * - Register map and access rules (Register map, Access rules)
     - ``register_timing``, ``regs_access``, ``commands_refused``,
       ``host_concurrent`` (write address and data apart, ready held low,
       reads and writes offered together and while one is pending)
     - ``cover_write_refused``, ``cover_read_refused``,
       ``cover_write_read_same_cycle``
   * - Snapshot, commit, commit with init and counter read commands
       (Commands)
     - ``smoke``, ``random``, ``commit_staging``, ``host_under_traffic``
     - ``cover_commit_init``
   * - Commit of a meter with its packets in flight (Commit)
     - ``commit_window``, ``host_commit_window``
     - ``cover_loop_commit``
   * - Init after reset and on command under traffic (Init)
     - ``init_traffic``, ``init_under_traffic``, ``reset_traffic``
     - ``cover_init_under_traffic``
   * - Sweeper, its interval, its share of idle slots and ``LATE`` (Sweeper)
     - ``sweep_equivalence``, ``wrap``, ``worst_upstream``, ``late_race``
       (a ``LATE`` clear in the cycle of a late refresh)
     - ``cover_sweep_granted_over_host``, ``cover_host_granted_over_sweep``,
       ``cover_late``
   * - Every feature at once: traffic, the hold modes, commits, snapshots,
       counter reads and clears, limit and interval changes, enable and
       init, time loads, resets and overlapping host accesses
     - ``soak`` (500 rounds of actions drawn from the seed)
     - none of its own
   * - Reset under traffic, and an access offered in the first cycle after
       it and taken in the second (Reset)
     - ``reset_traffic``, ``reset_mid_traffic``, ``soak``, and the ready
       assertions of the host interface and the bound checker in every test
     - ``cover_reset_under_traffic``, ``cover_reset_with_verdict``

Cover points
------------

The covergroup ``packet_cg`` of the testbench samples every metered packet
at its verdict. Every bin must be hit.

.. list-table::
   :header-rows: 1

   * - Coverpoint or cross
     - Bins
   * - ``mode_cp``
     - srTCM, trTCM, RFC 4115
   * - ``precolor_cp``
     - pre-color 0 to 3
   * - ``color_cp``
     - the meter's color, green, yellow and red
   * - ``action_cp``
     - the action of that color, pass, remark and drop
   * - ``distance_cp``
     - 0 (no packet of the meter among the last nine taken) and 1 to 9
   * - ``mode_precolor_color``
     - every mode, pre-color and color, 36 bins
   * - ``mode_distance``
     - every mode and distance, 30 bins

The cover properties are bound into ``jt_top`` in the coverage build. Each
must be hit at least once.

.. list-table::
   :header-rows: 1

   * - Cover property
     - Hit when
   * - ``cover_verdict_held``
     - a verdict is offered while the hold is high
   * - ``cover_verdict_dropped``
     - a verdict carries the drop flag
   * - ``cover_hold_released``
     - the hold is high for 8 cycles and then released
   * - ``cover_loop_packet``
     - a packet takes its base from the same-meter loop
   * - ``cover_loop_packet_held``
     - as ``cover_loop_packet`` with the hold high
   * - ``cover_loop_commit``
     - a commit takes its base from the same-meter loop
   * - ``cover_commit_init``
     - a commit with init reaches the decision stage
   * - ``cover_frame_over_both_caps``
     - a packet costs more than both caps
   * - ``cover_coupled_packet``
     - a packet of a coupled RFC 4115 meter reaches the decision stage
   * - ``cover_late``
     - a state op reports an elapsed time of 2^(T-1) or more
   * - ``cover_time_wrap``
     - the time base wraps from 2^T - 1 to 0
   * - ``cover_clear_after_packet``
     - a count op with clear follows a packet of the same meter by one cycle
       at the counters
   * - ``cover_packet_after_clear``
     - a packet follows a count op with clear of the same meter by one cycle
   * - ``cover_sweep_granted_over_host``
     - an idle slot goes to the sweeper while a host op waits
   * - ``cover_host_granted_over_sweep``
     - an idle slot goes to a host op while the sweeper waits
   * - ``cover_out_of_range``
     - a descriptor is counted in ``ERROR_COUNT``
   * - ``cover_init_under_traffic``
     - a descriptor is taken while init runs
   * - ``cover_write_refused``
     - a write response is SLVERR
   * - ``cover_read_refused``
     - a read response is SLVERR
   * - ``cover_write_read_same_cycle``
     - a write response and a read response are raised in the same cycle
   * - ``cover_reset_under_traffic``
     - reset is asserted in the cycle after a descriptor was offered
   * - ``cover_reset_with_verdict``
     - reset is asserted in the cycle after a verdict was offered

Open points
-----------

- The entries on the full build (``full_size``, ``regs_access`` and
  ``host_under_traffic``) run only in ``make test``, so the full build has no
  coverage figures.
- ``count_wrap`` preloads counter rows through a backdoor that exists only in
  the small and 1,024-meter builds. The bound checker's own copy of each row
  is loaded at the same point by forcing its load inputs for one clock.
- ``error_saturate`` forces ``ERROR_COUNT`` to 2^32 - 5 for one clock, and the
  checker's step assertion is stopped for those two clocks. Under Verilator
  the stop acts on every assertion.
- The accuracy runs take the end points of their interval from
  ``COMMAND_TIME``, which the scoreboard bounds by the command cycles, so the
  interval is not timed by the testbench alone.
- The specification does not give the cycle in which a late refresh first
  shows in ``STATUS``. ``late_race`` measures it with reads on each trial,
  fails if it moves between trials, and aims its clears around it.
- ``soak`` does not score the packets whose verdicts a reset drops, and its
  overlapping host accesses leave out commands and ``LATE`` clears, which
  cannot be scored while other accesses are in flight.
