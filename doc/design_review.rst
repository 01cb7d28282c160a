Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second reading of the plan added two more cases (S1 and S2), and the
change of the register-file macro was reviewed the same way (M1 to M3). Each
finding below has its failing case, the fix now in the design and the test or
run that covers it. Test names are those of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case in the plan
     - Severity
     - Fix
     - Covered by
   * - R1
     - Init on command while ops are in flight. Metering is switched off under
       traffic and init is written two cycles later. Init clears a word, then
       an older packet writes its old buckets and counter row over it, and the
       write ports see two writers in one cycle.
     - high
     - Init on command stops the slot grants and waits until no state or
       counter op is left in R0 to R14 before it takes the ports.
     - ``init_under_traffic``, and the memory checker's assertion that no op
       write lands while init runs
   * - R2
     - At the slowest legal sweep interval, with the hold high 3 cycles in 4,
       a meter is revisited only after 2^32 clocks, so its elapsed time
       aliases to nearly zero. With a sweep enable left clear the same
       happens to any idle meter.
     - high
     - The sweep timer counts clocks, the limit is 2^(T-3)/N - 2G, the sweep
       enable is gone, the hold limit is stated, and a sticky ``LATE`` bit
       flags any elapsed time of 2^(T-1) or more.
     - ``wrap`` (small build, 75% hold), ``worst_upstream``
   * - R3
     - The slowest legal sweep could not be simulated or proved, because the
       revisit was 2^30 cycles at every size and the limit formula went
       negative for a small formal instance.
     - high
     - The limit is derived from N, T and G in one place, and a small build
       (N = 16, T = 20, G = 16) runs the wrap case in a few hundred thousand
       cycles.
     - ``wrap``
   * - R4
     - The required runs did not fit the CI budget. Sixteen 2,000,000-cycle
       runs with a randomize() call per cycle take about an hour.
     - high
     - Most top-level runs use a small table, stimulus is drawn with
       $urandom, and the sixteen accuracy runs are parallel jobs.
     - ``accuracy`` (16 runs in ``make test``)
   * - R5
     - A 16 MiB burst cannot be written. A 24-bit field holds at most
       2^24 - 1, and 2^24 would become a cap of zero.
     - low
     - The limit is 2^24 - 1 bytes and a larger value is refused with SLVERR.
     - ``regs_access``
   * - R6
     - The hold reaches about 12,000 flop enables and 3,600 macro enables at
       full size, which needs 0.6 to 0.8 ns of buffering.
     - low
     - The constraints give the hold input a delay that leaves that margin.
     - ``make synth``
   * - S1
     - The host stages a profile for meter 7 and commits, then stages meter 8
       while the commit still waits for its slot. The commit writes meter 7
       with a mix of both profiles. A hold between the profile write and the
       clamp lets the host change the caps under the clamp as well.
     - high
     - The commit copies the staged profile, meter and option into private
       registers when the command is accepted, and uses only that copy.
     - ``commit_staging``
   * - S2
     - With the hold in long bursts (14,300 running clocks, then 128,000 held)
       the sweep timer expires during the hold and a single pending request
       serves only one meter per period. The revisit grows to 4.66e9 clocks
       while each elapsed time still reads below 2^31, so ``LATE`` stays
       clear.
     - high
     - The sweeper counts owed sweeps (up to N) and asks for every idle slot
       while one is owed. The hold limit is stated over windows of 2^(T-2)
       clocks, and the revisit bound becomes N x I + 2^(T-2) clocks, below
       2^(T-1).
     - ``wrap`` with holds in bursts (7,000 running and 58,600 held clocks in
       the small build). With the owed count cut to one sweep, that run ends
       with ``LATE`` set, and the sweep-bound assertion fires.
   * - M1
     - With fakeregfile_64x64 each write-data bit of the counter memory drives
       16 macro pins at 1,024 meters (512 at full size) from the init select in
       front of the wrapper. The macro views give their inputs no transition
       limit, so repair left those nets slow, and hold buffers placed on them
       later broke their own input limit (3 slew violations, 338 to 357 ps
       against 320 ps).
     - medium
     - The constraints set the cell library's 320 ps transition limit on the
       whole design, and repair aims 20% below it.
     - ``make pnr`` (no slew violation)
   * - M2
     - The hold budget counted 3,600 macro enables at full size. With twice
       the banks it is about 7,200 macro enable pins and 14,000 flops, and the
       synthesis slack of the hold path fell from +469.5 ps to +274.3 ps. At
       1,024 meters the routed hold path lost about 300 ps against synthesis,
       so the full-size figure may not survive layout.
     - medium
     - The constraints state the new fan-out. The layout at 1,024 meters times
       the hold input to every flop and macro pin. The full size is not laid
       out, which stays in the known issues.
     - ``make pnr``, ``make synth``
   * - M3
     - Every ``wmask_in`` pin is tied high by its own tie cell, 7,168 at 1,024
       meters and about 229,000 at full size.
     - low
     - None at 1,024 meters, where the cells fit. A full-size layout would
       drive the masks from a few buffered constants.
     - ``make pnr``

