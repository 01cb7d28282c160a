Jesolo-TCM microarchitecture
============================

The block is a fixed pipeline of 14 registers, R0 to R13. R0 samples the
descriptor ports and R13 drives the verdict ports. Stage k is the logic that
loads Rk. Every pipeline register, table and history register loads only in a
cycle where ``down_tcm_hold`` is low, so an op in Rk moves to Rk+1 in each
unheld cycle. A unit that takes a pulse or a register value from another unit
samples it only in unheld cycles, so it sees every op exactly once.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Work
   * - ``jt_top``
     - ports and unit instances
   * - ``jt_pkg``
     - widths, encodings and the structs between units
   * - ``jt_ing``
     - R0: descriptor or slot op, timestamp, range check, pre-color fold,
       slot arbitration. Stage 4: adjusted length and cost
   * - ``jt_mem``
     - profile, state and counter memories, their read pipelines and the init
       pass
   * - ``jt_haz``
     - op carrier R1 to R3, in-flight table, stage-1 match, source time, base
       state in R8
   * - ``jt_acc``
     - op carrier R4 to R8, elapsed time, credits, loop terms
   * - ``jt_dec``
     - same-meter loop in stage 9, decision, debit, actions, verdict delay R10
       to R13
   * - ``jt_cnt``
     - counter read-modify-write R10 to R14 with forwarding, host readback
   * - ``jt_swp``
     - owed-sweep count and pointer
   * - ``jt_csr``
     - AXI4-Lite slave, registers, time base, commands, error count
   * - ``jt_ram_1rw``, ``jt_ram_1r1w``
     - RAM wrappers, flops up to 4,096 bits and ASAP7 macros above

Stage plan
----------

.. list-table::
   :header-rows: 1

   * - Register
     - Owner
     - Contents
   * - R0
     - ing
     - op (``op_t``), memory read address for profile and state
   * - R1 to R3
     - haz
     - op, match (nearest older state op of the same meter, distance 1 to 9)
   * - R3
     - mem
     - profile and state read data
   * - R4
     - ing, acc
     - adjusted length and cost, elapsed time
   * - R5, R6
     - acc
     - the two 32x18 products
   * - R7
     - acc
     - credits shifted and saturated
   * - R8
     - acc, haz
     - loop terms, base buckets
   * - R9
     - dec
     - result (``result_t``), the same-meter loop register
   * - R10 to R13
     - dec
     - verdict delay, action mapping
   * - R10 to R14
     - cnt
     - counter read address in R10, read data in R13, write in R14

Memory timing
-------------

A wrapper read issued from register k (the address comes from the outputs of
Rk) is captured by the macro at the edge that loads Rk+1, and its data is in a
register aligned with Rk+3. A write issued from register k lands at the edge
that loads Rk+1. Reads and writes happen only in unheld cycles, and the read
data of an op is held while the hold is high.

.. list-table::
   :header-rows: 1

   * - Access
     - Issued from
     - Data or effect
   * - profile read (packet, pass excluded, sweep, snapshot)
     - R0
     - R3
   * - profile write (commit op, from ``csr_new_profile``)
     - R0
     - the edge that loads R1
   * - state read (every state op)
     - R0
     - R3
   * - state write (``dec_mem_write_r9``, a copy of R9)
     - R9
     - the edge that loads R10
   * - counter read (packet and count ops)
     - R10
     - R13
   * - counter write
     - R14
     - the edge that loads R15

An op at distance d behind a state op of the same meter reads the state memory
at the edge where the older op moves from Rd to Rd+1. The older op writes at
the edge where it leaves R9. For d from 1 to 9 the read misses the write, and
at d = 9 they share an edge and the read returns the old word. The window for
counters is 1 to 4 by the same count.

The profile memory has one port. A commit op writes it in its own slot, so no
profile read meets a write, and the checker flags one if it happens. No op
reads or writes any memory while init runs, because metering is off and the
slot grants are stopped.

Memory macros
-------------

The wrappers keep an array of 4,096 bits or less in flops and build a larger
one from ASAP7 macros. The profile memory uses fakeram7_2048x39 (one port).
The state and counter memories use fakeregfile_64x64 (one read and one write
port), one macro per 64 words and 64 bits of word.

.. list-table::
   :header-rows: 1

   * - Memory
     - Word
     - Macros at 32,768 meters
     - Macros at 1,024 meters
   * - profile
     - 111 bits
     - 3 wide by 16 deep, 48
     - 3 wide by 1 deep, 3
   * - state
     - 152 bits
     - 3 wide by 512 deep, 1,536
     - 3 wide by 16 deep, 48
   * - counters
     - 216 bits
     - 4 wide by 512 deep, 2,048
     - 4 wide by 16 deep, 64

