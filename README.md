# Jesolo-TCM

Jesolo-TCM is a policer stage of 32,768 meters for a router's packet pipeline.
It marks one packet per clock green, yellow or red under srTCM (RFC 2697),
trTCM (RFC 2698) or RFC 4115 rules chosen per meter, and hands each verdict to
the next stage exactly 14 unheld cycles after its descriptor. Tokens are held
to 2^-36 byte. A host programs the meters and reads the counters over
AXI4-Lite. The design is SystemVerilog RTL for a single 333 MHz clock in
ASAP7.

This is release 1.0. It has every feature of the interface specification,
passes layout sign-off at 1,024 meters, and has no known data corruption or
hang. What is left is in the known issues below.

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

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make formal`, `make coverage` and `make mutants`. `.ci/run`
installs what the flow needs and calls it. Synthesis (`make synth`,
`make synth-1k`) and layout (`make pnr`) run outside CI. The tool notes in
`tools/` say which tool runs each step.

## Measured results

Every figure below names the make target that measured it.

### Tests

`make test` runs 105 unit and top-level tests on fixed seeds, in about three
minutes on 8 cores. Each top-level test checks every verdict and its latency
against the reference model and ends by comparing the state and counters of
every meter with the model, all 32,768 in the full build. The host model
drives the write address, write data and read channels on their own, holds the
response channels back at random and offers accesses side by side, and every
response is checked against the register rules. The `soak` runs mix every
command, limit change, time load and reset with traffic and holds.

The accuracy runs (`make test`, tests `accuracy`) saturate one meter with
random 64 to 9,216-byte frames for 2,000,000 cycles at 16 rates, on the small
build (20-bit time base) and on the 1,024-meter build (32-bit time base). At
every rate the credited tokens, green bytes times 2^36 plus the committed
bucket, equal CIR times the elapsed clocks exactly, and green bytes stay within
CBS plus one maximum frame plus CIR times the elapsed time. These runs start
with an empty bucket, so that no credit is lost to the cap and the credited
total can be checked exactly.

Small build:

| Rate (b/s at 333 MHz) | CIR M, E | Green bytes | Bound (bytes) | Credited = product (2^-36 B) |
| --- | --- | --- | --- | --- |
| 8.00e3 | 206365, 0 | 0 | 16,786,437 | 412,760,954,750 |
| 2.49e4 | 160610, 2 | 0 | 16,786,449 | 1,284,970,584,040 |
| 7.75e4 | 249999, 3 | 0 | 16,786,489 | 4,000,261,998,888 |
| 2.41e5 | 194569, 5 | 128 | 16,786,612 | 12,453,293,895,328 |
| 7.51e5 | 151429, 7 | 519 | 16,786,995 | 38,767,762,291,200 |
| 2.34e6 | 235709, 8 | 1,705 | 16,788,187 | 120,690,973,078,528 |
| 7.28e6 | 183447, 10 | 5,447 | 16,791,898 | 375,722,561,516,544 |
| 2.27e7 | 142774, 12 | 16,960 | 16,803,452 | 1,169,719,229,251,584 |
| 7.06e7 | 222236, 13 | 52,937 | 16,839,419 | 3,641,345,834,778,624 |
| 2.20e8 | 172962, 15 | 164,934 | 16,951,392 | 11,336,099,110,060,032 |
| 6.84e8 | 134613, 17 | 513,464 | 17,299,983 | 35,291,077,971,148,800 |
| 2.13e9 | 209533, 18 | 1,598,682 | 18,385,165 | 109,864,206,243,725,312 |
| 6.63e9 | 163075, 20 | 4,976,716 | 21,763,632 | 342,030,681,636,864,000 |
| 2.06e10 | 253836, 21 | 15,494,127 | 32,280,822 | 1,064,766,493,352,263,680 |
| 6.42e10 | 197556, 23 | 48,234,977 | 65,022,000 | 3,314,723,068,688,990,208 |
| 2.00e11 | 153754, 25 | 150,160,905 | 166,950,560 | 10,319,200,395,905,204,224 |

1,024-meter build:

| Rate (b/s at 333 MHz) | CIR M, E | Green bytes | Bound (bytes) | Credited = product (2^-36 B) |
| --- | --- | --- | --- | --- |
| 8.00e3 | 206365, 0 | 0 | 16,786,437 | 412,762,192,940 |
| 2.49e4 | 160610, 2 | 0 | 16,786,449 | 1,284,968,014,280 |
| 7.75e4 | 249999, 3 | 0 | 16,786,489 | 4,000,217,999,064 |
| 2.41e5 | 194569, 5 | 128 | 16,786,612 | 12,453,206,728,416 |
| 7.51e5 | 151429, 7 | 516 | 16,786,995 | 38,768,537,607,680 |
| 2.34e6 | 235709, 8 | 1,748 | 16,788,187 | 120,692,662,640,640 |
| 7.28e6 | 183447, 10 | 5,397 | 16,791,898 | 375,730,263,355,392 |
| 2.27e7 | 142774, 12 | 17,000 | 16,803,452 | 1,169,698,176,368,640 |
| 7.06e7 | 222236, 13 | 52,905 | 16,839,419 | 3,641,349,475,893,248 |
| 2.20e8 | 172962, 15 | 164,921 | 16,951,394 | 11,336,178,456,723,456 |
| 6.84e8 | 134613, 17 | 513,458 | 17,299,972 | 35,290,301,635,362,816 |
| 2.13e9 | 209533, 18 | 1,598,578 | 18,385,171 | 109,864,590,738,456,576 |
| 6.63e9 | 163075, 20 | 4,976,830 | 21,763,595 | 342,028,116,688,896,000 |
| 2.06e10 | 253836, 21 | 15,494,137 | 32,281,016 | 1,064,779,801,669,140,480 |
| 6.42e10 | 197556, 23 | 48,235,924 | 65,023,133 | 3,314,800,958,021,566,464 |
| 2.00e11 | 153754, 25 | 150,154,667 | 166,943,878 | 10,318,741,233,500,946,432 |

Three more runs of each build check the other terms. On the small build they
start full at a CBS of 100,000 bytes, where the burst term of the bound
matters: at 2.34e6 b/s they pass 101,712 green bytes against a bound of
110,972, at 6.84e8 b/s 613,436 against 622,756, and at 2.00e11
b/s 150,249,297 against 150,268,690. On the 1,024-meter build they start the
time base at 0xFFF0BDC0, so that it wraps during the run, and the credited
total again equals the product at 8.00e3, 7.06e7 and 2.00e11 b/s
(412,759,716,560, 3,641,309,423,632,384 and 10,319,303,578,467,958,784 units).

### Coverage, proofs and mutants

| Figure | Result | Target |
| --- | --- | --- |
| RTL line coverage | 747 of 748 (99.9%) | `make coverage` |
| RTL branch coverage | 426 of 427 (99.8%) | `make coverage` |
| Test plan cover points | 22 of 22 | `make coverage` |
| Packet covergroup bins | all 89 | `make coverage` |
| The base the decision stage adds to equals the sequential state, distances 1 to 9 and holds included | proved, k-induction depth 3 | `make formal` |
| Counter forwarding and read-and-clear lose nothing | proved, k-induction depth 3 | `make formal` |
| Sweeper revisit bound | proved, k-induction depth 2 | `make formal` |
| Mutants killed | 30 of 30, none waived | `make mutants` |

The proofs run on 16 meters. Their methods, depths and limits are in
`formal/README.rst`.

### Synthesis

Synthesis is at the ASAP7 slow corner (RVT cells) against a 3,000 ps clock.
The slack is that of the synthesized netlist, with wide nets buffered during
synthesis but before placement, so it is an estimate until layout.

| Figure | Full size (`make synth`) | 1,024 meters (`make synth-1k`) |
| --- | --- | --- |
| Worst setup slack | +314.2 ps | +699.4 ps |
| Worst path | hold input to a counter read-mux register | hold input to a counter macro write enable |
| Cells | 205,229 | 49,176 |
| Macros | 3,632 (48 fakeram7_2048x39, 3,584 fakeregfile_64x64) | 115 (3 and 112) |

Worst endpoint slack by unit at full size (`make synth`), in ps:

| ing | swp | csr | mem | haz | acc | dec | cnt |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 548.0 | 500.2 | 474.3 | 314.2 | 503.7 | 492.5 | 494.7 | 465.5 |

The same-meter loop closes in one cycle, because no endpoint of jt_dec has
less than 494 ps of slack.

### Layout at 1,024 meters

`make pnr` synthesizes the 1,024-meter build, places and routes it under the
OpenROAD flow scripts from `syn/pnr/config.mk` and `syn/jt_top.sdc`, extracts
the routed parasitics, and times the layout at the WC and BC corners with
separate minimum and maximum delays on every port. It then proves the
synthesized and routed netlists equal to the RTL and runs the gate-level smoke
test on both from unknown register and memory contents. Every criterion
passes.

| Criterion | Result (`make pnr`) | Target |
| --- | --- | --- |
| Nets routed | 70,519 of 70,519 | all |
| Router DRC violations | 0 | 0 |
| Setup slack, WC / BC | +469.2 ps / +563.8 ps | at least 0 at 3,000 ps |
| Hold slack, WC / BC | +59.4 ps / +23.6 ps | at least 0 |
| Hold input to 8,889 flops, setup WC / BC | +469.2 ps / +576.0 ps | at least 0 with a 2,000 ps input delay |
| Hold input to 230 macro enables, setup WC / BC | +506.0 ps / +563.8 ps | at least 0 with a 2,000 ps input delay |
| Hold input, hold slack WC / BC | +110.5 ps / +166.7 ps (worst of flops and macros) | at least 0 |
| Slew, capacitance and fan-out violations | 0 | 0 |
| Synthesized and routed netlists equal to the RTL | both proved | proved |
| Gate-level smoke test from X, synthesized and routed netlists | both pass, control outputs known after reset | pass |

The worst setup path at WC runs from the hold input to a state register of
jt_dec. The layout has 54,782 standard cells and 115 macros on a 356 um by
356 um die, and the layout step takes about four minutes with 6 threads.

## Known issues

- The full size is synthesized and timed but not laid out, as the
  requirements set. Its hold input reaches about 14,000 flops and 7,200 macro
  enables, and its slack of +314.2 ps is a synthesis estimate. At 1,024 meters
  the hold path lost about 230 ps between synthesis and the routed layout, so
  the full-size hold tree may not meet its 800 ps budget in layout.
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
