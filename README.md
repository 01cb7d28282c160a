# Jesolo-TCM

Jesolo-TCM holds two blocks for a router's packet pipeline, each usable
alone: a policer and an egress shaper. Both are SystemVerilog RTL for a single
333 MHz clock in ASAP7, with an AXI4-Lite host port, and they share only the
RAM wrappers.

## Policer

The policer is a stage of 32,768 meters for a router's packet pipeline.
It marks one packet per clock green, yellow or red under srTCM (RFC 2697),
trTCM (RFC 2698) or RFC 4115 rules chosen per meter, and hands each verdict to
the next stage exactly 14 unheld cycles after its descriptor. Tokens are held
to 2^-36 byte. A host programs the meters and reads the counters over
AXI4-Lite.

The policer is at release 1.0. It has every feature of its interface
specification, passes layout sign-off at 1,024 meters, and has no known data
corruption or hang. What is left is in the known issues below.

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

Every figure below names the make target that measured it.

#### Tests

`make test` runs 105 policer unit and top-level tests on fixed seeds, in about three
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

#### Coverage, proofs and mutants

| Figure | Result | Target |
| --- | --- | --- |
| RTL line coverage | 759 of 760 (99.9%) | `make coverage` |
| RTL branch coverage | 438 of 439 (99.8%) | `make coverage` |
| Test plan cover points | 22 of 22 | `make coverage` |
| Packet covergroup bins | all 89 | `make coverage` |
| The base the decision stage adds to equals the sequential state, distances 1 to 9 and holds included | proved, k-induction depth 3 | `make formal` |
| Counter forwarding and read-and-clear lose nothing | proved, k-induction depth 3 | `make formal` |
| Sweeper revisit bound | proved, k-induction depth 2 | `make formal` |
| Mutants killed (rows M01 to M30) | 30 of 30, none waived | `make mutants` |

The proofs run on 16 meters. Their methods, depths and limits are in
`formal/README.rst`.

#### Synthesis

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

#### Layout at 1,024 meters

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
| Paths from an input to an output | 0 | 0 |
| Slew, capacitance and fan-out violations | 0 | 0 |
| Synthesized and routed netlists equal to the RTL | both proved | proved |
| Gate-level smoke test from X, synthesized and routed netlists | both pass, control outputs known after reset | pass |

The worst setup path at WC runs from the hold input to a state register of
jt_dec. The layout has 54,782 standard cells and 115 macros on a 356 um by
356 um die, and the layout step takes about four minutes with 6 threads.

## Egress shaper

The egress shaper schedules one 200 Gb/s egress port through 4,096 queues,
grouped 16 to a node into 256 nodes. It decides at most one dequeue per clock.
A queue manager outside the block holds the packets and sends the length of
each queue's head packet. The shaper picks a queue whose own bucket, whose
node's bucket and the port's bucket are out of debt, tells the queue manager
to dequeue it, and debits the length from all three. A bucket left in debt
goes on a calendar that makes it eligible again when the debt is paid.

The shaper is at release 1.0. It has every feature of its interface
specification, passes layout sign-off at 1,024 queues, and has no known data
corruption or hang. What is left is in the known issues below.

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

Every figure below names the make target that measured it.

#### Tests

`make test` runs 166 shaper runs on fixed seeds: unit testbenches of the
calendar and the update pipeline, random and directed top-level tests on the
64-queue and 1,024-queue builds, and `smoke`, `all_queues` and
`refill_parked` on the 4,096-queue build. Fourteen of them start the design
from X instead of a random state. The scoreboard checks every dequeue against
an outstanding head, the queue's exact due time and the node's and the port's
due times with the debits of the last seven cycles set aside. Every host
command's results are compared with the reference model at the command's
slot, and every TAT, profile and flag is read back at the end of a test. Bound
checkers assert the calendar lateness, the flag invariant, every calendar
entry's place, the forwarded TATs against the ops applied one at a time and
the selection bound in every run. An unknown value fails every compare of the
testbenches.