Cases that the reviewers worked through and found sound: the stage numbering
and the 14-register latency, the hazard window of nine state ops (distance 9
meets the read on the same edge), base selection by distance, the source time
taken from the same op as the buckets, bubbles and pass ops in the window,
counter forwarding over four ops, memory port use per op, the three modes
against their RFCs, the split-accrual argument for sweeps, saturation at
2^61 - 1, the nine-adder loop, the two-stage multiply, the macro counts, a
commit with packets ahead and behind it in the window, a hold in mid-loop, and
a reset in mid-traffic.

Changes to the plan
-------------------

- The sweeper keeps a count of owed sweeps instead of a single request (S2).
  The plan's revisit figure assumed that holds are spread evenly, which the
  traffic limits did not promise.
- The hold limit is stated per window of 2^(T-2) clocks, because a bare
  percentage allows all holds to fall into the slot waits.
- A commit works from a private copy of the staged profile (S1).
- Init writes each update time as the time base at the moment of the write,
  so that a meter cleared by init does not raise ``LATE`` at its first sweep.
- The state and counter memories use fakeregfile_64x64 instead of
  fakeregfile_128x64, whose supply straps sit too close to its pins for the
  router (M1 to M3). The bank count doubles at every size.

Egress shaper
-------------

The shaper plan was reviewed the same way, by one reviewer who had no part in
it and worked ordinary traffic, limits, mode changes and the budgets through
it. Test names are those of ``dv/shaper/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case in the plan
     - Severity
     - Fix
     - Covered by
   * - H1
     - A queue write-back never cleared ok. A commit of queue q without refill
       takes a slot, q's head arrives and q is selected before the commit
       writes back. The commit finds q due and sets ok, and the dequeue then
       writes back in debt but leaves ok set, so q's next head leaves in debt.
     - high
     - Every queue write-back sets ok when the new TAT is due and clears it
       otherwise, for commits and dequeues alike. The in-flight flag keeps q
       out of selection until its own dequeue writes back.
     - ``h1_commit_dequeue`` (commit 1 to 8 cycles before and after a
       selection of the same queue, every dequeue checked for eligibility)
   * - H2
     - The calendar's re-check raced write-backs of the same entity. A
       write-back finds node n in debt and skips the insert because n has an
       entry, while the walker reads the entry's old, due wake and sets ok:
       n is in debt with ok set and no entry. In the other order n and its
       queues hang.
     - high
     - A walker compares its entity with every write-back between its wake
       read and its decision and uses the newest wake. A write-back in the
       decision cycle counts as newest and overrides the in-flight drop. The
       top-level checker asserts that every enabled entity with ok clear is in
       flight or has a calendar entry, and the calendar checker tracks every
       entry's one place.
     - ``h2_walk_race``, the calendar unit testbench (second write-back at
       offsets -4 to +10 around the walk, with and without a commit), the
       checkers in every test, the proof ``cal_lists`` (``make formal``)
   * - H3
     - Far entries counted from the time base re-entered a late walker's
       backlog, and one walk per clock had no margin over one insert per clock.
       With slow queues parked beyond the wheel and fast queues at one dequeue
       per clock, the backlog settled near 10,000 clocks.
     - high
     - Far entries are placed relative to the walker's slot, each calendar
       walks two lists per slot at one entity per clock each, and the
       specification states the lateness bound 64 + 2E + E/16 clocks.
     - ``h3_calendar_load`` (small and 1,024-queue builds, measured lateness
       against the bound), the calendar checker's release bound in every test,
       the proofs ``cal_lag``, ``cal_wait`` and ``cal_lateness`` at four
       entities (``make formal``)
   * - H4
     - With enables only in the profile memory, a commit that disables node n
       clears ok late, and write-backs of n's queues selected in between set
       it again, so n's queues go on being dequeued.
     - high
     - Each queue and node has an enable flop, written at the edge that ends
       the commit's slot and used by the selector and the walkers.
     - ``h4_disable``
   * - H5
     - Head cleared at selection, so a duplicate head between the selection
       and the dequeue was taken and rewrote the length before the op read it.
     - medium
     - The head flag clears in the cycle the dequeue is on the port, and the
       in-flight flag keeps the queue out of selection until then.
     - ``h5_duplicate_window``
   * - C1
     - Found in a review of the integrated RTL. A walker's re-insert took the
       insert port only in a cycle without a write-back insert. With 63 fast
       queues backlogged and one slow queue parked beyond the wheel, the
       walkers kept releasing fast queues whose dequeues came back as
       write-back inserts every cycle, and the slow queue was released
       160,314 clocks after its wake against a bound of 196.
     - high
     - Both walkers stop visiting in a cycle in which a re-insert waits and a
       write-back insert takes the port, so releases stop and the port comes
       free. The calendar checker bounds the wait of every re-insert.
     - ``far_entries`` (small and 1,024-queue builds), ``calendar_stress``,
       the calendar unit testbench's flood phase, the proof ``cal_wait``
   * - P1
     - Found while closing the block. A refill that moves a TAT earlier leaves
       the entity's one calendar entry where it was, up to one span ahead. A
       queue parked beyond the wheel at 8 kb/s and refilled with a faster
       profile is dequeued at once, goes into debt, and then waits for the
       old entry, far past its new wake.
     - medium
     - None in the RTL, because a second entry or list surgery would cost a
       free list or a search. The specification bounds such a wake at one
       calendar span plus L max (32 S + L max, 139,584 clocks at 4,096
       queues).
     - ``refill_parked`` on all three builds (130,960 clocks at 4,096 queues
       with the old entry one span ahead), the calendar checker's
       ``a_entry_turn``, the proof ``cal_refill``
   * - P2
     - Found while closing the block. Three mutant rows of the shaper (M47,
       M54, M62) survived and were waived as equivalent by argument, one more
       than the two waivers the requirements allow.
     - low
     - Each row is proved equivalent by a miter in SymbiYosys (M47 with the
       host registers and the init pass, M62 with a helper invariant on the
       two counts) or by eqy (M54), so none is waived.
     - ``make mutants-equiv``
   * - P3
     - Found while closing the block. The layout was planned at a reduced size
       under 40,000 cells, but no build of the shaper comes under it. Below
       1,024 queues the node and calendar memories fall under the macro
       threshold and become flops with wide read muxes (71,200 cells at 64
       queues, 108,053 at 512).
     - low
     - The whole block is laid out at the plan's 1,024 queues (141,220 cells
       in synthesis), which also times the paths between the units.
     - ``make pnr-shp``

