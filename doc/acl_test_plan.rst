Jesolo-TCM ACL lookup test plan
===============================

The ACL lookup is verified at the top level against two models written from
the interface specification, with unit testbenches for the two hardest units
and a bound checker on every unit. Test names below are those of
``dv/acl/tests.list``. The builds are the small build (4 lists, two levels of
16 entries, four ways of 8 rows, 64 rule IDs, 4 spill entries, memories in
flops), the reduced build (16 lists, four levels of 512, 8 ways of 256 rows,
1,024 rule IDs, 16 spill entries, memories on macros) and the reference build.

Models
------

- The table model keeps an image of every table, with each bit known or
  unknown, and applies commands and lookups one at a time in slot order. A
  command's slot comes from the ports: the first idle slot from the first
  cycle its write response is offered. The walk follows the specification's
  lookup section, so every result is compared bit for bit (hit, rule ID,
  result word, error, tag). A lookup that meets an unknown field gets an
  unknown expectation, counted and printed; only the four-state tests meet
  them.
- The rule model holds each list as its ranked rules and finds the best
  match by linear search. During an edit it holds the old and the new list
  and requires every result to be the old or the new best, with each key
  value changing from old to new at most once, and the new best from the
  edit's last write (or its single cut) on. In the edits under traffic it
  takes each result's global default from the register model, and after a
  reset it starts again with every list disabled and no edit open.
- The firmware model builds a tree for each list, splits full buckets, sends
  rules that would be copied into too many buckets to the spill, and
  allocates level entries, rows, spill entries and rule IDs from free lists.
  A node's cut bits are first taken greedily, each the bit of least cost
  (twice the largest child plus the copies, a rule with a wildcard at a cut
  bit going to both sides), and the set is then improved by swapping each
  bit for any other that lowers the cost without a larger largest child. It
  makes every edit in the specification's write order, and before an edit
  reaches the design it walks its own image and checks the visible-set
  invariant against the rule model. After a reset a fresh firmware model
  loads every list again as a whole list.
- The rule-set generator makes access-list-like sets: address prefixes of
  mixed lengths, ports exact, ranged or any, and TCP, UDP, ICMP or any
  protocol. Keys are biased toward the rules under edit and toward bucket and
  cut boundaries.

Checks in every top-level test
------------------------------

- Every taken key gets exactly one result, in order, exactly 4 x ``LEVELS``
  + 15 unheld cycles later. The result ports are zero in every cycle without
  a result and in reset.
- Every AXI response is checked against the register rules, and every
  ``STATUS`` read against the command's acceptance, slot and completion edge.
- Readback data is compared with the table model's entry. ``READ0`` to
  ``READ7`` must hold the last completed read's entry up to the completion
  edge of the next read and that read's entry from the edge on.
- ``ERROR_COUNT`` is read and compared at the end.
- The longest wait of a command for its slot is measured, and a test fails
  if it exceeds 1,024 unheld cycles while the upstream keeps the idle-slot
  limit.