| Target | Result (`make test`) | Required |
| --- | --- | --- |
| Idle dequeue cycles with 16 and with 24 backlogged unshaped queues | 0 and 0 (`throughput`) | 0 |
| Reselection of one queue after its last selection | 8 cycles (`throughput`, `reselect_10k`) | at most 12 |
| Dequeues of a node selected after the debit that put it in debt | 7 (`node_burst`) | at most D = 7 (budget 8) |
| Every queue backlogged, 1,024 and 4,096 queues | 0 idle cycles, shares within one dequeue (`all_queues`) | one dequeue per clock |
| Worst wait after a queue is due under the mix of slow parked queues and fast queues | 17 clocks on 64 queues, 256 on 1,024 (`h3_calendar_load`) | 261 and 3,202 (L max plus the selection bound) |
| Worst calendar lateness in any run | 1,043 clocks (`far_entries`, 1,024 queues) | L max = 2,176 |
| Credit lost per wake with a tolerance of zero | 34 clocks on 64 queues, 36 on 1,024 (`small_tolerance`) | 262 and 3,203 (L max - tau plus the selection bound) |
| Delay of a wake after a refill while parked, 4,096 queues | 130,960 clocks with the old entry one span ahead (`refill_parked`) | 32 S + L max = 139,584 |

The accuracy runs (`make test`, tests `accuracy_queue`, `accuracy_node` and
`accuracy_port`) saturate one queue, one node of 16 queues or the port with
random 64 to 9,216-byte frames for 2,000,000 cycles, at 16 rates on the
64-queue build and at the slowest, a middle and the fastest rate on the
1,024-queue build, whose calendar turns every 32,768 clocks. At every rate and
level the passed bytes stay below B + R x t plus one frame (plus D + 1 frames
for a node or the port) and above R x t less one frame (the test leaves out
the lateness credit the specification allows), and the TAT advance equals the
exact sum of the debits. The queue runs on the 64-queue build:

| Rate (b/s at 333 MHz) | M, E | tau (clocks) | Passed bytes | R x t (bytes) | Below upper bound by | Above lower bound by | TAT advance - debits |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 8.00e3 | 166500, 25 | 6,137,856,000 | 23,894 | 6 | 3,760 | 33,103 | 0 |
| 2.49e4 | 213933, 23 | 1,971,608,558 | 18,641 | 19 | 9,025 | 27,838 | 0 |
| 7.75e4 | 137440, 22 | 633,322,174 | 19,283 | 58 | 8,423 | 28,440 | 0 |
| 2.41e5 | 176594, 20 | 203,436,415 | 23,149 | 181 | 4,680 | 32,183 | 0 |
| 7.51e5 | 226903, 18 | 65,348,059 | 21,751 | 564 | 6,461 | 30,402 | 0 |
| 2.34e6 | 145772, 17 | 20,991,172 | 21,133 | 1,756 | 8,271 | 28,592 | 0 |
| 7.28e6 | 187300, 15 | 6,742,806 | 25,617 | 5,467 | 7,498 | 29,365 | 0 |
| 2.27e7 | 240659, 13 | 2,165,931 | 42,809 | 17,021 | 1,859 | 35,004 | 0 |
| 7.06e7 | 154610, 12 | 695,743 | 72,844 | 52,987 | 7,790 | 29,073 | 0 |
| 2.20e8 | 198655, 10 | 223,487 | 187,371 | 164,955 | 5,231 | 31,632 | 0 |
| 6.84e8 | 255249, 8 | 71,789 | 532,350 | 513,521 | 8,818 | 28,045 | 0 |
| 2.13e9 | 163983, 7 | 23,060 | 1,620,494 | 1,598,674 | 5,828 | 31,035 | 0 |
| 6.63e9 | 210699, 5 | 7,407 | 5,002,229 | 4,976,791 | 2,208 | 34,654 | 0 |
| 2.06e10 | 135362, 4 | 2,379 | 15,513,261 | 15,493,357 | 7,740 | 29,120 | 0 |
| 6.42e10 | 173924, 2 | 764 | 48,252,567 | 48,232,928 | 8,001 | 28,854 | 0 |
| 2.00e11 | 223473, 0 | 698 | 150,200,236 | 150,154,255 | 15,637 | 55,196 | 0 |

