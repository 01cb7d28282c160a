Jesolo-TCM measured results
===========================

We measured both blocks at a 333 MHz clock (3,000 ps) in ASAP7, on the builds
named with each figure, and every figure names the make target that measured
it. The README holds the targets and a summary of these figures, and the
known issues.

Policer
-------

Tests
~~~~~

``make test`` runs 105 policer unit and top-level tests on fixed seeds, in
about three minutes on 8 cores. Each top-level test checks every verdict and
its latency against the reference model and ends by comparing the state and
counters of every meter with the model, all 32,768 in the full build. The host
model drives the write address, write data and read channels on their own,
holds the response channels back at random and offers accesses side by side,
and every response is checked against the register rules. The ``soak`` runs
mix every command, limit change, time load and reset with traffic and holds.
The tests are listed by feature in the Jesolo-TCM test plan, section Features.

Accuracy
~~~~~~~~

The accuracy runs (``make test``, test ``accuracy``) saturate one meter with
random 64 to 9,216-byte frames for 2,000,000 cycles at 16 rates, on the small
build (20-bit time base) and on the 1,024-meter build (32-bit time base). They
start with an empty bucket, so that no credit is lost to the cap and the
credited total can be checked exactly. At every rate the credited tokens
(green bytes times 2^36 plus the committed bucket) equal CIR times the elapsed
clocks exactly, and the green bytes stay within CBS plus one maximum frame
plus CIR times the elapsed time.

Small build (``make test``, ``accuracy``):

.. list-table::
   :header-rows: 1

   * - Rate (b/s at 333 MHz)
     - CIR M, E
     - Green bytes
     - Bound (bytes)
     - Credited = product (2^-36 B)
   * - 8.00e3
     - 206365, 0
     - 0
     - 16,786,437
     - 412,760,954,750
   * - 2.49e4
     - 160610, 2
     - 0
     - 16,786,449
     - 1,284,970,584,040
   * - 7.75e4
     - 249999, 3
     - 0
     - 16,786,489
     - 4,000,261,998,888
   * - 2.41e5
     - 194569, 5
     - 128
     - 16,786,612
     - 12,453,293,895,328
   * - 7.51e5
     - 151429, 7
     - 519
     - 16,786,995
     - 38,767,762,291,200
   * - 2.34e6
     - 235709, 8
     - 1,705
     - 16,788,187
     - 120,690,973,078,528
   * - 7.28e6
     - 183447, 10
     - 5,447
     - 16,791,898
     - 375,722,561,516,544
   * - 2.27e7
     - 142774, 12
     - 16,960
     - 16,803,452
     - 1,169,719,229,251,584
   * - 7.06e7
     - 222236, 13
     - 52,937
     - 16,839,419
     - 3,641,345,834,778,624
   * - 2.20e8
     - 172962, 15
     - 164,934
     - 16,951,392
     - 11,336,099,110,060,032
   * - 6.84e8
     - 134613, 17
     - 513,464
     - 17,299,983
     - 35,291,077,971,148,800
   * - 2.13e9
     - 209533, 18
     - 1,598,682
     - 18,385,165
     - 109,864,206,243,725,312
   * - 6.63e9
     - 163075, 20
     - 4,976,716
     - 21,763,632
     - 342,030,681,636,864,000
   * - 2.06e10
     - 253836, 21
     - 15,494,127
     - 32,280,822
     - 1,064,766,493,352,263,680
   * - 6.42e10
     - 197556, 23
     - 48,234,977
     - 65,022,000
     - 3,314,723,068,688,990,208
   * - 2.00e11
     - 153754, 25
     - 150,160,905
     - 166,950,560
     - 10,319,200,395,905,204,224

1,024-meter build (``make test``, ``accuracy``):

