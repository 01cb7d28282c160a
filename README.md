# Jesolo-TCM

Jesolo-TCM holds three blocks for a router's packet pipeline, each usable
alone: a policer, an egress shaper and an ACL lookup. All three are
SystemVerilog RTL for a single 333 MHz clock in ASAP7, with an AXI4-Lite host
port, and they share only the RAM wrappers.

## Policer

The policer is a stage of 32,768 meters for a router's packet pipeline.
It marks one packet per clock green, yellow or red under srTCM (RFC 2697),
trTCM (RFC 2698) or RFC 4115 rules chosen per meter, and hands each verdict to
the next stage exactly 14 unheld cycles after its descriptor. Tokens are held
to 2^-36 byte. A host programs the meters and reads the counters over
AXI4-Lite.

The policer is at release 1.0.1. It has every feature of its interface
specification, passes layout sign-off at 1,024 meters, and has no known data
corruption or hang. What is left is in the known issues below. The change
since 1.0 is in the RAM wrappers, which now register a macro's read word in
the cycle after the read, so that a hold or a write between the read and the
next stage cannot lose it (design review, ACL lookup, finding A6).

```
            descriptor                                            verdict
 up_tcm_* ──► jt_ing ─► jt_haz ─► jt_acc ─────────► jt_dec ─────────► tcm_down_*
             R0 │  ▲    R1-R3 │   R4-R8  (credits,  R9 loop  R10-R13   ▲
                │  │         │          loop terms)  │  │              │
   jt_swp ──────┤  │         ▼                       │  ▼              │
   (sweeps)     │  │      jt_mem ◄── state write ────┘  jt_cnt ◄───────┘
                │  │   profile, state, counter RAMs     R10-R14 counters
   jt_csr ──────┘  └──── AXI4-Lite host, commands, time base
```

### Features

- One descriptor per clock in any mix, including the same meter every cycle,
  with no stall from sweeps, host commands or counter reads.
- Per meter: srTCM, trTCM or RFC 4115 with optional coupling, color-blind or
  color-aware, pass, remark or drop per color, byte or packet mode and a
  length adjustment from -32 to +31 bytes.
- Rates of 18-bit mantissa and 5-bit exponent, 24.36 fixed-point buckets,
  bursts up to 2^24 - 1 bytes, exact accrual with no dropped fraction.
- Per meter and color, 32-bit packet and 40-bit byte counters with atomic
  read-and-clear.
- Atomic profile commit, with or without refilling the buckets.
- A refresh sweeper that keeps every meter within half a time-base wrap.
- A single downstream hold that freezes the whole pipeline.

### Measured results

The targets are those of the requirements. Layout runs on the whole block at
1,024 meters from one config and SDC, and the full size is synthesized and
timed. The accuracy runs, the synthesis and layout detail and slack by unit
are in the results notes (`doc/results.rst`), section Policer.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Throughput and latency | one verdict per descriptor in any mix, exactly 14 unheld cycles later | one verdict per descriptor at 14 unheld cycles, checked on every verdict of every top-level test | `make test` |
| Bit-exact results | every verdict and every meter's state equal to the model | every verdict, and the state and counters of every meter at the end of each top-level test (all 32,768 on the full build) | `make test` |
| Accuracy, one meter saturated for 2,000,000 cycles at 16 rates | green bytes within CBS + one frame + CIR x t, credited tokens equal to the exact product | both hold at every rate on the small and 1,024-meter builds, and in three more runs of each (`accuracy`) | `make test` |
| RTL line coverage | 90% | 807 of 808 (99.9%) | `make coverage` |
| RTL branch coverage | 90% | 472 of 473 (99.8%) | `make coverage` |
| Test plan cover points | every point | 22 of 22, and all 89 packet covergroup bins | `make coverage` |
| The base the decision stage adds to equals the sequential state, distances 1 to 9 and holds included | proved at 16 meters with 12-bit buckets | proved at 16 meters (12 live bucket bits), k-induction depth 3 | `make formal` |
| Counter forwarding and read-and-clear lose nothing | proved | proved at 16 meters, k-induction depth 3 | `make formal` |
| Sweeper revisit bound | proved at 16 meters with 12-bit buckets | proved at 16 meters (12 live bucket bits), k-induction depth 2 | `make formal` |
| Mutants (rows M01 to M30) | 30, each killed or proved equivalent, at most two waived | 30 of 30 killed, none waived | `make mutants` |
| Setup slack, full size | at least 0 at 3,000 ps, slow corner | +401.5 ps | `make synth` |
| Same-meter loop in one cycle | at least 0 at 3,000 ps | +479.4 ps at the worst endpoint of jt_dec | `make synth` |
| Setup slack, 1,024 meters | at least 0 at 3,000 ps | +686.3 ps | `make synth-1k` |
| Nets routed, 1,024 meters | all | 71,013 of 71,013 | `make pnr` |
| Router DRC violations | 0 | 0 | `make pnr` |
| Setup slack after layout, WC / BC | at least 0 at 3,000 ps | +487.8 ps / +587.9 ps | `make pnr` |
| Hold slack after layout, WC / BC | at least 0 | +62.2 ps / +25.1 ps | `make pnr` |
| Synthesized and routed netlists equal to the RTL | proved | both proved | `make pnr` |
| Gate-level smoke test from X, synthesized and routed netlists | passes, control outputs known after reset | both pass | `make pnr` |

