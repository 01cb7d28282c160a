Jesolo-TCM egress shaper interface specification
================================================

The egress shaper schedules one egress port through three levels of token
buckets: queues, nodes of 16 queues, and the port. It decides at most one
dequeue per clock. The packets stay in a queue manager outside the block,
which tells the shaper the length of each queue's head packet. The shaper
chooses a queue whose own bucket, whose node's bucket and the port's bucket
are not in debt, tells the queue manager to dequeue it, and debits the length
from all three buckets. A bucket in debt is put on a calendar that makes it
eligible again once its debt is paid.

This document is what we verify against. Where the text and the RTL disagree,
the text decides which is fixed.

Parameters
----------

The top level ``jt_shp_top`` has two parameters. Every other width follows
from them and from the package ``jt_shp_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Reference
     - Layout build
     - Small build
     - Meaning
   * - ``NUM_QUEUES``
     - 4,096
     - 1,024
     - 64
     - queues Q, a power of two from 64 to 4,096
   * - ``CAL_SLOTS``
     - 4,096
     - 1,024
     - 64
     - calendar slots S, a power of two of at least 16

Queue q belongs to node q / 16, so there are Q / 16 nodes. A slot covers 32
clocks, so a calendar spans 32 S clocks: 131,072 in the reference build.

Ports
-----

Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the one clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously to ``clk``
   * - ``qm_shp_head_valid``
     - in
     - 1
     - a head is offered in this cycle
   * - ``qm_shp_head_queue``
     - in
     - 12
     - its queue
   * - ``qm_shp_head_length``
     - in
     - 14
     - length L of the queue's head packet, 0 to 16,383 bytes
   * - ``shp_qm_deq_valid``
     - out
     - 1
     - dequeue the head of a queue
   * - ``shp_qm_deq_queue``
     - out
     - 12
     - that queue
   * - ``shp_qm_deq_length``
     - out
     - 14
     - the length its head was sent with
   * - ``port_shp_pause``
     - in
     - 1
     - the port asks for no new selections
   * - ``s_axi_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, ``awprot`` and
       ``arprot`` ignored

There is no ready on the head or dequeue ports. The dequeue outputs are driven
from registers and are zero when ``shp_qm_deq_valid`` is low. Every output is
driven from a register, and no output depends on an input in the same cycle.

Head protocol
-------------

A head tells the shaper that a queue holds a packet of the given length at its
front. The queue manager sends a head for a queue when a packet arrives at a
queue that has no head outstanding, and again after each dequeue of a queue
that still holds packets. The shaper dequeues each head exactly once and never
dequeues a queue without an outstanding head. The queue manager cannot
withdraw a head.

A head offered in cycle x is outstanding from cycle x up to the cycle before
its dequeue is on the dequeue port. A head for queue q is taken in cycle x
when no head of q is outstanding in that cycle and q < Q. So a new head may be
offered in the same cycle as the dequeue of the previous one. The answer to a
dequeue may come after any number of cycles.

- A head for a queue that has one outstanding is a duplicate. It is dropped and
  counted in ``DUPLICATE_COUNT``, and the outstanding head stands.
- A head for a queue of Q or more is dropped and counted in ``RANGE_COUNT``.
- A length of zero is legal.

A head taken in cycle x makes its queue a candidate for selection from cycle
x + 2 on.

Selection and dequeue timing
----------------------------

Every cycle the selector may choose one queue. A queue q of node n is
selectable in cycle s when all of these hold:

- q has an outstanding head that was taken in cycle s - 2 or earlier;
- q has no dequeue in flight (see below);
- q and n are enabled;
- q's ok flag, n's ok flag and the port's ok flag are set (see Eligibility);
- the pause seen by the selector is low and init has ended.

The dequeue of a queue selected in cycle s is on the dequeue port in cycle
s + 5, exactly. A dequeue is in flight from its selection until its
write-back at the end of cycle s + 7, so a queue whose next head is taken by
cycle s + 5 can be selected again in cycle s + 8. The dequeues selected in the
seven cycles s + 1 to s + 7 are made before the write-back of the dequeue
selected in s; we call this D = 7.