The banks are reduced in two registered levels. With b bank-address bits the
first level selects among 2^ceil(b/2) banks (32:1 at full size, 4:1 at 1,024
meters) and the second among the remaining groups (16:1 and 4:1), so the read
latency is the same at every size.

A macro's output is good only in the cycle after a read. It is unknown after a
cycle without enable, and for the one-port macro a write cycle loads it with
the old word of the written row. A hold can come between the read and the
first level, so every first-level group also registers its line at the edge
after the read, whatever the hold. The first level takes the macro output if
that edge is unheld and the registered line at a later unheld edge. The data
of a read is thus kept through any hold and any write, and the design relies
on nothing of the macro output past the cycle after an access. A one-bank
memory registers its line in the same way.

The first design used fakeregfile_128x64, with half the banks. Its LEF view
starts the M4 supply straps 24 nm past the end of the M4 pins, and the router
could not reach those pins without spacing faults. fakeregfile_64x64 leaves
72 nm there.
The cost is twice the macro count and a 32:1 first mux level at full size,
which synthesis still closes with margin (see the results notes, section Policer).

Forwarding
----------

``jt_haz`` keeps the meter, timestamp and state-op flag of the ops in R1 to R9.
In stage 1 it compares R0's meter against them and keeps the nearest match.

- The source time is the matched op's timestamp, or the update time from
  memory without a match. ``haz_acc_source_r3`` gives it in R3.
- In stage 8 (op in R7) the older op at distance d is in R(7+d). For d = 2 its
  result is in the dec register R9, and for d from 3 to 9 in the history
  registers that copy R9 as it moves on. Without a match the base is the memory
  word carried from R3. ``haz_dec_base_r8`` holds the chosen buckets.
- For d = 1 the older op is in R8 while the base is chosen, so
  ``haz_dec_loop_r8`` is set and ``jt_dec`` takes its own R9 as the base in
  stage 9.

``jt_cnt`` forwards counter rows the same way. In stage 14 (op in R13) the
older op at distance j from 1 to 4 is in R(13+j), that is the write register
R14 or one of three history registers behind it. The meters are compared in
stage 13 against the entries as they will stand in stage 14, so the base
select in stage 14 runs from flops.

Same-meter loop
---------------

``jt_acc`` forms in stage 8 every sum that does not involve the base buckets
(``loop_terms_t``). With base buckets c and x, ``jt_dec`` computes in stage 9
about nine sums in parallel, each of at most three inputs: c plus the cap
margin, c plus the credit, c plus the committed test term, x plus the excess
cap margin, x plus c plus the coupled cap margin, x plus the excess credit, x
plus c plus the coupled credit, x plus the excess test term and x plus c plus
the coupled test term. The new buckets and the color are then selected from the
sign bits. srTCM is run as RFC 4115 with a zero excess credit and coupling on.
A commit op puts its clamp values in place of the cost terms, so the clamp to
the new caps uses the same sums. With init the commit debits nothing and its full values are
the new caps, so every test sum is non-negative and selects them.

Slot ops and commands
---------------------

An idle slot is an unheld cycle in which no descriptor is taken. ``jt_ing``
grants it to the sweeper or the host, alternating when both ask, unless
``csr_ing_grant_stop`` is set. A grant is a one-cycle pulse in the cycle the
slot op is taken into R0. The requester drops or changes its request after the
grant. ``ing_csr_drained`` is high when no state or counter op is in R0 to
R14.

``jt_csr`` copies the staged profile, the meter and the options when it
accepts a command. A commit asks for a snapshot slot, captures the old profile
from ``dec_csr_profile_r9`` when that op leaves R9, and then asks for a commit
slot. The commit op writes ``csr_new_profile`` to the profile memory in stage
1, and ``jt_acc`` uses ``csr_acc_old_profile`` for its accrual and
``csr_new_profile`` for its clamp. Both stay stable until the commit op leaves
R9. Snapshot and commit results are taken from ``dec_csr_result_r9`` and
``dec_csr_profile_r9``, counter rows from ``cnt_csr_row`` when
``cnt_csr_valid`` is high. ``cnt_csr_valid`` is high in exactly one unheld
cycle per count op, the first with the op in R14, so ``jt_csr`` takes it
without looking at the hold.

Init
----

``jt_mem`` starts its init pass after reset, and on ``csr_mem_init_start``.
The pass writes one word of each memory per clock, whatever the hold, with
the update time taken from ``csr_mem_time``. ``mem_init_busy`` is high from
reset or the start pulse until the last word is written. ``jt_csr`` raises
``csr_mem_init_start`` only after it has stopped the grants and seen
``ing_csr_drained`` with metering off.

Checkers
--------

Each unit has a checker module ``jt_<unit>_checker`` with its concurrent
assertions, bound to the unit in ``rtl/bind/``. Checkers are not part of the
synthesized file lists.