Tests by feature
----------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
   * - Reset values, ID, BUILD, access rules
     - ``registers``, ``command_errors``, ``refused_writes`` (every partial
       strobe on every writable register, with a count to lose)
   * - Commands on every table, readback, back to back, while one is in
       flight, SLVERR cases
     - ``commands``, ``command_errors``
   * - Random tables and keys at one key per clock, commands in idle slots
     - ``random``, ``smoke``
   * - Every node and leaf encoding, counts, positions, wrap, kind 3, a node
       left after the last level, a leaf at every level
     - ``encodings``, ``node_encodings``
   * - Way masks, all ways matching, equal priorities, a rule in spill and
       bucket, sizes beyond the build's rows, ways, spill entries and rule IDs
     - ``encodings``, ``bucket_cases``
   * - Out-of-range lists and the error count, its clear and saturation
     - ``out_of_range``
   * - Disabled lists and the global default's timing
     - ``disabled_list``
   * - Holds at random and in every cycle of a command's flight
     - ``holds``, ``hold_flight``
   * - ``STATUS`` in every cycle of a command's flight, for reads and writes
       of every table, idle and under traffic, with a hold at each cycle of
       the flight, over the pending cycles and at random, the readback
       words right after ``STATUS`` shows a read done and across its
       completion edge, and a command write that waited, accepted at the
       edge after the completion
     - ``status_every_cycle``
   * - Reset in mid-traffic and mid-command, a key and an access in the
       first cycle after reset
     - ``reset_traffic``, ``reset_mid``, ``first_cycle``
   * - Reset in every unheld cycle of a write's flight on every table, from
       the slot to the cycle after the write cycle, and in and after a hold
       of the write cycle, with the written entry, the entries its index
       reaches with one bits cleared and its neighbours read back
     - ``reset_write``
   * - A four-state start with unwritten memories
     - ``four_state``, ``first_cycle``, ``reset_mid``, ``reset_write``,
       ``edit_random``, ``row_reuse`` (``+FOUR_STATE``)
   * - Every kind of edit, checked after every write
     - ``edit_exhaustive``
   * - Edits under traffic, checked by both models
     - ``edit_random``
   * - Edits of the reference build at the 1-in-1,024 idle-slot limit
     - ``edit_random`` on the reference build
   * - A reset at a random point of an edit under traffic, after which every
       list is loaded again
     - ``edit_random`` (``+RESET_EVERY``)
   * - ``GLOBAL_DEFAULT`` writes between the writes of edits, with keys of
       disabled and out-of-range lists in flight across each change
     - ``edit_random`` (``+GLOBAL_GAP``, ``+DISABLED``)
   * - Whole-list swaps with spill changes as one cut
     - ``swap_spill``
   * - Reuse of a freed row with fewer ways
     - ``row_reuse``
   * - Every count of matching ways in a bucket row, from none to all
     - ``row_matches``
   * - Capacity of the reference build for sets of 1,000, 4,000 and 8,000
       rules, and a 1,000-rule load into the design under traffic
     - ``capacity``

``status_every_cycle`` reads ``STATUS`` back to back, which the host port
allows once in three cycles, since it raises ``RVALID`` at the edge after the
one that takes the address and ``ARREADY`` rises only at the edge that takes
the response. Each
case is therefore run again with the command one cycle later, until its runs
together have sampled every cycle from the one before acceptance to the one
after the first clear cycle (under traffic, where the wait for the slot
varies, the pending cycles need only the two around acceptance). Random
holds are run without that requirement.

The edit options of ``edit_random`` are these:

- ``+RESET_EVERY=n`` cuts one edit in n with a reset, up to three latencies
  after a random write of the edit is accepted. The writes after it are not
  sent, and every list is then loaded again as a whole list by a fresh
  firmware model, once a readback has shown each list disabled and each spill
  entry invalid. A list that no longer fits as a whole stays disabled and
  empty, and the run fails if more than one in ten do.
- ``+GLOBAL_GAP=n`` writes a new ``GLOBAL_DEFAULT`` about every n cycles,
  before the next write of the edit under way, and ``+DISABLED=p`` sends p
  percent of the keys to lists that were never loaded. The run fails unless
  keys of disabled and out-of-range lists (where the build has them) were in
  flight across a change.

A table's write cycle is the cycle closed by the write's completion edge, k
unheld cycles after the slot, with k as the Completion section of the
interface specification gives it. ``reset_write`` programs known contents
first, into every entry of the small build's tables and, in the reduced
build, into the root and spill tables whole and into the entries it reads
back in the others. It then writes the bitwise complement of one target
entry of each table and drops ``rst_n`` at the falling edge of one cycle of
the write's flight, after that cycle's inputs are driven. Keys flow
throughout, with random holds in every other case. After each reset the
target must read back as its old or its new entry in full, and as the new
one when the reset fell after the completion edge. The list enable and the
spill valid bit must be clear, the other spill fields of every entry kept,
and every other entry read back must match the table model. The lists are
then enabled again and probed. The run fails unless every planned reset was
placed, each table had one in its write cycle and in each hold variant, and
each table read back both sides at least once.