.. list-table::
   :header-rows: 1

   * - Rate (b/s at 333 MHz)
     - CIR M, E
     - Green bytes
     - Bound (bytes)
     - Credited = product (2^-36 B)
   * - 8.00e3
     - 206365, 0
     - 0
     - 16,786,437
     - 412,762,192,940
   * - 2.49e4
     - 160610, 2
     - 0
     - 16,786,449
     - 1,284,968,014,280
   * - 7.75e4
     - 249999, 3
     - 0
     - 16,786,489
     - 4,000,217,999,064
   * - 2.41e5
     - 194569, 5
     - 128
     - 16,786,612
     - 12,453,206,728,416
   * - 7.51e5
     - 151429, 7
     - 516
     - 16,786,995
     - 38,768,537,607,680
   * - 2.34e6
     - 235709, 8
     - 1,748
     - 16,788,187
     - 120,692,662,640,640
   * - 7.28e6
     - 183447, 10
     - 5,397
     - 16,791,898
     - 375,730,263,355,392
   * - 2.27e7
     - 142774, 12
     - 17,000
     - 16,803,452
     - 1,169,698,176,368,640
   * - 7.06e7
     - 222236, 13
     - 52,905
     - 16,839,419
     - 3,641,349,475,893,248
   * - 2.20e8
     - 172962, 15
     - 164,921
     - 16,951,394
     - 11,336,178,456,723,456
   * - 6.84e8
     - 134613, 17
     - 513,458
     - 17,299,972
     - 35,290,301,635,362,816
   * - 2.13e9
     - 209533, 18
     - 1,598,578
     - 18,385,171
     - 109,864,590,738,456,576
   * - 6.63e9
     - 163075, 20
     - 4,976,830
     - 21,763,595
     - 342,028,116,688,896,000
   * - 2.06e10
     - 253836, 21
     - 15,494,137
     - 32,281,016
     - 1,064,779,801,669,140,480
   * - 6.42e10
     - 197556, 23
     - 48,235,924
     - 65,023,133
     - 3,314,800,958,021,566,464
   * - 2.00e11
     - 153754, 25
     - 150,154,667
     - 166,943,878
     - 10,318,741,233,500,946,432

Three more runs of each build check the other terms. On the small build they
start full at a CBS of 100,000 bytes, where the burst term of the bound
matters (``make test``, ``accuracy``):

.. list-table::
   :header-rows: 1

   * - Rate (b/s at 333 MHz)
     - Green bytes
     - Bound (bytes)
   * - 2.34e6
     - 101,712
     - 110,972
   * - 6.84e8
     - 613,436
     - 622,756
   * - 2.00e11
     - 150,249,297
     - 150,268,690

On the 1,024-meter build they start the time base at 0xFFF0BDC0, so that it
wraps during the run, and the credited total again equals the product
(``make test``, ``accuracy``):

.. list-table::
   :header-rows: 1

   * - Rate (b/s at 333 MHz)
     - Credited = product (2^-36 B)
   * - 8.00e3
     - 412,759,716,560
   * - 7.06e7
     - 3,641,309,423,632,384
   * - 2.00e11
     - 10,319,303,578,467,958,784

Synthesis
~~~~~~~~~

Synthesis is at the ASAP7 slow corner (RVT cells) against a 3,000 ps clock.
Wide nets are buffered during synthesis, before placement, so the slack is an
estimate until layout.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size (``make synth``)
     - 1,024 meters (``make synth-1k``)
   * - Worst setup slack
     - +401.5 ps
     - +686.3 ps
   * - Worst path
     - hold input to a read-mux register of the profile memory
     - hold input to a counter macro write enable
   * - Cells
     - 193,229
     - 49,692
   * - Macros
     - 3,632 (48 fakeram7_2048x39, 3,584 fakeregfile_64x64)
     - 115 (3 and 112)

