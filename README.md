# Jesolo-TCM

Jesolo-TCM is a policer stage of 32,768 meters for a router's packet pipeline.
It marks one packet per clock green, yellow or red under srTCM (RFC 2697),
trTCM (RFC 2698) or RFC 4115 rules chosen per meter, and hands each verdict to
the next stage exactly 14 unheld cycles after its descriptor. Tokens are held
to 2^-36 byte. A host programs the meters and reads the counters over
AXI4-Lite. The design is SystemVerilog RTL for a single 333 MHz clock in
ASAP7.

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

## Features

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

## Documents

- The interface specification (`doc/interface.rst`) gives the ports, timing,
  arithmetic, registers and commands.
- The microarchitecture notes (`doc/microarchitecture.rst`) cover the
  pipeline, memories and forwarding.
- The design review (`doc/design_review.rst`) lists the review findings and
  the tests that cover them, and the test plan (`doc/test_plan.rst`) maps
  features to tests and cover points.
- The register header (`sw/jt_regs.h`) gives software the register map.
- The tool notes (`tools/README.rst`) say which tool runs each step, with
  versions. The proofs, coverage and mutants are described beside their
  scripts in `formal/`, `dv/coverage/` and `dv/mutants/`.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and
`make test`. `.ci/run` installs what the flow needs and calls it.

## Measured results

Every figure below names the make target that measured it.

### Tests

`make test` runs 71 unit and top-level tests on fixed seeds. On 8 cores the
suite takes about 90 seconds. Each top-level test checks every
verdict and its latency against the reference model and ends by comparing the
state and counters of the meters with the model.

The accuracy runs (`make test`, tests `accuracy`) saturate one meter with
random 64 to 9,216-byte frames for 2,000,000 cycles at 16 rates. At every rate
the credited tokens, green bytes times 2^36 plus the committed bucket, equal
CIR times the elapsed clocks exactly, and green bytes stay within CBS plus one
maximum frame plus CIR times the elapsed time.

| Rate (b/s at 333 MHz) | CIR M, E | Green bytes | Bound (bytes) | Credited = product (2^-36 B) |
| --- | --- | --- | --- | --- |
| 8.0e3 | 206365, 0 | 0 | 16,786,437 | 412,748,779,215 |
| 2.49e4 | 160610, 2 | 0 | 16,786,449 | 1,284,937,819,600 |
| 7.75e4 | 249999, 3 | 0 | 16,786,489 | 4,000,165,999,272 |
| 2.41e5 | 194569, 5 | 129 | 16,786,612 | 12,452,995,037,344 |
| 7.51e5 | 151429, 7 | 516 | 16,786,995 | 38,767,432,781,696 |
| 2.34e6 | 235709, 8 | 1,705 | 16,788,187 | 120,688,680,101,376 |
| 7.28e6 | 183447, 10 | 5,437 | 16,791,898 | 375,715,423,226,880 |
| 2.27e7 | 142774, 12 | 16,967 | 16,803,451 | 1,169,654,900,998,144 |
| 7.06e7 | 222236, 13 | 52,928 | 16,839,418 | 3,641,302,141,403,136 |
| 2.20e8 | 172962, 15 | 164,909 | 16,951,386 | 11,335,685,373,886,464 |
| 6.84e8 | 134613, 17 | 513,486 | 17,299,961 | 35,289,578,231,562,240 |
| 2.13e9 | 209533, 18 | 1,598,449 | 18,385,115 | 109,860,745,791,143,936 |
| 6.63e9 | 163075, 20 | 4,976,548 | 21,763,299 | 342,007,768,101,683,200 |
| 2.06e10 | 253836, 21 | 15,493,167 | 32,280,032 | 1,064,712,195,419,406,336 |
| 6.42e10 | 197556, 23 | 48,232,645 | 65,020,167 | 3,314,597,119,980,994,560 |
| 2.00e11 | 153754, 25 | 150,154,747 | 166,943,728 | 10,318,730,915,244,670,976 |

