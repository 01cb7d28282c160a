Jesolo-TCM interface specification
==================================

Jesolo-TCM is a policer stage for 32,768 meters. It takes at most one
descriptor per clock from the preceding pipeline stage, marks the packet
green, yellow or red under the rules of the meter it names, and hands the
verdict to the following stage exactly 14 unheld cycles later. Each meter runs
srTCM (RFC 2697), trTCM (RFC 2698) or RFC 4115 with its own rates, bursts and
actions. A host programs the meters and reads counters over AXI4-Lite.

This document is what we verify against. Where the text and the RTL disagree,
the text decides which one is fixed.

Parameters
----------

The top level ``jt_top`` has three parameters. The reference configuration is
the default. Tests also run a 1,024-meter build and a small build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Reference
     - 1,024-meter build
     - Small build
   * - ``NUM_METERS`` (N)
     - meters in the table, a power of two from 16 to 32,768
     - 32,768
     - 1,024
     - 16
   * - ``TIME_W`` (T)
     - width of the time base in bits, 16 to 32
     - 32
     - 32
     - 20
   * - ``IDLE_GAP`` (G)
     - the upstream's idle-slot guarantee in unheld cycles
     - 1,024
     - 1,024
     - 16

Ports
-----

Every port is synchronous to ``clk``. Every output is driven by a register, so
no path runs from an input to an output within a cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - core clock (333 MHz in the reference flow)
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released synchronously to ``clk``
   * - ``up_tcm_valid``
     - in
     - 1
     - a descriptor is offered
   * - ``up_tcm_index``
     - in
     - 15
     - meter index
   * - ``up_tcm_length``
     - in
     - 14
     - frame length in bytes
   * - ``up_tcm_precolor``
     - in
     - 2
     - pre-color: 0 green, 1 yellow, 2 red, 3 treated as red
   * - ``up_tcm_tag``
     - in
     - 16
     - opaque tag, returned with the verdict
   * - ``down_tcm_hold``
     - in
     - 1
     - hold from the following stage
   * - ``tcm_down_valid``
     - out
     - 1
     - a verdict is offered
   * - ``tcm_down_color``
     - out
     - 2
     - verdict color: 0 green, 1 yellow, 2 red
   * - ``tcm_down_drop``
     - out
     - 1
     - drop flag
   * - ``tcm_down_tag``
     - out
     - 16
     - the descriptor's tag
   * - ``s_axi_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit byte address, 32-bit data, ``awprot`` and
       ``arprot`` ignored

Descriptor and verdict timing
-----------------------------

A descriptor is taken in a cycle where ``up_tcm_valid`` is high and
``down_tcm_hold`` is low. There is no ready signal. A verdict is delivered in a
cycle where ``tcm_down_valid`` is high and ``down_tcm_hold`` is low.

The verdict of a descriptor taken in cycle c is delivered in the 14th unheld
cycle after c, so with no hold it is delivered in cycle c+14. Verdicts leave in
the order their descriptors were taken, and every taken descriptor gets exactly
one verdict unless a reset intervenes. While the hold is high the verdict ports
keep their values. ``tcm_down_valid`` is low in every cycle that carries no
verdict, and the other verdict outputs are then zero.

The hold freezes the whole packet path but not the time base, the sweeper's
interval timer or the host port.

Traffic limits
--------------

The block relies on two limits of its neighbours. Outside them the buckets of
an idle meter can lose credit (see Sweeper).

- In every G consecutive unheld cycles at least one has no descriptor (an idle
  slot).
- In every window of 2^(T-2) clocks the hold is low in at least 10% of the
  clocks.

Time base
---------

The time base is a T-bit counter. It is zero while ``rst_n`` is low and
advances by one at every rising edge of ``clk`` after reset is released,
whether or not the hold is high, wrapping at 2^T. A value written to the
``TIME`` register is the time base in the cycle the write's response is raised,
and it advances by one every clock from there.