## Egress shaper

The egress shaper schedules one 200 Gb/s egress port through 4,096 queues,
grouped 16 to a node into 256 nodes. It decides at most one dequeue per clock.
A queue manager outside the block holds the packets and sends the length of
each queue's head packet. The shaper picks a queue whose own bucket, whose
node's bucket and the port's bucket are out of debt, tells the queue manager
to dequeue it, and debits the length from all three. A bucket left in debt
goes on a calendar that makes it eligible again when the debt is paid.

The shaper is at release 1.0.1. It has every feature of its interface
specification, passes layout sign-off at 1,024 queues, and has no known data
corruption or hang. What is left is in the known issues below. The change
since 1.0 is the same read-word capture in the RAM wrappers as the
policer's, also in the calendars' one-cycle RAM.

```
 qm_shp_head_*                                                 shp_qm_deq_*
      │                                                             ▲
      ▼                                                             │
 jt_shp_hin ──► jt_shp_sel ──► jt_shp_mem ──────► jt_shp_upd ───────┘
 head checks    S0 flags,      S1-S4 profiles,    S4-S7 costs, capped adds,
                round robin    TATs, lengths      forwarding, port bucket
      port_shp_pause ─►│ ▲                            │ write-back
                       │ └── jt_shp_cal x2 ◄──────────┘
                       │     queue and node calendars
 jt_shp_csr ───────────┘     AXI4-Lite host, commands, time base, counts
```

### Features

- One dequeue decision per clock, in round robin over the nodes and over the
  queues of a node. The 256 queue arbiters run beside the node arbiter, so
  the selection loop closes in one cycle.
- A token bucket at every queue, node and the port, held as a signed 64.24
  TAT. Intervals of 18-bit mantissa and 5-bit exponent in 2^-24 clocks per
  byte, tolerances of 44 bits, mantissa zero unshaped, and exact debits with
  no dropped fraction.
- A length adjustment from -32 to +31 bytes per node and for the port.
- Two calendars of 4,096 slots of 32 clocks, each walked by two walkers, with
  a stated lateness bound.
- An enable per queue and node, atomic commits with or without refill, and
  reads of any queue's, node's or the port's profile, TAT and flags.
- A pause input with an exact last dequeue, and counts of duplicate and
  out-of-range heads.

### Measured results

