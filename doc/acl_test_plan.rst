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
  edit's last write (or its single cut) on.
- The firmware model builds a tree for each list by choosing cut bits one at
  a time, splits full buckets, sends rules that would be copied into too many
  buckets to the spill, and allocates level entries, rows, spill entries and
  rule IDs from free lists. It makes every edit in the specification's write
  order, and before an edit reaches the design it walks its own image and
  checks the visible-set invariant against the rule model.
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
- Readback data is compared with the table model's entry.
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
   * - Reset in mid-traffic and mid-command, a key and an access in the
       first cycle after reset
     - ``reset_traffic``, ``reset_mid``, ``first_cycle``
   * - A four-state start with unwritten memories
     - ``four_state``, ``first_cycle``, ``reset_mid``, ``edit_random``,
       ``row_reuse`` (``+FOUR_STATE``)
   * - Every kind of edit, checked after every write
     - ``edit_exhaustive``
   * - Edits under traffic, checked by both models
     - ``edit_random``
   * - Whole-list swaps with spill changes as one cut
     - ``swap_spill``
   * - Reuse of a freed row with fewer ways
     - ``row_reuse``
   * - Capacity of the reference build for sets of 1,000, 4,000 and 8,000
       rules, and a 1,000-rule load into the design under traffic
     - ``capacity``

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
command's flight by its offset from the slot (``hold_cg``). The ACL has no
coverage run yet.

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

Mutants
-------

Rows M63 to M94 of the mutant table, less M91, are the ACL's: 31 one-line
faults drawn across its units, about half in control logic. ``make mutants``
kills 30 of them. M78 is waived, with its reason in the mutant notes.