Every op taken into the pipeline gets a timestamp, the value of the time base
in the cycle the op is taken. A descriptor's timestamp is therefore the time
base value in the cycle the descriptor is taken.

Ops
---

The pipeline carries one op per unheld cycle. Only packets produce verdicts.

.. list-table::
   :header-rows: 1

   * - Op
     - When it is taken
     - Meter state
     - Counters
     - Verdict
   * - packet
     - a descriptor is taken, ``ENABLE`` is set and the index is below
       ``METER_LIMIT``
     - accrued and debited
     - the meter's color is counted
     - by the meter's rules
   * - pass
     - a descriptor is taken and ``ENABLE`` is clear, or the index is not
       below ``METER_LIMIT``
     - untouched
     - untouched
     - the pre-color (3 delivered as red) with ENABLE clear, red otherwise,
       drop flag clear
   * - sweep
     - an idle slot granted to the sweeper
     - accrued
     - untouched
     - none
   * - snapshot
     - an idle slot granted to a host command
     - accrued, and copied to the snapshot registers
     - untouched
     - none
   * - commit
     - an idle slot granted to a host commit
     - see Commands
     - untouched
     - none
   * - count
     - an idle slot granted to a host counter read
     - untouched
     - copied to the counter registers, cleared on request
     - none

A descriptor whose index is not below ``METER_LIMIT`` while ``ENABLE`` is set
also adds one to ``ERROR_COUNT``, in the cycle it is taken. With ``ENABLE`` clear no index is checked.

Arithmetic
----------

All bucket arithmetic is exact in units of 2^-36 byte. Nothing is rounded.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - rate
     - mantissa M (18 bits) and exponent E (5 bits), worth M x 2^E units per
       clock
   * - burst (CBS, EBS, PBS)
     - 24-bit byte count, at most 2^24 - 1
   * - cap
     - burst x 2^36 units
   * - bucket
     - 60-bit unsigned, from 0 to its cap
   * - update time
     - T-bit timestamp of the meter's last state op
   * - elapsed
     - (timestamp - update time) mod 2^T
   * - credit
     - min(elapsed x M x 2^E, 2^61 - 1)
   * - adjusted length
     - max(length + length adjust, 0), length adjust a signed value from -32
       to +31
   * - cost
     - adjusted length x 2^36 in byte mode, 2^36 in packet mode

A meter has a committed bucket C with cap CBS and a second bucket X. X is the
excess bucket with cap EBS in srTCM and RFC 4115, and the peak bucket with cap
PBS in trTCM. The second rate field holds EIR in RFC 4115 and PIR in trTCM and
is ignored in srTCM.

Accrual
~~~~~~~

Every state op (packet, sweep, snapshot, commit) first accrues the meter to its
own timestamp. With Cc the credit at CIR and Cx the credit at the second rate:

.. list-table::
   :header-rows: 1

   * - Mode
     - Committed bucket
     - Second bucket
   * - srTCM
     - C' = min(C + Cc, CBS cap)
     - X' = min(X + O, EBS cap)
   * - trTCM
     - C' = min(C + Cc, CBS cap)
     - X' = min(X + Cx, PBS cap)
   * - RFC 4115
     - C' = min(C + Cc, CBS cap)
     - X' = min(X + Cx + k O, EBS cap)

O = max(C + Cc - CBS cap, 0) is the overflow of the committed bucket, and k is
the meter's coupling flag. The update time becomes the op's timestamp.

Because the rate is constant between commits, an accrual split at any time
gives the same buckets as one accrual over the whole interval, caps and
coupling included. Sweeps and snapshots therefore never change a verdict.

Decision
~~~~~~~~

After accrual a packet of cost B is marked with the accrued buckets C' and X'.
In color-blind operation the pre-color is ignored. In color-aware operation a
pre-color of 3 counts as red.