The targets are the budgets of the shaper's plan and the bounds its
specification states. Layout runs on the whole block at 1,024 queues from one
config and SDC, and the reference build of 4,096 queues is synthesized and
timed. The accuracy runs, the synthesis and layout detail and slack by unit
are in the results notes (`doc/results.rst`), section Egress shaper.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Throughput with 16 and with 24 backlogged unshaped queues | one dequeue per clock | 0 and 0 idle cycles (`throughput`) | `make test` |
| Throughput with every queue backlogged, 1,024 and 4,096 queues | one dequeue per clock | 0 idle cycles, shares within one dequeue (`all_queues`) | `make test` |
| Reselection of one queue after its last selection | at most 12 cycles | 8 cycles (`throughput`, `reselect_10k`) | `make test` |
| Dequeues of a node selected after the debit that put it in debt | at most D = 7 (budget 8) | 7 (`node_burst`) | `make test` |
| Accuracy of a queue, a node and the port saturated for 2,000,000 cycles | at most B + R x t plus one frame, or D + 1 frames for a node or the port | within the bound at 16 rates on 64 queues and three on 1,024 queues, TAT advance equal to the debits (`accuracy_queue`, `accuracy_node`, `accuracy_port`) | `make test` |
| Worst calendar lateness in any run | L max = 2,176 clocks | 1,043 clocks (`far_entries`, 1,024 queues) | `make test` |
| Worst wait after a queue is due, slow parked queues mixed with fast ones | 261 and 3,202 clocks on 64 and 1,024 queues (L max plus the selection bound) | 17 and 256 clocks (`h3_calendar_load`) | `make test` |
| Credit lost per wake with a tolerance of zero | 262 and 3,203 clocks on 64 and 1,024 queues (L max - tau plus the selection bound) | 34 and 36 clocks (`small_tolerance`) | `make test` |
| Delay of a wake after a refill while parked, 4,096 queues | 32 S + L max = 139,584 clocks | 130,960 clocks with the old entry one span ahead (`refill_parked`) | `make test` |
| RTL line coverage | 90% | 668 of 668 (100%) | `make coverage` |
| RTL branch coverage | 90% | 325 of 326 (99.7%) | `make coverage` |
| Covergroup bins and cover properties | every point | 109 of 110, and the known miss `deep` of `backlog_cg` | `make coverage` |
| Update forwarding and the node loop equal the ops applied one at a time | proved | proved, k-induction depth 3 | `make formal` |
| Exclusive ownership and exact eligibility of every selection | proved | proved, k-induction depth 2 | `make formal` |
| Every head taken is dequeued once, no dequeue without a head | proved | proved, k-induction depth 2 | `make formal` |
| A selectable queue is chosen within Q + Q / 1,024 + 1 counted cycles | proved | proved at Q = 32, k-induction depth 2 | `make formal` |
| A flagged entity is on exactly one list, in a walker or in a re-insert queue | proved | proved, k-induction depth 1 | `make formal` |
| A listed entity is released or dropped within L max of its wake, and within 32 S + L max after a refill | proved | proved at E = 4, k-induction depth 1 | `make formal` |
| Mutants (rows M31 to M62, M48 left out) | each killed or proved equivalent, at most two waived | 28 of 31 killed, M47, M54 and M62 proved equivalent, none waived | `make mutants`, `make mutants-equiv` |
| Setup slack, 4,096 queues | at least 0 at 3,000 ps, slow corner | +1,034.1 ps | `make synth-shp` |
| Selection loop, node loop and calendar walk in one cycle | at least 0 at 3,000 ps | worst endpoints +1,359.5 ps in jt_shp_sel, +1,450.2 ps in jt_shp_upd, +1,034.1 ps in the calendars | `make synth-shp` |
| Setup slack, 1,024 queues | at least 0 at 3,000 ps | +1,111.2 ps | `make synth-shp-1k` |
| Nets routed, 1,024 queues | all | 172,273 of 172,273 | `make pnr-shp` |
| Router DRC violations | 0 | 0 | `make pnr-shp` |
| Setup slack after layout, WC / BC | at least 0 at 3,000 ps | +995.4 ps / +1,310.1 ps | `make pnr-shp` |
| Hold slack after layout, WC / BC | at least 0 | +43.4 ps / +6.1 ps | `make pnr-shp` |
| Synthesized and routed netlists equal to the RTL | proved | both proved | `make pnr-shp` |
| Gate-level smoke test from X, synthesized and routed netlists | passes, control outputs known after reset | both pass | `make pnr-shp` |

