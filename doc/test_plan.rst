Jesolo-TCM test plan
====================

We verify the block against the interface specification with one
class-based testbench and six unit testbenches. The top-level testbench
drives descriptors, the hold and the host port, and its scoreboard compares
every verdict, every meter's state and every counter with a reference model
written from the specification. The unit testbenches of ``jt_haz``, ``jt_dec``
and ``jt_cnt`` check their unit against a model of their own, and those of
the RAM wrappers are described below. ``make test`` runs the test list in
the simulator with assertions on, and ``make coverage`` runs most of it again
under Verilator for line, branch and cover-point figures (see the coverage
README for the runs it takes and leaves out).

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

RAM wrapper testbenches
-----------------------

The unit testbenches ``jt_ram_1rw``, ``jt_ram_1r1w`` and ``jt_shp_ram_fast``
check the RAM wrappers against an array model of their own, written from the
wrappers' port descriptions. Each one instantiates its wrapper at several
sizes, so the flop form and every macro arrangement run side by side in one
simulation. The macros run on the project's simulation models, whose read
output is unknown after every cycle without a read and, for the one-port
macro, shows the old word of the written row after a write.

The model scores ``read_data`` as follows:

- ``jt_ram_1rw`` and ``jt_ram_1r1w``: at the third unheld edge counted from
  the read edge, ``read_data`` must equal the word the address held at the
  read edge. At every held edge it must keep its value. A read is taken only
  at an unheld edge, and a write at any edge. In ``jt_ram_1rw`` a write takes
  the port and a read of the same cycle is lost. In ``jt_ram_1r1w`` a read and
  a write of one address at one edge return the old word.
- ``jt_shp_ram_fast``: after every read edge ``read_data`` must equal the word
  before that edge's write, and it must keep its value until the next read.
  Writes change only the bits set in ``write_mask``.
- Every comparison uses ``!==``, so an unknown bit fails. Bits not written
  since the start are not compared.
- A reset drops the reads in flight, which are not scored. We take the array
  to keep its contents across a reset, as the interface specification states
  for the memories (Reset).

Each bench runs the same phases on every size:

- Every address is written, then read back to back, then read from the top
  under random holds (with writes of the neighboring addresses in
  ``jt_ram_1r1w`` and ``jt_shp_ram_fast``).
- A sweep takes every hold length from 0 to 6 cycles before the second
  unheld edge and, independently, before the take, with 0 to 4 held cycles
  after the take (245 cases). The cycles after the read (and in
  ``jt_ram_1r1w`` the read cycle too) carry writes of one of five patterns:
  none, the read address, another row of the same bank, another bank, or a
  mix. The second edge and the take edge often carry the next read.
  ``jt_shp_ram_fast`` instead sweeps 0 to 6 cycles between reads under seven
  write patterns, which add partial masks and another entry of the same macro
  row (196 cases).
- 200 cases put a read and a write in one cycle, followed by reads of the
  addresses involved.
- Random traffic runs in spells of 400 cycles, each with a hold rate of 0,
  10, 30, 60 or 90%, drawn read and write rates, and either a few hot
  addresses (bank edges among them) or the whole range. ``+CYCLES`` sets its
  length (20,000 by default).
- Eight resets are asserted with reads in flight, each followed by an access
  in the first cycle after the reset.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Flop sizes
     - Macro sizes (depth x width)
   * - ``jt_ram_1rw``
     - 64x39, 105x39
     - 2048x39 (one macro), 2048x78 (two columns), 128x40 (two columns of a
       partly used bank), 8192x39 (four banks), 6144x40 (three banks of two
       columns), 3000x20 (two banks, the second partly used)
   * - ``jt_ram_1r1w``
     - 32x64, 64x64
     - 64x74 (two columns), 256x64 (four banks), 100x50 (two banks, the
       second partly used), 1024x100 (16 banks of two columns), 200x130 (four
       banks of three columns, the last bank partly used)
   * - ``jt_shp_ram_fast``
     - 64x16, 256x16
     - 1024x7 (eight entries a row, two macros), 512x13 (four a row, two
       macros), 2048x11 (four a row, eight macros), 256x24 (two a row, two
       macros), 128x64 (one a row, two macros), 200x40 (one a row, four
       macros, the last partly used)

Note that ``fakeregfile_64x64`` holds exactly 4,096 bits, so no size above
the flop limit fits in one macro of the one-read one-write wrappers.

The test list runs each bench on seeds 1 and 2, on seed 3 with 200,000
random cycles, and on seed 11 from an unknown start (``+FOUR_STATE``). A
bench prints ``<test>: PASSED`` at the end. It fails on any error, on a size
that scored fewer than 1,000 reads, and at its cycle watchdog.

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