The selector serves nodes in round robin: it takes the first node after the
last node served, in increasing number and wrapping, that has a selectable
queue. Within that node it takes the first selectable queue after the last
queue served in that node. Each node keeps its own last-served queue. After
reset both pointers are at their highest value, so node 0 and queue 0 of each
node come first. Therefore a queue that stays selectable is chosen before any
other queue of its node is chosen twice, and its node is chosen before any
other node is chosen twice.

Pause
~~~~~

``port_shp_pause`` is registered. When it is high in cycle p, no queue is
selected in cycle p + 1 and later, until the first cycle after it is seen low
again: a pause that falls in cycle r allows selections from cycle r + 1. The
last dequeue after a pause rises in cycle p is therefore on the port in cycle
p + 5 at the latest (selected in cycle p), and none leaves in cycles p + 6 and
later while the pause stays high. The time base runs on under pause, so the
buckets keep filling.

Host slots
~~~~~~~~~~

A host command that touches the queue, node or port state (commit and read)
takes a slot: a cycle in which no queue is selected. With b the first cycle in
which the response to its ``COMMAND`` write is valid, the command takes the
first cycle from b on with no selectable queue, or cycle b + 1,024 if each of
cycles b to b + 1,023 had one. It takes cycle b + 1,024 whatever the traffic,
and no queue is selected in it. Host slots therefore cost at most one dequeue
in 1,024 cycles.

Ops are ordered by the cycle of their selection or slot. An op sees the effect
of every op with an earlier cycle and of none with a later one, whatever their
distance in the pipeline.

Buckets
-------

Each queue, each node and the port has a bucket held as a theoretical arrival
time (TAT), the time at which the bucket will next be out of debt. The bucket
has an interval T, the clocks per byte, and a tolerance tau, in clocks, which
is the burst B times T.

- The bucket is due at time t when TAT <= t.
- A dequeue of a packet of length L at time t sets
  TAT = max(TAT, t - tau) + max(L + A, 0) x T, where A is the length
  adjustment (see below).
- A commit with refill sets TAT = t - tau, which is a full bucket. A commit
  without refill keeps the TAT.

A bucket with interval zero is unshaped. Its dequeues cost nothing, so it
never goes into debt through them, but debt left by an earlier profile is kept
unless a commit refills it.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - time t
     - 64-bit unsigned count of clocks. The time base is zero in the first cycle
       after reset and counts every cycle. An op's time is the time base in the
       cycle of its selection or slot. It does not wrap in service.
   * - interval T
     - M x 2^E x 2^-24 clocks per byte, with M an 18-bit mantissa and E a
       5-bit exponent. M = 0 is unshaped.
   * - tolerance tau
     - 44-bit unsigned count of whole clocks
   * - TAT
     - 88-bit two's complement count of 2^-24 clocks: 64 integer and 24
       fraction bits. It is negative after a refill while t < tau.
   * - adjustment A
     - signed, -32 to +31 bytes. Each node has one, used for its own and its
       queues' debits. The port has its own. A queue's adjust field is stored
       and read back but not used.

Every product (L + A) x M x 2^E is exact in 2^-24 clocks, and the TAT is never
rounded, so the total debit of a bucket equals the exact sum of
max(L + A, 0) x T over its dequeues. A rate of R bytes per clock gives
T = 1 / R, and firmware chooses M and E with the smallest error: 8 kb/s at
333 MHz is M = 166,500, E = 25 (T = 333,000 clocks per byte) and 200 Gb/s is
M = 223,473, E = 0 (T = 0.01332 clocks per byte).

Eligibility
~~~~~~~~~~~

The shaper keeps an ok flag for every queue and node and for the port. The
flags follow the TATs with a delay, so that the checks below are one-sided.

- Queue: a queue selected in cycle s is due at t(s) with its TAT after every op
  of an earlier cycle. The check is exact, because a queue has at most one
  dequeue in flight.