The node runs on the 64-queue build stay at least 38,323 bytes below their
upper bounds and 35,352 above their lower bounds, and the port runs 36,209 and
31,304. The runs on the 1,024-queue build, each with a TAT advance equal to
the debits:

| Level | Rate (b/s at 333 MHz) | Passed bytes | R x t (bytes) | Below upper bound by | Above lower bound by |
| --- | --- | --- | --- | --- | --- |
| queue | 8.00e3 | 22,082 | 6 | 5,572 | 31,291 |
| queue | 2.27e7 | 38,448 | 17,020 | 6,220 | 30,643 |
| queue | 2.00e11 | 150,662,194 | 150,154,706 | 14,339 | 516,704 |
| node | 8.00e3 | 49,072 | 6 | 43,094 | 58,281 |
| node | 2.27e7 | 50,776 | 17,020 | 58,404 | 42,971 |
| node | 2.00e11 | 150,670,261 | 150,155,682 | 71,760 | 523,795 |
| port | 8.00e3 | 49,072 | 6 | 43,094 | 58,281 |
| port | 2.27e7 | 51,856 | 17,021 | 57,324 | 44,051 |
| port | 2.00e11 | 150,695,330 | 150,155,456 | 46,465 | 549,089 |

#### Coverage, proofs and mutants

| Figure | Result | Required | Measured by |
| --- | --- | --- | --- |
| RTL line coverage | 659 of 659 (100%) | 90% | `make coverage` |
| RTL branch coverage | 319 of 320 (99.7%) | 90% | `make coverage` |
| Covergroup bins and cover properties | 109 of 110, and the known miss `deep` of `backlog_cg` | every point | `make coverage` |
| Update forwarding and the node loop equal the ops applied one at a time | proved, k-induction depth 3 | proved | `make formal` |
| Exclusive ownership and exact eligibility of every selection | proved, k-induction depth 2 | proved | `make formal` |
| Every head taken is dequeued once, no dequeue without a head | proved, k-induction depth 2 | proved | `make formal` |
| A selectable queue is chosen within Q + Q / 1,024 + 1 counted cycles | proved at Q = 32, k-induction depth 2 | proved | `make formal` |
| A flagged entity is on exactly one list, in a walker or in a re-insert queue | proved, k-induction depth 1 | proved | `make formal` |
| A listed entity is released or dropped within L max of its wake, and within 32 S + L max after a refill | proved at E = 4, k-induction depth 1 | proved | `make formal` |
| Mutants (rows M31 to M62, M48 left out) | 28 of 31 killed, M47, M54 and M62 proved equivalent, none waived | each killed or proved, at most two waived | `make mutants`, `make mutants-equiv` |

The proofs run at 32 queues in 2 nodes and on a calendar of 4 entities and
16 slots. Their methods, assumptions and limits are in `formal/README.rst`.

#### Synthesis

Synthesis is at the ASAP7 slow corner (RVT cells) against a 3,000 ps clock,
with the constraints of `syn/jt_shp_top.sdc`. The slack is that of the
synthesized netlist, an estimate until layout.

| Figure | 4,096 queues (`make synth-shp`) | 1,024 queues (`make synth-shp-1k`) |
| --- | --- | --- |
| Worst setup slack | +1,178.6 ps | +1,417.9 ps |
| Worst path | node calendar, a walker's re-insert queue to the list choice of the insert port | the same path |
| Cells | 377,036 | 141,220 |
| Macros | 600 fakeregfile_64x64 | 148 fakeregfile_64x64 |

Worst endpoint slack by unit at 4,096 queues (`make synth-shp`), in ps:

| hin | sel | mem | upd | qcal | ncal | csr |
| --- | --- | --- | --- | --- | --- | --- |
| 1,615.3 | 1,339.9 | 1,501.6 | 1,445.3 | 1,220.8 | 1,178.6 | 1,393.6 |

The three loops of the plan close in one cycle: the selection loop (no
endpoint of jt_shp_sel below 1,339 ps of slack), the node loop of jt_shp_upd
(none below 1,445 ps) and the calendar pointer walk (none of either calendar
below 1,178 ps).