These runs start with an empty bucket, so that no credit is lost to the cap and
the credited total can be checked exactly. Three more runs start full at a CBS
of 100,000 bytes, where the burst term of the bound matters. At 2.34e6 b/s they
pass 101,753 green bytes against a bound of 110,972, and at 2.00e11 b/s
150,249,872 against 150,266,288.

### Coverage, proofs and mutants

| Figure | Result | Target |
| --- | --- | --- |
| RTL line coverage | 747 of 748 (99.9%) | `make coverage` |
| RTL branch coverage | 426 of 427 (99.8%) | `make coverage` |
| Test plan cover points | 22 of 22 | `make coverage` |
| Packet covergroup bins | all 89 | `make coverage` |
| State forwarding equals sequential updates | proved, k-induction | `make formal` |
| Counter forwarding and read-and-clear lose nothing | proved, k-induction | `make formal` |
| Sweeper revisit bound | proved, k-induction | `make formal` |
| Mutants killed | 30 of 30, none waived | `make mutants` |

### Synthesis

Synthesis is at the ASAP7 slow corner (RVT cells) against a 3,000 ps clock.
The slack is that of the synthesized netlist, with wide nets buffered during
synthesis but before placement, so it is an estimate until layout.

| Figure | Full size (`make synth`) | 1,024 meters (`make synth-1k`) |
| --- | --- | --- |
| Worst setup slack | +469.5 ps | +695.9 ps |
| Worst path | hold input to the profile read mux | hold input to a counter macro write enable |
| Cells | 128,182 | 43,004 |
| Macros | 1,840 (48 fakeram7_2048x39, 1,792 fakeregfile_128x64) | 59 (3 and 56) |

Worst endpoint slack by unit at full size (`make synth`), in ps:

| ing | swp | csr | mem | haz | acc | dec | cnt |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 568.8 | 565.0 | 496.6 | 469.5 | 550.8 | 521.0 | 568.3 | 505.3 |

The same-meter loop closes in one cycle, because no endpoint of jt_dec has
less than 568 ps of slack.

### Layout at 1,024 meters

`make pnr` synthesizes the 1,024-meter build, places and routes it under the
OpenROAD flow scripts from `syn/pnr/config.mk` and `syn/jt_top.sdc`, proves the
synthesized and routed netlists equal to the RTL, and runs the gate-level smoke
test from X. Every net is routed and both equivalence proofs and the gate-level
test pass, but the router leaves DRC violations (see Known issues), so the
target fails and no sign-off timing exists yet.

## Known issues

- `make pnr` leaves 1,736 router DRC violations, 1,686 of them within 1 um of
  the 56 fakeregfile_128x64 macros. Their M4 pins sit at 0.144 um pitch about
  24 nm from the ends of the macro's own M4 supply straps. Eight placement and
  routing variants were tried, and 1,736 was the best. Because of the
  violations the extraction stops and no sign-off slack is reported. Timed by
  hand with global-route parasitics, the routed design showed setup +33.7 ps
  (slow) and +253.1 ps (fast) and hold +40.8 ps and +23.0 ps, an estimate only.
- The full-size timing is a synthesis estimate. The hold input's 800 ps buffer
  budget is met only by that estimate.
- The proofs run on 16 meters with the 60-bit buckets of the package, driving
  only their low 12 bits, not on a build narrowed to 12-bit buckets. They do
  not cover the loop's base select inside jt_dec, the RAM wrappers, a reset
  after the first cycle, or a change of `SWEEP_INTERVAL` while sweeps are
  owed, and they count unheld cycles instead of modelling the hold limit.
- Counter wrap at 2^32 packets and 2^40 bytes and `ERROR_COUNT` saturation are
  never reached by a test.
- The full build has no coverage figure, and its final check compares the
  meters in use plus every 1,024th meter, not all 32,768.
- The gate-level test starts from X in four-state simulation, not from a
  random two-state start, which ran too slowly on the netlist.
- The random test alone does not catch a read-and-clear that returns zeros.
  `commit_window` and `count_clear` do.
- The host model issues one access at a time, so a second access offered while
  one is pending, and `LATE` reported in the cycle of its clear, are untested.
- One line and one branch of jt_ing (the default arm of the host op decode) are
  unreachable and counted as uncovered.