## ACL lookup

The ACL lookup classifies one IPv4 five-tuple per clock against one of 256
access lists and hands the result word of the best matching rule to the next
stage exactly 31 unheld cycles after its key. Firmware compiles each list into
a decision tree of up to four levels whose leaves name a bucket row of eight
rules, plus a spill table of 32 rules for those that would be copied into many
buckets. Table writes travel down the pipeline in idle slots, so every lookup
sees the tables as of its own slot and lists can be edited under full traffic
without a misclassified key.

The ACL lookup is at release 1.0.1. It has every feature of its interface
specification, passes layout sign-off at the reduced build, and has no known
data corruption or hang. What is left is in the known issues below. The
change since 1.0 is in the table write path, whose address and data
registers have no reset, so that a reset falling in a write cycle lowers the
write enable alone and no entry but the written one can change (design
review, ACL lookup, finding A9).

```
 up_acl_*                                                           acl_down_*
    │                                                                   ▲
    ▼                                                                   │
 jt_acl_ing ─► jt_acl_lvl ─► jt_acl_lvl x 4 ─► jt_acl_bkt ──────► jt_acl_res
 S0 intake,    root S0-S3,   S4-S19 levels,    S20-S24 8 ways,    S25 merge,
 grant         enable, mask  gather, child     matchers, best     result, S29
                   │                                                   ▲
                   └──► jt_acl_spl: S4-S7 32 matchers, best of 32 ─────┘
 jt_acl_csr: AXI4-Lite host, staging, one command in flight, readback
```

### Features

- One lookup per clock in any mix of keys, lists and commands, with no cycle
  lost to a command, and a fixed latency of 4 x levels + 15 unheld cycles.
- Rules of source and destination prefixes (value and mask), inclusive port
  ranges, a protocol value and mask, ranked by (priority, rule ID), with a
  16-bit result word per rule ID.
- Nodes that gather up to eight key bits into a child index, leaves with a
  bucket row and a way mask, and a per-list spill mask, default result and
  enable in one root entry.
- Hitless update: commands in idle slots, each table written at the stage
  where lookups read it, and a specification section with the write orders
  for every kind of edit.
- An out-of-range list error with a saturating count, and a global default
  result for disabled and out-of-range lists.

### Measured results