.. list-table::
   :header-rows: 1

   * - Mode
     - Green
     - Yellow
     - Red
   * - srTCM, RFC 4115
     - C' >= B, and the pre-color is green or the meter is color-blind.
       C' is debited by B
     - not green, X' >= B, and the pre-color is not red or the meter is
       color-blind. X' is debited by B
     - otherwise, nothing debited
   * - trTCM
     - X' >= B, C' >= B, and the pre-color is green or the meter is
       color-blind. Both are debited by B
     - X' >= B, and not green, and the pre-color is not red or the meter is
       color-blind. X' is debited by B
     - otherwise, nothing debited

A red packet keeps its accrual and its timestamp becomes the update time. A
frame whose cost is larger than both caps is always red and leaves the buckets
full. A cost of zero is always within the committed bucket.

Actions
~~~~~~~

Each meter has an action for each of its colors. The verdict color and the drop
flag follow from the action of the meter's color.

.. list-table::
   :header-rows: 1

   * - Action
     - Code
     - Verdict color
     - Drop flag
   * - pass
     - 0
     - the pre-color (3 delivered as red)
     - 0
   * - remark
     - 1
     - the meter's color
     - 0
   * - drop
     - 2
     - the meter's color
     - 1

Counters
--------

Each meter has three counter pairs, one per color, each a 32-bit packet count
and a 40-bit byte count. A packet op adds one packet and its adjusted length in
bytes (in both byte and packet mode) to the pair of the meter's color, before
the action is applied. Counts wrap at 2^32 and 2^40. Pass ops are not counted.

A counter read returns the counts of every packet op taken before the count op
and of none taken after it. With the clear option the counts are set to zero in
the same read-modify-write, so packets taken after the count op count from
zero. No packet is lost or counted twice across a read-and-clear.

Register map
------------

Registers are 32 bits wide at the byte offsets below. Reserved bits read as
zero. The header ``sw/jt_regs.h`` gives the same map to software.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4A54434D
     - block identification
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - [4:0] log2 N, [13:8] T, [31:16] G
   * - 0x008
     - ``CONTROL``
     - RW
     - 0
     - [0] ``ENABLE``, metering on
   * - 0x00C
     - ``STATUS``
     - RO, W1C
     - 1
     - [0] ``INIT_BUSY``, [1] ``CMD_BUSY``, [2] ``LATE`` (sticky, write 1 to
       clear)
   * - 0x010
     - ``METER_LIMIT``
     - RW
     - N
     - [15:0] descriptors with an index below this value are metered
   * - 0x014
     - ``SWEEP_INTERVAL``
     - RW
     - I max
     - clocks between owed sweeps, 1 to I max
   * - 0x018
     - ``TIME``
     - RW
     - 0
     - the time base
   * - 0x01C
     - ``ERROR_COUNT``
     - RO, write clears
     - 0
     - out-of-range descriptors, saturating at 2^32 - 1
   * - 0x020
     - ``COMMAND``
     - RW
     - 0
     - [15:0] meter, [19:16] opcode; reads the last accepted command
   * - 0x024
     - ``COMMAND_TIME``
     - RO
     - 0
     - timestamp of the last command's final slot op
   * - 0x040
     - ``PROFILE_MODE``
     - RW
     - 0
     - staged profile, layout below
   * - 0x044
     - ``PROFILE_CIR``
     - RW
     - 0
     - [17:0] M, [28:24] E
   * - 0x048
     - ``PROFILE_EIR``
     - RW
     - 0
     - [17:0] M, [28:24] E (EIR, or PIR in trTCM)
   * - 0x04C
     - ``PROFILE_CBS``
     - RW
     - 0
     - [23:0] bytes
   * - 0x050
     - ``PROFILE_EBS``
     - RW
     - 0
     - [23:0] bytes (EBS, or PBS in trTCM)
   * - 0x080 to 0x090
     - ``SNAP_MODE`` to ``SNAP_EBS``
     - RO
     - 0
     - the profile captured by the last snapshot or commit, same layout as
       0x040 to 0x050
   * - 0x094, 0x098
     - ``SNAP_COMMITTED_LO``, ``_HI``
     - RO
     - 0
     - committed bucket bits [31:0] and [59:32]
   * - 0x09C, 0x0A0
     - ``SNAP_EXCESS_LO``, ``_HI``
     - RO
     - 0
     - second bucket bits [31:0] and [59:32]
   * - 0x0A4
     - ``SNAP_TIME``
     - RO
     - 0
     - update time
   * - 0x0C0, 0x0C4, 0x0C8
     - ``COUNT_GREEN_PACKETS``, ``_BYTES_LO``, ``_BYTES_HI``
     - RO
     - 0
     - green packets, bytes [31:0], bytes [39:32]
   * - 0x0CC, 0x0D0, 0x0D4
     - ``COUNT_YELLOW_*``
     - RO
     - 0
     - as green
   * - 0x0D8, 0x0DC, 0x0E0
     - ``COUNT_RED_*``
     - RO
     - 0
     - as green