- Node and port: a queue selected in cycle s has a node and a port that are
  due at t(s) once the debits of the dequeues selected in cycles s - 7 to
  s - 1 are set aside. That is, the TAT after every op of cycle s - 8 or
  earlier is at most t(s). A node or the port can therefore pass at most
  B + R x t plus D + 1 = 8 packets in any interval t, and a queue at most
  B + R x t plus one packet.

Selecting a queue clears its ok flag. A write-back sets the entity's ok flag
when its new TAT is due at the time of the write-back cycle, and clears it
otherwise. A dequeue's write-back does this
for its queue and its node, a commit's for its queue or node. An entity left in
debt is put on its calendar and its ok flag is set again by the calendar once
it is due (see Calendar).

The port's ok flag is set in cycle s when the port's TAT after every op of
cycle s - 8 or earlier is at most t(s).

Calendar
--------

Queues and nodes each have a calendar of S slots of 32 clocks. An entity in
debt is woken at its wake time W, the TAT rounded up to a whole clock. Each
entity has at most one calendar entry. A wake is never early: the ok flag is
never set by the calendar before the entity is due. It is late by at most

  L max = 64 + 2E + E / 16 clocks,

where E is the number of entities of that calendar: 8,512 clocks for the 4,096
queues of the reference build and 592 for its 256 nodes. Lateness costs no
credit while it is at most the bucket's tolerance, because the TAT stays where
it was and the next debit starts from it. So long-term rates are exact for
every bucket with tau >= L max. A bucket with a smaller tolerance loses at
most L max - tau clocks of credit at each wake.

A selectable queue is chosen within Q + Q / 1,024 + 1 cycles, counting only
cycles in which the pause seen by the selector is low and the port's ok flag
is set, and a queue whose flags lag its TATs (a node or queue woken by the
calendar) becomes selectable at most L max clocks after it is due.

A commit that moves a TAT, earlier or later, needs no calendar change: the
old entry is re-checked against the newest wake time when its slot comes, and
the entity is released or put back. Because an entity keeps that one entry, a
refill that moves its TAT earlier can leave the entry far ahead of the entity's
next wake. A wake that follows such a refill, until the old entry has come up,
can therefore be late by up to one calendar span plus L max, 32 S + L max
clocks. Dequeues only move TATs later, so the bound L max holds for every other
wake. An entity that is disabled, or a queue that
has a dequeue in flight, is dropped from the calendar when its entry comes up.
Enabling an entity by commit sets its ok flag or puts it on the calendar at the
commit's write-back.

Host access
-----------