Cases the reviewer worked through and found sound: the time form of the bucket
against the token bucket it stands for, the widths from 8 kb/s to 200 Gb/s,
the 44-bit tolerance, the exact 88-bit TATs, the 64-bit time base without a
sweeper, D = 7 and reselection eight cycles after selection, back-to-back node
dequeues with forwarding, the node and port loops, the pointer loop, the
memory port use, the node round robin, pause, the host slot rule, and reset
with init.

Changes to the shaper plan
--------------------------

- TATs are signed, so that a refill before the time base reaches the
  tolerance stays exact.
- The calendar flag and the wake-time memory live in the calendar, which owns
  the lists and is their only reader, rather than in the selector and the
  memory unit. The wake-time memory holds the whole 64-bit wake.
- A walker's re-insert can stop both walkers (C1), which the plan's re-insert
  queue left out.
- Because an entity keeps its one entry, a refill that moves a TAT earlier can
  leave the entry far ahead of the next wake. The specification allows one
  calendar span more lateness until that entry comes up, rather than a second
  entry or list surgery.

ACL lookup
----------

The ACL plan was reviewed the same way, by one reviewer who had no part in it,
hunting faults in ordinary operation, at limits, errors and mode changes, and
against the budgets. Once the RTL was integrated, a second reviewer who had
not worked on it read it against the specification and ran a random bench of
its own against all three builds and four other parameter sets (A6 to A8).
A9 came from a later reading of the table write path against the Reset
section of the specification.
Test names are those of ``dv/acl/tests.list``, and of ``dv/tests.list`` for
the wrapper benches.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The adds and deletes of one edit had no order between them. The list
       {R (priority 10, ID 5), B (20, ID 7)} becomes {S (15, ID 5), B} and key
       K matches all three. With the ID reused, firmware invalidates R, writes
       result 5 and then S, and K returns B in between, neither the old best
       (R) nor the new one (S). A single delete fails too when the deleted
       rule shadows a narrower one that is not yet in the bucket.
     - high
     - One order for every edit, stated in the specification's Programming
       section: result words of new IDs, adds best first (copies of surviving
       rules that become a best match included), removes worst first. A freed
       ID is reused only in a later edit. A cut makes live the visible sets of
       its point in the order.
     - ``edit_exhaustive`` (every kind of edit on small cases, every key
       checked after every write), ``edit_random`` (edits under full traffic,
       old or new best and one change per key)
   * - A2
     - A whole-list swap was not a single cut when the spill changed, because
       spill entries named their list. Writing the new spill rule before the
       root gives a key of the old list the new spill rule, and the other
       order gives a key of the new list the old default.
     - high
     - The root entry carries the list's spill mask, so one root write
       switches the tree, the default, the spill set and the enable together.
     - ``swap_spill``
   * - A3
     - Stale ways of a reused bucket row took part in the match. A freed row
       of eight valid rules of list 3 is reused by a list 7 leaf with three
       ways written, and a list 7 key matches one of list 3's stale rules.
       After power-up random valid bits do the same.
     - high
     - A leaf carries a way mask, and only valid ways in the mask match.
       Firmware writes every way in the mask before the leaf goes live.
     - ``row_reuse``, ``bucket_cases`` (empty way mask, mask bits beyond the
       build's ways), ``four_state`` (unwritten memories)
   * - A4
     - The global default result had no reset value, so the first keys after
       reset, whose lists are all disabled, got an unknown result.
     - medium
     - ``GLOBAL_DEFAULT`` resets to zero, stated in the register table.
     - ``first_cycle`` (a key in the first cycle after reset, also from a
       four-state start), ``four_state``, and at gate level ``smoke`` and
       ``four_state`` on the synthesized and routed netlists of the reduced
       build from X (``make pnr-acl``), whose netlist shell requires every
       control output and the first result after reset known. A planted
       unreset default on a copy of the RTL passed ``smoke`` and failed
       ``four_state`` there, which is why both run.
   * - A5
     - Readback data could arrive after status showed the command done: with
       the hold raised between the home stage and the capture, firmware saw
       the command complete and read the previous data.
     - medium
     - A read stays in flight until its data is in the readback registers.
       The specification states the completion edge of every command.
     - ``hold_flight`` (the hold in every cycle from the slot to the capture,
       STATUS and READ0 to READ7 read back to back), the exact ``STATUS``
       check of the testbench in every test
   * - A6
     - The RAM wrappers took a macro's read word at the next unheld edge,
       which a hold can put several cycles after the read, and a write could
       take a one-port macro in between. A macro that behaves as its platform
       model says drives its output unknown in every cycle without enable and
       loads it with the row's old word on a write. With such a model the
       reduced ACL build gave 8,966 wrong results in a bench with holds, and
       the policer's 1,024-meter tests and the shaper's calendar bench failed
       in the same way.
     - high (data corruption on a macro that behaves as its model says, in
       all three blocks)
     - Every wrapper registers the macro's word at the edge after the read,
       whatever the hold, and its next stage takes the macro output at an
       unheld edge right after the read and the registered word at a later
       one. The read latency and the stage maps do not change. The project's
       macro models now behave at their outputs as the platform's do, so
       every test runs against the less kind macro.
     - Unit testbenches ``jt_ram_1rw``, ``jt_ram_1r1w`` and
       ``jt_shp_ram_fast`` (holds at every distance from the read to the take,
       writes between them, flop and macro forms, one bank and several), which
       fail on the old wrappers; ``holds``, ``hold_flight`` and ``reset_mid``
       on the reduced build and every test of the three blocks with the new
       models; the gate-level runs of ``make pnr``, ``make pnr-shp`` and
       ``make pnr-acl``
   * - A7
     - The bound checkers compared held outputs and readback words with
       ``==``, so an unknown word from an unwritten entry, held unchanged,
       fired an assertion in a four-state start.
     - low
     - The compares take unknown bits as they are (``===``).
     - ``four_state``, ``first_cycle`` and ``reset_mid`` with a four-state
       start
   * - A8
     - The specification gave no completion time, so a command write that
       waited for ``CMD_BUSY`` could be answered arbitrarily late and still
       pass.
     - low
     - The Completion section gives the edge at which each command
       completes, and the testbench checks ``CMD_PENDING`` and ``CMD_BUSY``
       against it in every ``STATUS`` read.
     - ``commands``, ``hold_flight``
   * - A9
     - A reset falls late in a table's write cycle, shortly before the edge
       that makes the write, for example of bucket row 700 way 3. The write
       enable, address and data came from registers that ``rst_n`` clears,
       each through its own delay, and the RAM wrapper passes them to the
       macro or flop array. At the edge the memory could see the enable still
       high with the address and data part way to zero, and write a torn
       word into the target or into a row whose index keeps only some of the
       target's one bits, which can belong to another list. Its keys then get
       a wrong rule or result with no error.
     - high (silent corruption of a kept table)
     - The command field of the home-stage slot registers, the result
       address and the in-flight entry have no reset. A reset then changes
       only the slot kinds and the result write flag, so a write enable can
       fall but not rise, and the address, data and select decode hold until
       the edge. The specification's Reset section states what firmware may
       rely on, including the setup and hold window of the write edge.
     - The write-port check of the bound checkers (the address, data and
       decode of every table held from the fall of ``rst_n`` to the next
       edge, no select rising), driven by ``reset_write`` (a reset in every
       cycle of a write's flight on every table, with read-back) and
       ``reset_mid``, which fire on every table on the RTL before the fix;
       ``make pnr-acl`` and ``make synth-acl`` on the fixed design

Cases the plan's reviewer worked through and found sound: a lookup and a
command one slot apart on the same entry at every home stage, with and without
holds; reuse of an entry, row or rule ID right after a cut without draining;
adds alone best first and deletes alone worst first; a move from the spill to
a bucket, adding before removing; single cuts for an action change, a leaf
split with its children written first, and enabling or disabling a list; the
31-stage latency; the bit gather with the 12-bit add in one stage; best of
eight in two stages and best of 32 in three; entry widths within the 256-bit
staging; the macro count; command entry within 1,024 unheld cycles plus the
previous command's flight.

The RTL reviewer found sound, each also run in its bench: ordering at every
home stage and slot distance with holds up to 80%, one write and one
completion per command, a command write while another is in flight, the
SLVERR answers, the command slot rule, the gather's bit order, counts above
eight, positions beyond the key and the modulo wrap, mask bits and rule IDs
beyond the build's sizes, ties, the error count's clear, the global default's
timing, reset in mid-traffic and mid-command, and known results of disabled
and out-of-range lists from a four-state start.

Changes to the ACL plan
-----------------------

- The root is read in S0 rather than S1, so the latency is 4 x ``LEVELS`` +
  15 unheld cycles: 31 in the reference build, as the plan's reviewer
  counted.
- The list enable is bit 122 of the root entry, written with it, so enabling
  or disabling a list is one root write.
- A command write while another is in flight waits for it, as the plan says,
  while a command refused with SLVERR is answered at once.