The maximum sweep interval is I max = 2^(T-3) / N - 2G: 14,336 clocks in the
reference build, 522,240 in the 1,024-meter build and 8,160 in the small build.

``PROFILE_MODE`` and ``SNAP_MODE`` fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - [1:0]
     - mode
     - 0 srTCM, 1 trTCM, 2 RFC 4115
   * - [2]
     - coupling
     - RFC 4115 only, overflow of C feeds the excess bucket
   * - [3]
     - color-aware
     - 0 color-blind, 1 color-aware
   * - [4]
     - packet mode
     - 0 byte mode, 1 packet mode
   * - [9:8], [11:10], [13:12]
     - green, yellow, red action
     - 0 pass, 1 remark, 2 drop
   * - [21:16]
     - length adjust
     - signed, -32 to +31

Access rules
~~~~~~~~~~~~

Every access gets a response. OKAY means the access took effect; SLVERR means
it had no effect at all.

- Offsets are decoded on all 12 address bits, so an address that is not a
  multiple of 4 is unmapped.
- A read of an unmapped offset returns zero with SLVERR. A write to an unmapped
  offset or to a read-only register (``ID``, ``BUILD``, ``COMMAND_TIME``, the
  snapshot and counter registers) is refused with SLVERR.
- A write whose ``wstrb`` is not all ones is refused with SLVERR.
- A write to a profile register with a reserved bit set, a mode or action of
  3, or a burst above 2^24 - 1 is refused with SLVERR.
- Setting ``ENABLE`` while ``INIT_BUSY`` is set is refused with SLVERR.
  Clearing it is always accepted.
- A write to ``TIME`` while ``ENABLE`` is set, or of a value of 2^T or more, is
  refused with SLVERR.
- A write to ``METER_LIMIT`` above N, or to ``SWEEP_INTERVAL`` of zero or
  above I max, is refused with SLVERR. The whole 32-bit value is compared.
- A write to ``STATUS`` clears ``LATE`` where bit 2 is one and is otherwise
  ignored. A late refresh seen in the cycle the clear takes effect leaves
  ``LATE`` set.
- A write to ``ERROR_COUNT`` sets it to zero, whatever the data. An
  out-of-range descriptor taken in the cycle just before the clear's response
  is raised is counted after the clear, so none is lost.
- Reserved bits of ``CONTROL`` and ``COMMAND`` are ignored.

The slave takes one write and one read at a time. From the second cycle after
reset (see Reset), each of ``AWREADY``, ``WREADY`` and ``ARREADY`` is high
exactly while its channel holds no request. It falls at the clock edge that
takes a request and rises again at the edge where the response to it is taken.

A write takes effect at the clock edge that raises its response, so the
register holds the new value in the first cycle BVALID is high. A read samples
the register at the clock edge that raises its response, so it returns the
value of the cycle before RVALID rises. A read and a write whose responses rise
at the same edge therefore see the read return the old value. A descriptor
taken in the first cycle of a ``CONTROL`` or ``METER_LIMIT`` write's response
already sees the new value. A read of ``STATUS`` after the response to a
command write returns ``CMD_BUSY`` set unless the command has already
completed.