Registers are 32 bits wide at the byte offsets below. Reserved bits read as
zero. The header ``sw/jt_shp_regs.h`` gives the same map to software.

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
     - 0x4A545348
     - block identification
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - [4:0] log2 Q, [12:8] log2 S
   * - 0x008
     - ``STATUS``
     - RO
     - 1
     - [0] ``INIT_BUSY``, [1] ``CMD_BUSY``
   * - 0x00C
     - ``TIME_LO``
     - RO
     - 0
     - time base [31:0]; a read also latches [63:32] into ``TIME_HI``
   * - 0x010
     - ``TIME_HI``
     - RO
     - 0
     - time base [63:32] latched by the last ``TIME_LO`` read
   * - 0x014
     - ``DUPLICATE_COUNT``
     - RO, write clears
     - 0
     - duplicate heads, saturating at 2^32 - 1
   * - 0x018
     - ``RANGE_COUNT``
     - RO, write clears
     - 0
     - heads for a queue of Q or more, saturating at 2^32 - 1
   * - 0x020
     - ``COMMAND``
     - RW
     - 0
     - [11:0] index, [17:16] target (0 queue, 1 node, 2 port),
       [22:20] opcode; reads the last accepted command
   * - 0x040
     - ``PROFILE_INTERVAL``
     - RW
     - 0
     - staged interval: [17:0] M, [28:24] E
   * - 0x044
     - ``PROFILE_TOLERANCE_LO``
     - RW
     - 0
     - staged tolerance [31:0]
   * - 0x048
     - ``PROFILE_TOLERANCE_HI``
     - RW
     - 0
     - staged tolerance [43:32] in [11:0]
   * - 0x04C
     - ``PROFILE_CONTROL``
     - RW
     - 0
     - [0] enable, [13:8] adjust (signed)
   * - 0x080
     - ``READ_INTERVAL``
     - RO
     - 0
     - interval of the last read or commit, layout of 0x040
   * - 0x084, 0x088
     - ``READ_TOLERANCE_LO``, ``_HI``
     - RO
     - 0
     - its tolerance, layout of 0x044 and 0x048
   * - 0x08C
     - ``READ_CONTROL``
     - RO
     - 0
     - its enable and adjust, layout of 0x04C
   * - 0x090
     - ``READ_TAT_FRAC``
     - RO
     - 0
     - its TAT bits [23:0] in [23:0]
   * - 0x094
     - ``READ_TAT_LO``
     - RO
     - 0
     - its TAT bits [55:24]
   * - 0x098
     - ``READ_TAT_HI``
     - RO
     - 0
     - its TAT bits [87:56]
   * - 0x09C
     - ``READ_FLAGS``
     - RO
     - 0
     - [0] enable, [1] head, [2] ok, [3] in flight, [4] calendar, as
       defined under Read

Access rules
~~~~~~~~~~~~

Every access gets a response. OKAY means the access took effect; SLVERR means
it had no effect at all.

- Offsets are decoded on all 12 address bits, so an address that is not a
  multiple of 4 is unmapped.
- A read of an unmapped offset returns zero with SLVERR. A write to an
  unmapped offset or to a read-only register is refused with SLVERR.
- A write whose ``wstrb`` is not all ones is refused with SLVERR.
- A write to a profile register with a reserved bit set is refused with
  SLVERR.
- A write to ``DUPLICATE_COUNT`` or ``RANGE_COUNT`` sets it to zero, whatever
  the data. A dropped head is counted at the edge that ends the cycle after
  it is offered. When the clear takes effect at the edge that ends cycle c,
  heads offered in cycle c - 1 or later are counted after the clear.
- Reserved bits of ``COMMAND`` are ignored.

The slave takes one write and one read at a time. ``awready``, ``wready`` and
``arready`` are registers. They are low while ``rst_n`` is low and rise at the
first clock edge after reset, so an access offered in the first cycle after
reset is accepted at the second edge after reset. From then on each is high
exactly while its channel holds no request. It falls at the edge that takes a
request and rises at the edge that takes the response.

A write takes effect at the clock edge that raises its response, so the
register holds the new value in the first cycle BVALID is high. A read samples
the register at the clock edge that raises its response.

Commands
--------

The host writes ``COMMAND`` to run a command on one queue, node or the port.
A command runs alone. While ``CMD_BUSY`` or ``INIT_BUSY`` is set a further
command write is refused with SLVERR, as is an unknown opcode or target, and a
queue index of Q or more or a node index of Q / 16 or more. The index is
ignored for the port.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Outcome
   * - 1
     - commit
     - Applies the staged profile, keeping the TAT.
   * - 2
     - commit with refill
     - Applies the staged profile and sets TAT = t - tau.
   * - 3
     - read
     - Copies the profile, TAT and flags to the ``READ_*`` registers.

Each command takes one host slot, at time t. ``CMD_BUSY`` is set when the
command write is accepted. Like a dequeue, the op of a command whose slot is
in cycle g writes back at the end of cycle g + 7, so ``CMD_BUSY`` is clear and
the ``READ_*`` registers hold its results from cycle g + 8.

Commit
~~~~~~

A commit copies the staged profile, the target and the refill option when the
command is accepted. Later writes to the staged profile do not affect it. The
commit is one op at the time t of its slot. Every op of an earlier cycle uses
the old profile, and every op of a later cycle the new one, including its
enable: no queue of a disabled queue or node is selected in a cycle after the
slot of the commit that disables it. A dequeue selected before that cycle
still leaves and is debited.