#### Layout at 1,024 queues

`make pnr-shp` synthesizes the 1,024-queue build, places and routes the whole
block under the OpenROAD flow scripts from `syn/pnr/shaper.mk` and
`syn/jt_shp_top.sdc`, with the policer's sign-off script, and times the
layout at the WC and BC corners with separate minimum and maximum delays on
every port. It then proves the synthesized and routed netlists equal to the
RTL and runs the gate-level smoke test on both from unknown register and
memory contents. Every criterion passes.

No reduced build of the shaper comes under the 40,000 cells at which the
requirements allow a layout at a reduced size or unit by unit: below 1,024
queues the node and calendar memories fall under the macro threshold and
become flops with wide read muxes, so the 64-queue build alone has 71,200
cells and the 512-queue build 108,053. We therefore lay out the whole block at
the plan's 1,024 queues, which times the paths between the units and the ports
as they are. The layout step takes under ten minutes with three threads.
`make pnr-shp SHP_PNR_SIZE=512` runs the same steps at 512 queues, which also
passes every criterion (setup +1,086.5 / +1,411.6 ps, hold +48.3 / +15.0 ps at
WC / BC).

| Criterion | Result (`make pnr-shp`) | Target |
| --- | --- | --- |
| Nets routed | 174,283 of 174,283 | all |
| Router DRC violations | 0 | 0 |
| Setup slack, WC / BC | +920.9 ps / +1,209.5 ps | at least 0 at 3,000 ps |
| Hold slack, WC / BC | +52.6 ps / +10.8 ps | at least 0 |
| Paths from an input to an output | 0 | 0 |
| Slew, capacitance and fan-out violations | 0 | 0 |
| Synthesized and routed netlists equal to the RTL | both proved | proved |
| Gate-level smoke test from X, synthesized and routed netlists | both pass, control outputs known after reset | pass |

The worst setup path at WC runs from the `s_axi_arready` register to its
output, and the worst register-to-register path has +1,210.6 ps. The worst
hold path at BC ends at a dequeue output. The layout has 153,928 standard
cells and 148 macros on a 400 um by 400 um die. The node calendars'
next-pointer and wake memories (the wake memories hold exactly 4,096 bits) and
the walkers' re-insert queues are flops, and every other memory is on macros.

## Documents

- The interface specifications (`doc/interface.rst` for the policer,
  `doc/shaper_interface.rst` for the shaper) give the ports, timing,
  arithmetic, registers and commands.
- The microarchitecture notes (`doc/microarchitecture.rst`,
  `doc/shaper_microarchitecture.rst`) cover the pipelines, memories and
  forwarding, and the shaper's calendar.
- The design review (`doc/design_review.rst`) lists the review findings of
  both blocks and the tests that cover them, and the test plans
  (`doc/test_plan.rst`, `doc/shaper_test_plan.rst`) map features to tests and
  cover points.
- The register headers (`sw/jt_regs.h`, `sw/jt_shp_regs.h`) give software the
  register maps.
- The tool notes (`tools/README.rst`) say which tool runs each step, with
  versions. The proofs, coverage and mutants are described beside their
  scripts in `formal/`, `dv/coverage/` and `dv/mutants/`.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make elab`,
`make test`, `make formal`, `make coverage` and `make mutants` for both
blocks. `.ci/run` installs what the flow needs and calls it. Synthesis
(`make synth` and `make synth-1k` for the policer, `make synth-shp` and
`make synth-shp-1k` for the shaper), the layouts (`make pnr`, `make pnr-shp`)
and the equivalence proofs of three mutant rows (`make mutants-equiv`) run
outside CI. The tool notes in `tools/` say which tool runs each step.
`.ci/run` on a fresh clone took 32 minutes on 8 cores, of which the tests took about
12, the proofs 4 and the coverage runs 18.

## Known issues

### Policer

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
- The hold slack of the layout at the fast corner is +10.8 ps
  (`make pnr-shp`). The macros have one timing view, used at both corners.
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