Commands
--------

The host writes ``COMMAND`` to run one of the commands below. A command runs
alone. While ``CMD_BUSY`` or ``INIT_BUSY`` is set a further command write is
refused with SLVERR, as is a meter of N or more (for the init command the meter
field is ignored) and an unknown opcode.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Outcome
   * - 1
     - snapshot
     - A snapshot op accrues the meter to its timestamp and copies the
       profile, both buckets and the update time to the snapshot registers.
   * - 2
     - commit
     - Applies the staged profile to the meter, keeping its buckets clamped to
       the new caps.
   * - 3
     - commit with init
     - Applies the staged profile and sets both buckets to the new caps.
   * - 4
     - counter read
     - Copies the meter's three counter pairs to the counter registers.
   * - 5
     - counter read and clear
     - As counter read, and sets the meter's counters to zero atomically.
   * - 6
     - init
     - Writes zero to every profile, bucket and counter of the table.
       Refused while ``ENABLE`` is set.

``CMD_BUSY`` is set when the command write is accepted and clears when its
results are in the readback registers. With the command's last op taken in
cycle g, a snapshot or commit completes at the end of the 10th unheld cycle
after g and a counter read at the end of the 15th, and ``CMD_BUSY`` is clear
from the next cycle (g + 11 and g + 16 with no hold). ``COMMAND_TIME`` then
holds the timestamp of the command's last op. The init command sets both
``CMD_BUSY`` and ``INIT_BUSY``, both clear when the pass ends, and
``COMMAND_TIME`` then holds the time base of the cycle the pass started.
``COMMAND`` reads back the meter and opcode as written, also for init.

Each op of a command other than init waits for at most two idle slots. For the
first op the count starts in the first cycle in which the command's write
response is valid. A commit asks for its commit op only after its snapshot op,
taken in cycle g, has captured the old profile at the end of the 10th unheld
cycle after g, so for the commit op the count starts in the next cycle (g + 11
with no hold). With no descriptors and no sweep owed, a commit whose write
response is first valid in cycle b therefore takes its snapshot op in cycle b
and its commit op in cycle b + 11, the 12th idle slot.

Commit
~~~~~~

A commit copies the staged profile, the meter and the init option when the
command is accepted. Later writes to the staged profile do not affect it.

The commit is one state op at its timestamp t. The meter is accrued to t with
its old profile, then the new profile takes effect. With init both buckets are
set to the new caps. Without init each bucket is clamped to its new cap. The
update time becomes t. Packets taken before the commit op are metered with the
old profile and packets taken after it with the new one, whatever their
distance from the commit in the pipeline. The order is that in which the ops
are taken, which after a load of ``TIME`` can differ from the order of their
timestamps.

After the commit the snapshot registers hold the new profile, the buckets and
the update time t, and ``COMMAND_TIME`` holds t. Before it the commit takes one
snapshot op of its own, which changes no bucket (see Accrual).

Init
~~~~

Init runs after every reset and on command while ``ENABLE`` is clear. On
command it first stops the sweeper and host slot ops and waits until no state
or counter op is in the pipeline. It then writes one word of each memory per
clock, N clocks in all, whether or not the hold is high. ``INIT_BUSY`` is set
from the command write, or from reset, until the last word is written.

After reset the words are written in cycles 2 to N + 1, the first cycle after
reset (see Reset) being cycle 1, and ``INIT_BUSY`` is clear from cycle N + 2.

On command the pass starts in cycle p, whose time base ``COMMAND_TIME`` holds
afterwards. With b the first cycle of the command's write response, p is at
most two cycles after the 15th unheld cycle from b on (b + 16 with no hold),
because an op taken in cycle b - 1 needs that long to leave the pipeline. The
words are written in cycles p + 1 to p + N, and ``INIT_BUSY`` and ``CMD_BUSY``
are clear from cycle p + N + 2.