- A target index has ``+ONES=n`` one bits (9 by default) at random positions,
  and the entries read back after each reset are those reached by clearing
  any of them, the entries above and below, and those one zero bit above.
  With n at the index width they are the whole table.
- A table of at most ``+WHOLE_LIMIT=n`` entries (64 by default) is read back
  whole after each reset in its writes, with the highest legal index as the
  target.

Unit testbenches
----------------

- ``jt_acl_lvl`` runs five instances at once (levels of 16, 512 and 4,096
  entries, roots of 4 and 256 lists) with entries written by command and
  lookups under holds and a reset, and compares every output slot, walk,
  spill mask and completion with a gather of its own. It fails if a case it
  needs never occurs: counts of zero and above eight, positions beyond the
  key, a wrapping child, leaves, empty and kind 3 entries, disabled and
  out-of-range lists, a hold while read data is due.
- ``jt_acl_bkt`` runs three bucket units (8 ways of 32 rows on macros, 4 of
  8 and 2 of 16 in flops) and three spill tables (32, 16 and 4 entries) with
  its own match and ranking, and compares every candidate and completion in
  every cycle, held cycles included.

Covergroups
-----------

The testbench samples entry kind by level and leaf depth (``walk_cg``), the
gather count from 0 to above 8 (``gather_cg``), matches per row from 0 to 8
and the winner (spill, tree, list default, global default) (``match_cg``),
command kind by table (``command_cg``), a command and a lookup on one entry at
slot distances 0 to 8 by table (``meeting_cg``), and a hold during a
command's flight by its offset from the slot, in eight bins of four cycles
(``hold_cg``). ``make coverage`` reports every bin of these covergroups and
every cover property of the checkers over the small and reduced builds, with
line and branch coverage of the ACL's RTL, as the coverage notes describe.
``row_matches`` sets every count of matching ways in a row, from none to all,
because random traffic reached some counts only by chance.

Bound checkers
--------------

Every unit has a checker bound to it: slots leave each unit exactly the
unit's number of unheld stages after they enter, memories are read and
written only at their home stage and never written under hold, completions
come once and only for the unit's table, the best-of-N output is the lowest
valid candidate, the registers' readies and in-flight entry follow their
rules, and at the top every taken key gets one result at the fixed latency
and no command slot carries a lookup.

Probe
-----

We planted 41 bugs, one at a time in copies of the RTL, across every unit
(deliberate test bugs, kept out of the tree). The list caught 38. Of the three
escapes, a partial-strobe write that cleared ``ERROR_COUNT`` was visible at
the ports and is now caught by ``refused_writes``. A completion not qualified
by the pending flag and the root's enable read one stage later cannot be seen
at the ports, by our reasoning, because no completion can come while a command
is pending and no write reaches an enable between S0 and S1. A child address
without its modulo and a way write repeated under a hold are caught by the
bound checkers only, because the memories truncate the address and the repeat
writes the same data.

A second probe delayed the completion of one table's write commands by one
unheld edge on its way into the registers, on root writes, spill writes and
result writes in turn (deliberate test bugs, applied to copies of the RTL
and kept out of the tree). The top checker does not see the delay, because it
watches the units' own completions. The list as it stood before
``status_every_cycle`` passed on all three, all 93 runs, because its
``STATUS`` reads fell two to four cycles apart and it did not time the
acceptance of a command write that waited. ``status_every_cycle`` fails on
each of them on the small, reduced and reference builds, on the sample of the
first cycle that should show the command done and on a command write that
waited for it. With root reads delayed as well, the earlier list failed in
11 of the first 47 runs (``commands``, ``random``, ``four_state``,
``command_errors``, ``hold_flight``, ``reset_mid``), on ``STATUS`` reads
after a root read.

Mutants
-------

Rows M63 to M94 of the mutant table, less M91, are the ACL's: 31 one-line
faults drawn across its units, about half in control logic. ``make mutants``
kills 30 of them. M78 is waived, with its reason in the mutant notes.