Worst endpoint slack by unit at full size (``make synth``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
   * - ``jt_ing``
     - 521.1
   * - ``jt_swp``
     - 573.0
   * - ``jt_csr``
     - 458.7
   * - ``jt_mem``
     - 401.5
   * - ``jt_haz``
     - 435.3
   * - ``jt_acc``
     - 536.9
   * - ``jt_dec``
     - 479.4
   * - ``jt_cnt``
     - 481.8

The same-meter loop closes in one cycle, because no endpoint of ``jt_dec`` has
less than 479 ps of slack.

Layout
~~~~~~

``make pnr`` synthesizes the 1,024-meter build, places and routes it under the
OpenROAD flow scripts from ``syn/pnr/config.mk`` and ``syn/jt_top.sdc``,
extracts the routed parasitics, and times the layout at the WC and BC corners
with separate minimum and maximum delays on every port. It then proves the
synthesized and routed netlists equal to the RTL and runs the gate-level smoke
test on both from unknown register and memory contents. Every criterion
passes.

.. list-table::
   :header-rows: 1

   * - Criterion
     - Result (``make pnr``)
     - Target
   * - Nets routed
     - 71,013 of 71,013
     - all
   * - Router DRC violations
     - 0
     - 0
   * - Setup slack, WC / BC
     - +487.8 ps / +587.9 ps
     - at least 0 at 3,000 ps
   * - Hold slack, WC / BC
     - +62.2 ps / +25.1 ps
     - at least 0
   * - Hold input to 8,893 flops, setup WC / BC
     - +487.8 ps / +601.2 ps
     - at least 0 with a 2,000 ps input delay
   * - Hold input to 230 macro enables, setup WC / BC
     - +524.3 ps / +587.9 ps
     - at least 0 with a 2,000 ps input delay
   * - Hold input, hold slack WC / BC
     - +65.2 ps / +146.3 ps (worst of flops and macros)
     - at least 0
   * - Paths from an input to an output
     - 0
     - 0
   * - Slew, capacitance and fan-out violations
     - 0
     - 0
   * - Synthesized and routed netlists equal to the RTL
     - both proved
     - proved
   * - Gate-level smoke test from X, synthesized and routed netlists
     - both pass, control outputs known after reset
     - pass

The worst setup path at WC runs from the hold input to a register of
``jt_haz`` that holds the decision stage's base. The hold input reaches a pin
of every one of the 115 macros. The layout has 55,215 standard cells and 115
macros on a 357.6 um by 357.6 um die, and the layout step took seven minutes
with 5 threads on a shared machine.

Egress shaper
-------------

Tests
~~~~~

``make test`` runs 166 shaper runs on fixed seeds: unit testbenches of the
calendar and the update pipeline, random and directed top-level tests on the
64-queue and 1,024-queue builds, and ``smoke``, ``all_queues`` and
``refill_parked`` on the 4,096-queue build. Fourteen of them start the design
from X instead of a random state. Bound checkers assert the calendar lateness,
the flag invariant, every calendar entry's place, the forwarded TATs against
the ops applied one at a time and the selection bound in every run, and an
unknown value fails every compare of the testbenches. The scoreboard's checks
are listed in the Jesolo-TCM egress shaper test plan, section Checks in every
top-level test, and the runs from X in its section Runs from X.

Accuracy
~~~~~~~~

The accuracy runs (``make test``, tests ``accuracy_queue``,
``accuracy_node`` and ``accuracy_port``) saturate one queue, one node of 16
queues or the port with random 64 to 9,216-byte frames for 2,000,000 cycles.
They run at 16 rates on the 64-queue build, and at the slowest, a middle and
the fastest rate on the 1,024-queue build, whose calendar turns every 32,768
clocks. At every rate and level the passed bytes stay below B + R x t plus one
frame (plus D + 1 frames for a node or the port) and above R x t less one
frame, and the TAT advance equals the exact sum of the debits. The lower bound
leaves out the lateness credit that the specification allows.

Queue runs on the 64-queue build (``make test``, ``accuracy_queue``):

.. list-table::
   :header-rows: 1

   * - Rate (b/s at 333 MHz)
     - M, E
     - tau (clocks)
     - Passed bytes
     - R x t (bytes)
     - Below upper bound by
     - Above lower bound by
     - TAT advance - debits
   * - 8.00e3
     - 166500, 25
     - 6,137,856,000
     - 23,894
     - 6
     - 3,760
     - 33,103
     - 0
   * - 2.49e4
     - 213933, 23
     - 1,971,608,558
     - 18,641
     - 19
     - 9,025
     - 27,838
     - 0
   * - 7.75e4
     - 137440, 22
     - 633,322,174
     - 19,283
     - 58
     - 8,423
     - 28,440
     - 0
   * - 2.41e5
     - 176594, 20
     - 203,436,415
     - 23,149
     - 181
     - 4,680
     - 32,183
     - 0
   * - 7.51e5
     - 226903, 18
     - 65,348,059
     - 21,751
     - 564
     - 6,461
     - 30,402
     - 0
   * - 2.34e6
     - 145772, 17
     - 20,991,172
     - 21,133
     - 1,756
     - 8,271
     - 28,592
     - 0
   * - 7.28e6
     - 187300, 15
     - 6,742,806
     - 25,617
     - 5,467
     - 7,498
     - 29,365
     - 0
   * - 2.27e7
     - 240659, 13
     - 2,165,931
     - 42,809
     - 17,021
     - 1,859
     - 35,004
     - 0
   * - 7.06e7
     - 154610, 12
     - 695,743
     - 72,844
     - 52,987
     - 7,790
     - 29,073
     - 0
   * - 2.20e8
     - 198655, 10
     - 223,487
     - 187,371
     - 164,955
     - 5,231
     - 31,632
     - 0
   * - 6.84e8
     - 255249, 8
     - 71,789
     - 532,350
     - 513,521
     - 8,818
     - 28,045
     - 0
   * - 2.13e9
     - 163983, 7
     - 23,060
     - 1,620,494
     - 1,598,674
     - 5,828
     - 31,035
     - 0
   * - 6.63e9
     - 210699, 5
     - 7,407
     - 5,002,229
     - 4,976,791
     - 2,208
     - 34,654
     - 0
   * - 2.06e10
     - 135362, 4
     - 2,379
     - 15,513,261
     - 15,493,357
     - 7,740
     - 29,120
     - 0
   * - 6.42e10
     - 173924, 2
     - 764
     - 48,252,567
     - 48,232,928
     - 8,001
     - 28,854
     - 0
   * - 2.00e11
     - 223473, 0
     - 698
     - 150,200,236
     - 150,154,255
     - 15,637
     - 55,196
     - 0

The node and port runs on the 64-queue build keep these smallest margins
(``make test``, ``accuracy_node`` and ``accuracy_port``):

.. list-table::
   :header-rows: 1

   * - Level
     - Below upper bound by at least
     - Above lower bound by at least
   * - node
     - 38,323
     - 35,352
   * - port
     - 36,209
     - 31,304

Runs on the 1,024-queue build, each with a TAT advance equal to the debits
(``make test``, ``accuracy_queue``, ``accuracy_node`` and ``accuracy_port``):

.. list-table::
   :header-rows: 1

   * - Level
     - Rate (b/s at 333 MHz)
     - Passed bytes
     - R x t (bytes)
     - Below upper bound by
     - Above lower bound by
   * - queue
     - 8.00e3
     - 22,082
     - 6
     - 5,572
     - 31,291
   * - queue
     - 2.27e7
     - 38,448
     - 17,020
     - 6,220
     - 30,643
   * - queue
     - 2.00e11
     - 150,662,194
     - 150,154,706
     - 14,339
     - 516,704
   * - node
     - 8.00e3
     - 49,072
     - 6
     - 43,094
     - 58,281
   * - node
     - 2.27e7
     - 50,776
     - 17,020
     - 58,404
     - 42,971
   * - node
     - 2.00e11
     - 150,670,261
     - 150,155,682
     - 71,760
     - 523,795
   * - port
     - 8.00e3
     - 49,072
     - 6
     - 43,094
     - 58,281
   * - port
     - 2.27e7
     - 51,856
     - 17,021
     - 57,324
     - 44,051
   * - port
     - 2.00e11
     - 150,695,330
     - 150,155,456
     - 46,465
     - 549,089

Synthesis
~~~~~~~~~

Synthesis is at the ASAP7 slow corner (RVT cells) against a 3,000 ps clock,
with the constraints of ``syn/jt_shp_top.sdc``. The slack is that of the
synthesized netlist, an estimate until layout.

.. list-table::
   :header-rows: 1

   * - Figure
     - 4,096 queues (``make synth-shp``)
     - 1,024 queues (``make synth-shp-1k``)
   * - Worst setup slack
     - +1,034.1 ps
     - +1,111.2 ps
   * - Worst path
     - queue calendar, a walker's re-insert queue to the list choice of the insert port
     - the same path
   * - Cells
     - 396,620
     - 142,285
   * - Macros
     - 600 fakeregfile_64x64
     - 148 fakeregfile_64x64

Worst endpoint slack by unit at 4,096 queues (``make synth-shp``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
   * - ``jt_shp_hin``
     - 1,523.2
   * - ``jt_shp_sel``
     - 1,359.5
   * - ``jt_shp_mem``
     - 1,554.5
   * - ``jt_shp_upd``
     - 1,450.2
   * - ``jt_shp_cal``, queue calendar
     - 1,034.1
   * - ``jt_shp_cal``, node calendar
     - 1,074.6
   * - ``jt_shp_csr``
     - 1,313.4

The three loops of the plan close in one cycle: the selection loop (no
endpoint of ``jt_shp_sel`` below 1,359 ps of slack), the node loop of
``jt_shp_upd`` (none below 1,450 ps) and the calendar pointer walk (none of
either calendar below 1,034 ps).

Layout
~~~~~~

``make pnr-shp`` synthesizes the 1,024-queue build, places and routes the
whole block under the OpenROAD flow scripts from ``syn/pnr/shaper.mk`` and
``syn/jt_shp_top.sdc`` with the policer's sign-off script, and times the
layout at the WC and BC corners with separate minimum and maximum delays on
every port. It then proves the synthesized and routed netlists equal to the
RTL and runs the gate-level smoke test on both from unknown register and
memory contents. Every criterion passes.

We lay out the whole block at the plan's 1,024 queues, because no reduced
build comes under the 40,000 cells at which the requirements allow a layout at
a reduced size or unit by unit (design review, section Egress shaper, finding
P3). This also times the paths between the units and the ports as they are.
The layout step took twelve minutes with 5 threads on a shared machine.

.. list-table::
   :header-rows: 1

   * - Criterion
     - Result (``make pnr-shp``)
     - Target
   * - Nets routed
     - 172,273 of 172,273
     - all
   * - Router DRC violations
     - 0
     - 0
   * - Setup slack, WC / BC
     - +995.4 ps / +1,310.1 ps
     - at least 0 at 3,000 ps
   * - Hold slack, WC / BC
     - +43.4 ps / +6.1 ps
     - at least 0
   * - Paths from an input to an output
     - 0
     - 0
   * - Slew, capacitance and fan-out violations
     - 0
     - 0
   * - Synthesized and routed netlists equal to the RTL
     - both proved
     - proved
   * - Gate-level smoke test from X, synthesized and routed netlists
     - both pass, control outputs known after reset
     - pass

The worst setup path at WC runs from a read-data register of the host
interface to ``s_axi_rdata``, and the worst register-to-register path has
+1,157.7 ps. The worst hold path at BC ends at a dequeue output
(``shp_qm_deq_queue``). The layout has 151,872 standard cells and 148 macros
on a 398.5 um by 398.5 um die. The node calendars' next-pointer and wake
memories (the wake memories hold exactly 4,096 bits) and the walkers'
re-insert queues are flops, and every other memory is on macros.

``make pnr-shp SHP_PNR_SIZE=512`` runs the same steps at 512 queues, which
also passes every criterion:

.. list-table::
   :header-rows: 1

   * - Criterion
     - Result (``make pnr-shp SHP_PNR_SIZE=512``)
   * - Setup slack, WC / BC
     - +1,098.3 ps / +1,384.5 ps
   * - Hold slack, WC / BC
     - +43.6 ps / +13.0 ps

ACL lookup
----------

Tests
~~~~~

``make test`` runs 113 ACL runs on fixed seeds, about 47 CPU-minutes on a
loaded machine: the unit
testbenches of the tree level and the bucket row (three seeds each), and
top-level tests on the small, reduced and reference builds. Every result of
every top-level run is compared bit for bit with the table model and checked
for its latency, and the edit tests also check every result with the rule
model. The tests are listed by feature in the Jesolo-TCM ACL lookup test
plan.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured (``make test``)
   * - Latency
     - exactly 31 unheld cycles on the reduced and reference builds and 23
       on the small build, on every key of every run
   * - Results
     - one per taken key, in order, in every run, including ``random`` with a
       command every 27 to 30 cycles (the highest rate the host's staging
       writes allow) and ``capacity`` with 7,932 commands back to back
   * - Longest wait of a command for its slot
     - 1,022 unheld cycles with an idle slot every 1,024
   * - Command completion
     - ``STATUS`` sampled in every cycle of every command's flight, on every
       table, reads and writes, with a hold at each offset of the flight and
       with random holds, on all three builds (``status_every_cycle``, 1,012
       cases on the reference build)
   * - Edits under traffic of one key per clock
     - 13,614: 12,597 in ``edit_random``, 726 in ``row_reuse`` and 291
       whole-list swaps in ``swap_spill``, of which 8,297 ran with idle slots
       only at the limit of one in 1,024 (the reference build's 191 in
       ``edit_random`` seed 2 among them) and 5,317 with an idle slot every 32
       or 64 cycles. 149 resets fell in the middle of edits, and
       ``GLOBAL_DEFAULT`` changed under edits with keys of disabled and
       out-of-range lists in flight. No result outside the old and new best,
       and no key changed back.
   * - Exhaustive edits
     - 28,283 edits in ``edit_exhaustive``, every key of the case
       checked after every single write
   * - Results checked by the rule model
     - 71,893,721, 0 errors
   * - Resets in a write's flight
     - 82 a run on the small build and 138 on the reduced, in every unheld
       cycle from the slot to the cycle after the write on every table and
       in and after a hold of the write cycle (``reset_write``). Every
       target read back as its old or new entry whole, every other entry read
       back as the model has it, and the bound checkers saw no write address,
       data or select decode change between the fall of ``rst_n`` and the
       next edge.

Capacity
~~~~~~~~

``capacity`` (``make test``, reference build) loads generated access-list-like
sets into the firmware model at the reference sizes and, for the first set,
into the design under traffic. The tree builder chooses a node's cut bits
greedily, one at a time, and then swaps bits within the node's set while that
lowers the copies plus twice the largest child. Rules that fix only one
address are still copied into many leaves, and the bucket rows or the tree
depth run out first. The figures depend on the generator's mix (seed 1
below). The table gives the builder with the refinement and, in brackets, the
greedy builder alone.

.. list-table::
   :header-rows: 1

   * - Set
     - As one list
     - As lists of 500 rules
   * - 1,000 rules
     - fits: 968 rules in the tree to depth 4, 32 in the spill, 778 (816) of
       2,048 rows, 5.76 (5.96) bucket copies per tree rule, level entries 32,
       494, 638 and 162 of 4,096, loaded with 7,932 (8,168) writes
     - 2 lists, 857 (902) rows, 6,170 (6,336) bucket copies, 32 spill entries
   * - 4,000 rules
     - does not fit (tree depth; bucket rows before), its first 2,812 (2,812)
       rules do
     - 6 lists, 3,000 (3,000) rules placed, 1,400 (1,332) rows, 24 spill
       entries
   * - 8,000 rules
     - does not fit (bucket rows), its first 4,375 (4,500) rules do
     - 10 (11) lists, 5,000 (5,500) rules placed, 1,635 (2,004) rows, 20 (22)
       spill entries

In the 1,000-rule set, 39 rules with 32 or more copies hold 2,083 of the
5,573 ways. The refinement makes ``capacity`` about five times slower
(504 seconds).

Synthesis
~~~~~~~~~

Both builds meet 3,000 ps at the slow corner, so no path needed another
stage. The worst path at both sizes runs from the hold input, which the
constraints let arrive at 2,000 ps, to the chip enables of the bucket way
macros. The figures are those of the design whose table write path keeps its
address and data through a reset.

.. list-table::
   :header-rows: 1

   * - Figure
     - Reference (``make synth-acl``)
     - Reduced (``make synth-acl-reduced``)
   * - Setup slack at 3,000 ps
     - +508.8 ps
     - +651.7 ps
   * - Cells
     - 94,272
     - 76,309
   * - Macros (fakeram7_2048x39)
     - 80
     - 65

Worst endpoint slack by unit, in ps:

.. list-table::
   :header-rows: 1

   * - Unit
     - Reference (``make synth-acl``)
     - Reduced (``make synth-acl-reduced``)
   * - ``u_ing``
     - +665.0
     - +709.6
   * - ``u_root``
     - +641.8
     - +688.9
   * - ``g_level[1]`` to ``g_level[4]``
     - +616.6, +639.6, +619.8, +604.7
     - +695.7, +702.8, +695.3, +704.3
   * - ``u_spl``
     - +646.6
     - +698.7
   * - ``u_bkt``
     - +508.8
     - +651.7
   * - ``u_res``
     - +659.7
     - +704.8
   * - ``u_csr``
     - +616.0
     - +703.0

Layout
~~~~~~

``make pnr-acl`` synthesizes the reduced build (16 lists, 512 entries per
level, 256 bucket rows, 1,024 rule IDs, 16 spill entries), lays it out under
the OpenROAD flow scripts from ``syn/pnr/acl.mk`` and ``syn/jt_acl_top.sdc``,
proves the synthesized and routed netlists equal to the RTL, and runs
``smoke`` and ``four_state`` on both netlists from unknown register and
memory contents. The reference build is synthesized and timed only. The
first layout of the design whose table write path keeps its address and data
through a reset met every criterion, with the flow's own macro placement, so
no second attempt was made.

.. list-table::
   :header-rows: 1

   * - Figure (``make pnr-acl``)
     - Measured
     - Required
   * - Nets routed
     - 91,083 of 91,083
     - all
   * - Router DRC violations
     - 0
     - 0
   * - Setup slack WC / BC
     - +289.0 ps / +361.2 ps
     - at least 0 at 3,000 ps
   * - Hold slack WC / BC
     - +2.1 ps / +24.8 ps
     - at least 0
   * - Hold input to 16,447 flops, setup WC / BC
     - +289.0 ps / +398.4 ps
     - at least 0 with a 2,000 ps input delay
   * - Hold input to 130 enable pins of the 65 macros, setup WC / BC
     - +333.1 ps / +361.2 ps
     - at least 0 with a 2,000 ps input delay
   * - Hold input, hold slack WC / BC (flops, macros)
     - +100.7 ps and +144.1 ps / +208.4 ps and +222.1 ps
     - at least 0
   * - Ports without a minimum or maximum delay
     - 0
     - 0
   * - Paths from an input to an output
     - 0
     - 0
   * - Slew, capacitance and fan-out violations
     - 0
     - 0
   * - Synthesized and routed netlists equal to the RTL
     - both proved
     - proved
   * - ``smoke`` and ``four_state`` from X, synthesized and routed netlists
     - all four pass, every control output and the first result after reset
       known
     - pass

The worst setup path at WC runs from the hold input through fourteen levels
of its buffer tree to an intake slot register, whose data pin also carries
seven hold buffers for the key inputs. The worst hold path at WC runs from a
tag input to the same register, with 2.1 ps to spare. The layout has 87,170
standard cells and 65 macros on a 766 um by 766 um die (core utilization
40%), and the layout step took six and a half minutes with 6 threads beside
a test run.