The targets are the budgets of the ACL's plan. Layout runs on the whole block
at the reduced build (16 lists, 512 entries per level, 256 bucket rows, 1,024
rule IDs, 16 spill entries) from one config and SDC, and the reference build
is synthesized and timed. The detail is in the results notes
(`doc/results.rst`), section ACL lookup.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Throughput | one result per clock in every mix, no cycle lost to a command | one result per taken key in every run, commands at their highest rate included | `make test` |
| Latency | fixed, at most 32 unheld cycles | exactly 31 (reference and reduced builds) and 23 (small build) on every key | `make test` |
| Bit-exact results | every result equal to the table model | every result of the 107 top-level runs | `make test` |
| Reset in a table's write cycle | no entry changes but the written one, which is old or new whole | a reset in every cycle of a write's flight on every table, and in a held write cycle: every target old or new, every other entry read back unchanged, the write port held from the fall of `rst_n` to the edge (`reset_write` and the bound checkers) | `make test` |
| Hitless edits under traffic of one key per clock | old or new best, one change per key, over at least 10,000 edits | 13,614 edits, 0 errors, 8,297 of them with idle slots at the 1-in-1,024 limit (the reference build's included), with resets and `GLOBAL_DEFAULT` changes in the middle of edits (`edit_random`, `swap_spill`, `row_reuse`) | `make test` |
| Command completion | at the edge the specification gives | `STATUS` sampled in every cycle of each command's flight, on every table, reads and writes, with holds at every offset, on all three builds (`status_every_cycle`); completions planted one edge late on copies of the RTL are caught | `make test` |
| Command entry | within 1,024 unheld cycles | at most 1,022 | `make test` |
| Capacity of the reference build | reported | 1,000 rules fit in one list (778 of 2,048 rows); of 4,000 and 8,000, the first 2,812 and 4,375 fit (`capacity`) | `make test` |
| RTL line coverage, small and reduced builds | 90% | 380 of 380 (100%) | `make coverage` |
| RTL branch coverage, small and reduced builds | 90% | 189 of 189 (100%) | `make coverage` |
| Covergroup bins and cover properties | every point | 117 of 117: the 16 cover properties of the checkers and 101 covergroup bins | `make coverage` |
| Slot order: a lookup reading an entry gets the last write whose slot came before its own, through holds and resets | proved for the root, the levels, the bucket ways, the spill and the result table | proved at the small build for any one entry of each table, k-induction depth 1 | `make formal` |
| Commands: one in flight, granted in the first idle unheld slot, never carrying a key, executed once at the home stage, `CMD_PENDING` and `CMD_BUSY` at the specified edges, readback before done | proved | proved at the small build, k-induction depth 1 | `make formal` |
| Keys to results: one result per taken key, in order, at exactly the stated latency, through holds and resets | proved | proved at the small build (23 unheld cycles), k-induction depth 1 | `make formal` |
| Best of N: the lowest (priority, rule ID) of the valid candidates, in the select, the eight-way row and the 32-entry spill, and the lower of the two in the merge | proved | proved, k-induction depth 1 to 2 | `make formal` |
| Command entry within 1,024 unheld cycles when the upstream leaves an idle slot in every 1,024 | proved | proved at the small build with the full 1,024-cycle window, k-induction depth 1 | `make formal` |
| Mutants (rows M63 to M94, M91 left out) | each killed or proved equivalent, at most two waived | 30 of 31 killed, M78 waived | `make mutants` |
| Setup slack, reference build | at least 0 at 3,000 ps, slow corner | +508.8 ps, 94,272 cells, 80 macros | `make synth-acl` |
| Setup slack, reduced build | at least 0 at 3,000 ps | +651.7 ps, 76,309 cells, 65 macros | `make synth-acl-reduced` |
| Nets routed, reduced build | all | 91,083 of 91,083 | `make pnr-acl` |
| Router DRC violations | 0 | 0 | `make pnr-acl` |
| Setup slack after layout, WC / BC | at least 0 at 3,000 ps | +289.0 ps / +361.2 ps | `make pnr-acl` |
| Hold slack after layout, WC / BC | at least 0 | +2.1 ps / +24.8 ps | `make pnr-acl` |
| Synthesized and routed netlists equal to the RTL | proved | both proved | `make pnr-acl` |
| Gate-level tests from X, synthesized and routed netlists | pass, control outputs and the first result after reset known | `smoke` and `four_state` pass on both | `make pnr-acl` |

## Documents

- The interface specifications (`doc/interface.rst` for the policer,
  `doc/shaper_interface.rst` for the shaper, `doc/acl_interface.rst` for the
  ACL lookup) give the ports, timing, arithmetic or lookup rules, registers
  and commands. The ACL's also gives firmware the write orders of hitless
  edits.
- The microarchitecture notes (`doc/microarchitecture.rst`,
  `doc/shaper_microarchitecture.rst`, `doc/acl_microarchitecture.rst`) cover
  the pipelines, memories and forwarding, the shaper's calendar and the ACL's
  home stages.
- The design review (`doc/design_review.rst`) lists the review findings of
  the three blocks and the tests that cover them, and the test plans
  (`doc/test_plan.rst`, `doc/shaper_test_plan.rst`, `doc/acl_test_plan.rst`)
  map features to tests and cover points.
- The results notes (`doc/results.rst`) hold the measured figures of the
  three blocks in full: the test runs, the accuracy runs, the ACL's capacity,
  synthesis with slack by unit, and the layouts.
- The register headers (`sw/jt_regs.h`, `sw/jt_shp_regs.h`, `sw/jt_acl_regs.h`)
  give software the register maps.
- The tool notes (`tools/README.rst`) say which tool runs each step, with
  versions. The proofs, coverage and mutants are described beside their
  scripts in `formal/`, `dv/coverage/` and `dv/mutants/`.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make formal`, `make coverage` and `make mutants` for the three
blocks. `.ci/run` installs what the flow needs and calls it. Synthesis
(`make synth` and `make synth-1k` for the policer, `make synth-shp` and
`make synth-shp-1k` for the shaper, `make synth-acl` and
`make synth-acl-reduced` for the ACL lookup), the layouts (`make pnr`,
`make pnr-shp`, `make pnr-acl`) and the equivalence proofs of three mutant
rows (`make mutants-equiv`) run outside CI. The tool notes in `tools/` say
which tool runs each step. After lint and elaboration, `make ci` runs the
tests, proofs, coverage runs and mutants side by side in one pool of job
slots, longest builds first. `.ci/run` on a fresh clone with an empty
HOME took 49 minutes on 8 cores: 396 test runs (117 policer, 166 shaper,
113 ACL), 54 proof and cover runs (26 of them the ACL's), the coverage runs
of the three blocks (319 runs) and 92 mutant rows (88 killed, 3 proved
equivalent, 1 waived).

## Known issues

In all three blocks the AXI response outputs (BVALID, RVALID and the response
and read data) are registers that reset clears, so they change as `rst_n`
falls. A host port that is not reset with the block can see a response cut
short in that cycle. AXI4-Lite has the master and the slave share one reset,
and the specifications' Reset sections do not state this case.

### Policer

- The full size is synthesized and timed but not laid out, as the
  requirements set. Its hold input reaches about 14,000 flops and 7,200 macro
  enables, and its slack of +401.5 ps (`make synth`) is a synthesis estimate.
  At 1,024 meters the hold path lost about 200 ps between synthesis
  (`make synth-1k`) and the routed layout (`make pnr`), so the full-size hold
  tree may not meet its 800 ps budget in layout.
- A full-size layout would also need a few buffered constants for the
  macros' write masks, which now take one tie cell per pin (about 229,000).
- The proofs run on 16 meters with the 60-bit buckets of the package, driving
  only their low 12 bits, not on a build narrowed to 12-bit buckets. The
  forwarding proof builds the loop terms from the selected base, so the
  decision arithmetic itself is outside it (the unit and top-level tests check
  it against the models). The proofs do not cover the RAM wrappers, a reset
  after the first cycle, or a change of `SWEEP_INTERVAL` while sweeps are
  owed, and they count unheld cycles instead of modelling the hold limit.
- The full build has no coverage figure, because the coverage runs leave out
  its three tests.
- `count_wrap` preloads counter rows through a backdoor that exists in the
  small and 1,024-meter builds only, so the counter wrap is not run on the
  full build.
- The gate-level test starts from X in four-state simulation, not from a
  random two-state start, which ran too slowly on the netlist.
- One line and one branch of jt_ing (the default arm of the host op decode) are
  unreachable and counted as uncovered.

### Egress shaper

- The proofs run at small sizes: 32 queues in 2 nodes, and a calendar of 4
  entities and 16 slots. The lateness bound L max = 64 + 2E + E/16 is proved
  at E = 4 only. At the larger builds it rests on the argument of the
  microarchitecture notes and on the calendar checker, which measures it in
  every run. The forwarding proof cuts the cost operands to a few live bits,
  so the full-width arithmetic is checked by simulation only. No proof covers
  a reset after the first cycle.
- The calendar checker asserts a re-insert wait of at most E + 16 cycles. The
  proof at E = 4 bounds it at 21 cycles, one more than the checker, so the
  checker's bound is measured and not proved.
- A refill that moves a TAT earlier leaves the entity's old calendar entry in
  place, so a wake after it can be late by one calendar span plus L max, as
  the specification states. At 4,096 queues `refill_parked` measures up to
  130,960 clocks against 139,584 (`make test`). It does not put the walkers
  behind when the old entry comes up, so the L max part of the bound is not
  reached.
- No coverage run puts a calendar walker 64 or more slots behind, so the
  `deep` bin of `backlog_cg` is a known miss of `make coverage`, listed with
  its reason in `dv/coverage/jt_shp_misses.list`. The coverage runs leave out
  the 4,096-queue build, the backdoor tests and most accuracy runs, for run
  time or because Verilator cannot force their registers.
- One branch of jt_shp_sel (the host wait count while a command waits during
  init, which the registers refuse) is unreachable and counted as uncovered.
- The hold slack of the layout at the fast corner is +6.1 ps
  (`make pnr-shp`, at the `shp_qm_deq_queue` outputs), down from +10.8 ps
  before the read-word capture. The macros have one timing view, used at
  both corners.
- Only `smoke` runs on the netlists, and the reference build is synthesized
  and timed but not laid out.
- The saturation of the duplicate and range counts at 2^32 - 1 and the
  carry of the time base into `TIME_HI` are reached only through a backdoor
  that writes the registers (`count_saturation`, `time_carry`), because 2^32
  heads or clocks cannot be simulated.
- The accuracy runs cover 16 rates on the 64-queue build and three on the
  1,024-queue build, none on the reference build. The random tests configure
  at most 256 queues on the larger builds, and the reference build runs
  `smoke`, `all_queues` and `refill_parked` only.
- The scoreboard checks the ok and calendar flags of a read in one direction
  only, because the testbench cannot predict when the calendar sets them.
- The wake-time memories hold whole 64-bit wakes in two copies, 128 of the
  600 macros at 4,096 queues. A narrower wake with a wrapping compare would
  save macros.

### ACL lookup

- The proofs run on the small build (4 lists, two levels of 16 entries, four
  ways of eight rows, 4 spill entries). Every
  memory of that build is made of flops, so the macro form of the RAM
  wrapper is in no proof (its unit testbench checks it). The slot-order
  proofs watch one entry of one table at a time, chosen by the solver.
- Coverage runs on the small and reduced builds only. The reference build,
  the layout's netlists and the RAM wrapper it shares with the policer are
  not in the ACL's figures, and Verilator gives the assignment-only rule
  compare of `jt_acl_match.sv` no line or branch points, so it is measured
  by no coverage figure (the tests, the bound checkers and the mutants check
  it).
- The firmware model's tree builder chooses a node's cut bits greedily and
  then improves them as a set, but rules that fix only one address are still
  copied into many buckets. Sets of 4,000 and 8,000 rules do not fit the
  reference build as one list (`capacity`), and the figures depend on the
  generator's rule mix. The refinement gave 778 rows instead of 816 for
  1,000 rules and no gain for the larger sets, and it made `capacity` about
  five times slower.
- After a reset in the middle of an edit the firmware model loads every list
  again. A list that no longer fits as a whole list is left disabled, and the
  test allows one list in ten to be left out (at most 3 of 128 were).
- Only `status_every_cycle` checks the cycle at which a waiting command write
  is accepted. The other tests check `STATUS` every two to four cycles.
- The saturation of `ERROR_COUNT` at 2^32 - 1 is reached only through a
  testbench backdoor that presets the count (`out_of_range`). Under
  Verilator the preset turns off every assertion for its two cycles, not
  only the count check.
- The lower index wins a tie in the best-of-N select, but equal (priority,
  rule ID) pairs give identical results, so the tie rule cannot be seen at
  the ports and is not tested there.
- The hold input is never raised in the gate-level runs, so its function at
  gate level rests on the equivalence proofs. The layout's hold slack at WC
  is +2.1 ps (`make pnr-acl`, from a tag input to the intake slot register),
  and the die (766 um square) was not made smaller.
- A reset that falls within the setup and hold window of a write's clock
  edge can still leave the written entry unknown, which no design with a
  reset write enable can avoid. The specification says so, and firmware
  that cannot tell whether a command completed writes its entry again.
  The simulations have no such window, so `reset_write` checks the rule
  at the cycle level and the bound checkers check that the write port
  holds.
- M78 is waived: it reads one completion past the registers' array, which no
  simulation can see (mutant notes).
- `make ci` aims at about half an hour on 8 cores and took 49 minutes
  (`.ci/run` on a fresh clone), because the ACL's deepest proof covers take
  15 to 30 minutes each there. No test, seed or proof was removed to shorten
  it.