After init every profile is zero (srTCM, color-blind, byte mode, pass actions,
zero rates and bursts), every bucket and counter is zero, and every update time
is the value of the time base when its word was written. Init leaves the
snapshot and counter registers as they were. While init runs, descriptors are
pass ops, because ``ENABLE`` cannot be set.

A load of ``TIME`` does not adjust any meter. After a load, meters are
initialized or committed with init before metering is enabled.

Sweeper
-------

The sweeper keeps every meter current so that no elapsed time reaches half the
time-base wrap. Every ``SWEEP_INTERVAL`` clocks it owes one more sweep, up to N
owed. A write of ``SWEEP_INTERVAL`` keeps the sweeps already owed, and the next
one becomes owed once the clocks since the last one became owed reach the new
value, or at once if they already have. While it owes a sweep it asks for
idle slots, and each granted slot sweeps the next meter in index order,
wrapping from N-1 to 0. It sweeps every meter of the table, whatever
``METER_LIMIT`` says, and runs whenever init is not running. It has no enable.
While init runs the sweeper owes nothing and its interval count stays at
zero, so it starts after init as after reset, at meter 0.

When the sweeper and a host command both wait for an idle slot they alternate,
so each gets one of every two idle slots.

Within the traffic limits above, every meter is swept at least once in every
N x I + 2^(T-2) clocks, which is below 2^(T-1). N sweeps become owed within
N x I clocks, and at one sweep per two idle slots the backlog needs at most
2NG unheld cycles, which the hold limit places within 2^(T-2) clocks.

A state op that sees an elapsed time of 2^(T-1) or more sets ``LATE``. Within
the traffic limits this never happens for a meter that was initialized or
committed after the last load of ``TIME``.

Reset
-----

Asserting ``rst_n`` clears every control register to its reset value, drops
every op in the pipeline (their verdicts never appear), clears the time base
and starts init. Profile, bucket and counter memories are not reset, but init
overwrites them. While ``rst_n`` is low no descriptor is taken and no AXI
handshake completes, because the ready and valid outputs are low.

Because the reset is asserted asynchronously and the verdict outputs are
registers that it clears, they change as ``rst_n`` falls, at any phase of the
clock. A verdict offered in the cycle in which ``rst_n`` falls can therefore
reach the following stage whole, not at all, or with some bits cleared (a red
verdict with its drop flag can arrive green, with part of its tag). The
following stage must take no verdict in that cycle, for example by holding
(``down_tcm_hold`` high), or must be reset with the block.

The first cycle after reset is the cycle that ends with the first rising edge
of ``clk`` at which ``rst_n`` is high. A descriptor offered in it is taken and
passes with its pre-color (``ENABLE`` is clear). The AXI readies are still low
in that cycle and rise at its closing edge. An AXI request offered in the first
cycle after reset and held is therefore taken at the end of the second cycle,
and the access then completes normally.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - packets to one meter in consecutive cycles
     - each sees the state left by the one before, as if applied one at a
       time in the order taken
   * - sweep or snapshot of a meter with its packets in flight
     - no verdict changes (see Accrual)
   * - commit of a meter with its packets in flight
     - ordered by the cycle taken, as in Commit
   * - packet and count op on one counter row
     - ordered by the slot each was taken in, as in Counters
   * - sweeper and host waiting for a slot
     - they alternate
   * - staged profile written while a commit is busy
     - the commit uses the copy taken when it was accepted
   * - AXI write and read of one register in one cycle
     - as in Access rules
   * - ``ERROR_COUNT`` clear and an out-of-range descriptor
     - as in Access rules
   * - command write while a command or init is busy
     - refused with SLVERR
   * - ``ENABLE`` cleared while packets are in flight
     - packets already taken are metered and counted as usual