After a commit the ``READ_*`` registers hold the new profile, the TAT after
the commit and the flags of the target sampled in the cycle of the slot as
for a read, before the commit's own changes.

The port's profile has no enable, and ``READ_CONTROL`` bit 0 reads as zero
after a command to the port. A commit to the port applies its interval,
tolerance and adjust, with or without refill, at the time of its slot.

Read
~~~~

A read is one op at the time of its slot. It returns the profile and the TAT
after every op of an earlier cycle. The flags are sampled in the cycle of the
slot. For a node, head and in flight read as zero. For the port, enable reads
as one, ok is the port's ok flag and the other flags read as zero.

The head flag is not the outstanding head of the head protocol. For a head
offered in cycle x whose dequeue is on the port in cycle d, it reads 1 in
cycles x + 2 to d, starting in the cycle in which the head makes its queue a
candidate. A slot in cycle x + 1 therefore reads 0, and a slot in cycle d
reads 1.

The calendar flag is set by a write-back that leaves the entity in debt, and
reads 1 from the cycle after it. It stays set until the calendar releases or
drops the entity's entry. The cycle of that release or drop is not specified
beyond the bounds given under Calendar.

Reset and init
--------------

The block has one clock domain and one reset. Reset clears every flag, drops
every head and every op in flight, clears the time base, the counts and the
staged profile, sets the port unshaped with a TAT of zero, and starts init.
Heads are taken, and the queue manager must send them again, from the first
cycle after reset. No head is taken and no AXI transfer is accepted while
``rst_n`` is low.

Reset asserts asynchronously, and the dequeue outputs are registers that reset
clears, so they change as ``rst_n`` falls, at any phase of the clock. A
dequeue on the port in the cycle in which ``rst_n`` falls can therefore reach
a queue manager that keeps running either whole, not at all, or with some bits
cleared, and a partly cleared one can name a queue that was never selected. A
queue manager that is not reset with the block must take no dequeue from the
port in that cycle. It can raise ``port_shp_pause`` at least six cycles
before, in cycle r - 6 or earlier for ``rst_n`` falling in cycle r, and hold
it high until then, so that no dequeue leaves in cycle r (see Pause).

Init writes every queue and node profile and TAT to zero, one entry of each
per clock, in the first Q cycles after reset (the first cycle after reset
counted as 1). ``INIT_BUSY`` is set from reset until the last entry is
written, so it is clear from cycle Q + 1. Heads are taken during init, and
selection and host slots start when init ends. After reset every queue and
node is disabled, with a TAT of zero and its ok flag set, so nothing is
dequeued before firmware commits a profile.

Meetings on one queue, node or slot
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - a head for q and the dequeue of q on the port in the same cycle
     - the head is taken as the next head
   * - a head for q in any cycle from q's last head up to the cycle before its
       dequeue
     - a duplicate, counted and dropped
   * - a commit and a dequeue of one queue or node in nearby cycles
     - ordered by cycle: the dequeue uses the profile and TAT the commit left if
       selected after the commit's slot, else the old ones, and the commit
       keeps or refills the TAT that dequeue left
   * - a write-back and the calendar's check of the same entity in one cycle
     - the check uses the write-back's wake time; an enabled entity ends up
       either due with its ok flag set, or in debt with exactly one entry, and
       a disabled one is dropped
   * - the calendar's check of a queue with a dequeue in flight, with no
       write-back of that queue in the same cycle
     - the entry is dropped, and the dequeue's write-back decides
   * - a pause and a selection
     - a selection in the cycle after the pause is first seen high does not
       happen; one in the cycle it rises still does
   * - a read and an update of the same entity
     - the read returns the state after every op of an earlier cycle
   * - two commands
     - cannot meet: a command runs alone
   * - init and heads
     - heads are taken during init; selection waits for its end
