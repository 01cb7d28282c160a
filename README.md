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

- `doc/interface.rst`: ports, timing, arithmetic, registers and commands.
- `doc/microarchitecture.rst`: pipeline, memories and forwarding.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/jt_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step, with versions.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab` and
`make test`. `.ci/run` installs what the flow needs and calls it.

## Measured results

Synthesis is at the ASAP7 slow corner (RVT cells) against a 3,000 ps clock.
The slack is that of the synthesized netlist, with wide nets buffered during
synthesis but before placement, so it is an estimate until layout.

| Figure | Full size (32,768 meters) | 1,024 meters |
| --- | --- | --- |
| Worst setup slack | +281.3 ps (`make synth`) | +610.9 ps (`make synth-1k`) |
| Worst path | hold input to the counter read mux | accrual stage 8 |
| Cells | 134,575 | 41,874 |
| Macros | 1,840 (48 fakeram7_2048x39, 1,792 fakeregfile_128x64) | 59 (3 and 56) |

Worst endpoint slack by unit at full size (`make synth`):

| Unit | ing | swp | csr | mem | haz | acc | dec | cnt |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Slack (ps) | 537.2 | 488.5 | 444.8 | 281.3 | 495.2 | 504.3 | 539.3 | 540.4 |

The same-meter loop closes in one cycle, because no endpoint of jt_dec has less than 539 ps of slack.

## Known issues
