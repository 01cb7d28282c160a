Jesolo-TCM egress shaper microarchitecture
==========================================

The shaper runs every selection and every host op through one fixed pipeline
of eight stages, S0 to S7. An op selected in cycle s is in stage Sk in cycle
s + k. S0 is the selection itself, S1 issues the memory reads, the dequeue
leaves from registers loaded in S4 and the op writes back at the end of S7.
The pipeline has no hold. A pause only stops new selections, and the time base
runs on.

The TATs of queues and nodes are kept in memories and the port TAT in a
register. Eligibility is kept as flags in the selector. The write-backs set
and clear them, and two calendars, one for the queues and one for the nodes,
set them again when an entity in debt is due.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Work
   * - ``jt_shp_top``
     - ports and unit instances, with the queue calendar ``u_qcal`` and the
       node calendar ``u_ncal``
   * - ``jt_shp_pkg``
     - widths, encodings, the op, write-back, release, flag and readback
       structs, the wake time and the lateness bound
   * - ``jt_shp_hin``
     - head input register, range and duplicate checks, head flag set and
       length write
   * - ``jt_shp_sel``
     - eligibility flags, round robin over nodes and queues, host slots, the
       S1 op and the flags of a host op's target
   * - ``jt_shp_sel_rr``
     - round-robin arbiter, one for each node and one over the nodes
   * - ``jt_shp_mem``
     - queue and node profile and TAT memories, head lengths, init pass
   * - ``jt_shp_upd``
     - S1 to S7: op carrier, dequeue port, forwarding, capped adds, port
       bucket, write-backs and host results
   * - ``jt_shp_upd_cost``
     - cost and clamp terms of one bucket from S4 to S6, three instances
   * - ``jt_shp_cal``
     - calendar flags, insert port, slot heads and slot take
   * - ``jt_shp_cal_walker``
     - one list of the taken slot: next pointers, wake times, decision and
       re-insert queue, two instances a calendar
   * - ``jt_shp_csr``
     - AXI4-Lite slave, registers, time base, head counts, command sequencer
   * - ``jt_ram_1r1w``
     - RAM wrapper with a three-cycle read, shared with the policer
   * - ``jt_shp_ram_fast``
     - RAM wrapper with a one-cycle read and a bit mask, for the calendars

Stage plan
----------

A register with the suffix ``_sK`` holds the op while it is in SK.

.. list-table::
   :header-rows: 1

   * - Stage
     - Owner
     - Contents and work
   * - S0
     - sel
     - No op register. The selection, the host grant and ``op_s0`` are formed
       from the flag registers, the pause register and the port ok register.
       The flags, the arbiter masks and the host op's read flags load at the
       end of S0.
   * - S1
     - sel, mem
     - ``sel_op_s1`` (``op_t``): kind, target, queue, node, refill and the
       time stamp. The memory reads are issued, and a commit writes its
       profile.
   * - S2, S3
     - upd, mem
     - ``op_s2``, ``op_s3`` and their stamps, the read pipeline of
       ``jt_ram_1r1w``
   * - S4
     - upd, mem
     - ``op_s4``, ``stamp_s4`` and the read data: length, queue and node
       profile and TAT. The cost operands are chosen. At the end of S4 a port
       commit loads ``port_profile_r``, a host op loads ``host_profile_r`` and
       the dequeue registers load.
   * - S5
     - upd
     - dequeue registers, which drive ``shp_qm_deq_*``. Product, exponent and
       limit of each bucket, and the memory TATs. The base is chosen from the
       history, and the match with the op in S6 is made.
   * - S6
     - upd
     - cost, limit, clamp sum and base of each bucket. The capped adds of the
       queue, the node and the port. ``port_tat_r`` loads at the end of S6.
   * - S7
     - upd
     - result registers: the new queue and node TATs with their write flags
       and indices. They drive the write-backs to the memories, the selector
       and the calendars, and a host op's results to ``jt_shp_csr``.
   * - S8 to S11
     - upd
     - forwarding history: TAT, index and write flag of each op as it moves on

Head intake
-----------

``jt_shp_hin`` registers the head port. A head offered in cycle x is checked
in x + 1 against the head flags, which a dequeue on the port in cycle x has
already cleared, so that head is taken. A queue is in range when the index
bits above log2 Q are zero. A taken head sets the queue's head flag and writes
its length at the end of x + 1, so the queue can be selected from x + 2. A
duplicate or out-of-range head only pulses its count.

Selection
---------

``jt_shp_sel`` keeps four flags per queue (head, ok, service, enable) and two
per node (ok, enable). A queue requests in its node's arbiter when head, ok
and enable are set and service is clear. A node requests in the node arbiter
when one of its queues requests and its own ok and enable are set. The port's
ok flag, the registered pause and the end of init gate the selection as a
whole, so they stay off the arbiter paths.

The 16-way arbiters of all nodes and the node arbiter work side by side on
the same flags. Each is a ``jt_shp_sel_rr``, which keeps a thermometer mask of
the positions after its last grant. It runs two priority searches in parallel,
one over the masked requests and one over all of them, each a prefix OR of
log2 W levels, and takes the masked one when it finds a request. The prefix of
the winning search is the next mask. The node arbiter's mask loads when a
dequeue is selected, and a queue arbiter's when its node is granted as well.
The selected queue is the AND of the queue grants with the widened node grant,
and its number is encoded from the node grant and the chosen node's queue
grant. After reset every mask is empty, so position zero comes first.

``port_shp_pause`` is registered in ``pause_r``. A pause high in cycle p stops
the selection of cycle p + 1.

Flags
~~~~~

.. list-table::
   :header-rows: 1

   * - Flag
     - Reset
     - Set by
     - Cleared by
   * - head (queue)
     - 0
     - a head taken by ``jt_shp_hin``
     - the dequeue of the queue on the port, in S5
   * - service (queue)
     - 0
     - the selection of the queue
     - the write-back of that dequeue
   * - ok (queue)
     - 1
     - a write-back that is due, or a calendar release
     - the selection of the queue, or a write-back in debt
   * - ok (node)
     - 1
     - a write-back that is due, or a calendar release
     - a write-back in debt
   * - enable (queue, node)
     - 0
     - a commit in its slot, when the new profile is enabled
     - a commit in its slot, when it is not
   * - calendar (queue, node)
     - 0
     - a write-back in debt that finds the flag clear, in ``jt_shp_cal``
     - a walker's release or drop
   * - port ok
     - 1
     - the port TAT of the previous cycle is due, in ``jt_shp_upd``
     - otherwise

Where events meet on a queue's ok flag, a selection wins over a write-back
and a write-back over a release. A node's ok flag takes the write-back over a
release. Because the selection clears a queue's ok flag, a queue with a
dequeue in flight reads ok clear unless a commit of it writes back meanwhile.
The other flags cannot see a set and a clear of one entity in the same cycle.

Update pipeline
---------------

Memory timing
~~~~~~~~~~~~~

``jt_ram_1r1w`` takes the read address at the edge that ends S1 and gives the
word in S4. A write lands at the edge that ends its cycle, and a read at the
same edge returns the old word.

.. list-table::
   :header-rows: 1

   * - Access
     - Cycle
     - Data
   * - head length write
     - x + 1 for a head offered in x
     - the registered head
   * - length read (dequeue)
     - S1
     - in S4
   * - queue and node profile and TAT read (dequeue, host op on its target)
     - S1
     - in S4
   * - profile write (commit)
     - S1
     - ``csr_commit_profile``
   * - TAT write
     - S7
     - the result register
   * - init write
     - each cycle of init
     - zero

Forwarding
~~~~~~~~~~

An op selected in cycle s reads its TATs at the end of s + 1. An op at
distance d writes back at the end of s - d + 7, so the read misses the
write-backs for d from 1 to 6, and at d = 6 the two share an edge. The base is
repaired in S5, when the op at distance d is in stage 5 + d.

- For d from 2 to 6 the older op's result is in the history registers of
  stages 7 to 11. They are scanned from the oldest, so the newest match wins.
- For d = 1 the older op is in S6 while the base is chosen. S5 records the
  match in ``loop_s5``, and S6 takes the result register as its base.
- Without a match the base is the memory word, registered in S5.

Only queue and node TATs are forwarded. A read writes nothing, and a commit
writes only its own target.

Costs
~~~~~

Each ``jt_shp_upd_cost`` registers at the end of S4 the product of the
adjusted length (L + A clamped at zero, 15 bits) and the 18-bit mantissa, the
exponent, and the limit t - tau in whole clocks. In S5 it shifts the product
by the exponent into a 64-bit cost and forms the clamp sum
(t - tau) x 2^24 + cost, and it registers both for S6. The queue and node
debits use the node's adjust and the port debit the port's. A refill takes
the tolerance of the committed profile.

Node loop
~~~~~~~~~

In S6 each bucket compares the integer part of its base with the limit and,
in parallel, adds the cost to the base. It then selects base + cost, the clamp
sum, the refill value (t - tau) x 2^24 or the unchanged base. For the queue
and the node the base is the result register when ``loop_s6`` is set, so the
loop from the result register back to itself is one compare, one 88-bit add
and two multiplexers. A node meets this loop on back-to-back dequeues of its
queues. A queue meets it only after a commit, because it cannot be selected
again within eight cycles.

Port bucket
~~~~~~~~~~~

The port TAT is a register loaded at the end of S6. The next op reads it in
its own S6, so it forms the same one-cycle loop without forwarding.
``port_profile_r`` loads at the end of a port commit's S4, where every op reads
it, so an op sees exactly the port commits of earlier cycles.
``port_ok_r`` is registered from ``port_tat_r`` against the time of the next
cycle. In cycle s it therefore reflects every op of cycle s - 8 or earlier.

Write-back and dequeue
~~~~~~~~~~~~~~~~~~~~~~

The dequeue registers load at the end of S4 with the queue and its length,
and hold zero in a cycle without a dequeue.

In S7 the result registers drive ``upd_queue_wb`` and ``upd_node_wb``: valid,
index, whether it is a dequeue's write-back, the TAT, the wake time (the TAT
rounded up to a whole clock) and due, which compares the TAT with the time of
the S7 cycle. The memories write the TAT, the selector updates ok and service,
both walkers of the calendar write the wake, and the calendar inserts an
entity left in debt. A dequeue writes back its queue and its node, a commit
only its target, and a read nothing.

Calendar
--------

Slots and lists
~~~~~~~~~~~~~~~

A calendar has S slots of 32 clocks. The slot number is the time base shifted
right by five, and its ring slot is that number modulo S. Each slot holds two
lists. A list is kept as its head in the head memory, an occupied bit, and a
next pointer per entity with a bit that says whether more entries follow. An
insert pushes the entity on the front of a list.

``jt_shp_cal`` keeps one calendar flag per entity. A write-back in debt whose
entity has no flag sets the flag and is inserted. A write-back that finds the
flag set inserts nothing, because the entity's one entry is checked against
its newest wake when it comes up.

Inserts
~~~~~~~

The insert port takes one insert a clock and works over two cycles. A
write-back insert waits one cycle in the pending register and has priority.
In the other cycles the two walkers' re-insert queues take turns. In its first
cycle the port chooses the ring slot from the wake's slot and ``walk_slot``,
the oldest slot not yet walked:

- a wake in a slot before ``walk_slot`` goes to ``walk_slot``,
- a wake S - 1 or more slots ahead (a far entry) goes to the slot just behind
  ``walk_slot``, the farthest one, and is re-inserted each time it comes up
  until its wake is within reach,
- any other wake goes to its own slot.

It flips the slot's toggle bit, which picks the list, and reads the slot's
heads. In the second cycle it writes the entity as the list's new head, writes
the entity's next pointer with the old head, and sets the occupied bit.
Back-to-back inserts into one slot go to different lists, so the second head
read never misses the first head write.

Walkers
~~~~~~~

The walkers take ``walk_slot`` once its last clock has passed (the time base's
slot number is above it), both walkers have issued the last visit of the slot
before, and neither cycle of the insert port is working on that slot. A
slot with entries is taken by reading both heads from a second copy of the
head memory and clearing its occupied bits. An empty slot is passed in one
clock.

Walker w follows list w and visits one entity a clock. A visit reads the
entity's next pointer and wake time from the walker's own copies of those
memories. The pointer read at the visit edge is the address of the next
visit, so the list loop closes through the one-cycle read of
``jt_shp_ram_fast``. The walker relies on the read data holding between reads,
which the wrapper guarantees (see Memories), because the head and the last
pointer stay in use while a visit waits for room.

Every write-back writes its wake to both walkers' wake memories, due or not.
The decision comes two cycles after the visit, and the newest wake is taken as
follows:

- a write-back of the entity in the visit cycle is missed by the read and is
  carried with it,
- one in the read cycle is used directly,
- one in the decision cycle decides due or not and gives the slot of a
  re-insert.

The read stage compares the wake with the time of the decision cycle.

Decisions and drops
~~~~~~~~~~~~~~~~~~~

In the decision cycle the walker drops the entry of a disabled entity, and of
a queue in service unless a write-back of that queue lands in the same cycle.
A drop clears the calendar flag, and for a queue in service its dequeue's
write-back decides later. Otherwise a due entity is released, which sets its
ok flag in the selector and clears its calendar flag, and an entity still in
debt goes to the walker's re-insert queue and keeps its flag. The node
calendar never sees service, so it drops only disabled nodes.

Re-insert queues
~~~~~~~~~~~~~~~~

Each walker has a re-insert queue of four entries. A visit needs room for
itself and for every entity between its visit and its decision, so a decision
never stalls. A walker stops when its queue cannot drain, which happens while
the insert port is busy with other inserts.

Write-back inserts take the port first, so a steady stream of them could hold
a re-insert back for as long as traffic lasts: the walkers would keep
releasing fast queues whose dequeues come back as write-back inserts. Both
walkers therefore also stop visiting in a cycle in which a re-insert waits and
a write-back insert takes the port. Releases then stop, and the port comes
free within about E cycles.

Lateness
~~~~~~~~

``lateness_bound`` gives 64 + 2E + E / 16 clocks for a calendar of E
entities. We have an argument for it, not a proof:

- A wake in slot X waits at most 32 clocks for X to pass.
- Each entity is then walked at most once before the walkers reach X, at two
  entities a clock plus about one clock per non-empty slot.
- A walker stops only while the insert port is busy. In that window the port
  sees at most about E operations, because a write-back insert needs an entity
  with no entry and a re-insert needs one already walked. A waiting re-insert
  stops both walkers, so it waits for at most about E write-back inserts.
- Skipped slots cost one clock each, 1/32 of the time they cover.

The calendar checker measures every release against this bound, in the unit
testbench and in every top-level test. An entry left far ahead of a new,
earlier wake by a refill is outside the bound.

Memories
--------

Both wrappers keep an array of 4,096 bits or less in flops and build a larger
one from ASAP7 fakeregfile_64x64 macros (one read and one write port, 64 rows
of 64 bits, write mask per bit). ``jt_ram_1r1w`` uses one macro per 64 words
and 64 bits of word and reduces the banks in two registered levels, so its
read takes three cycles at every size. ``jt_shp_ram_fast`` packs a power of
two of words into a row and writes one of them through the mask. It selects
the bank and the place in the row with registered address bits, so its data
comes one cycle after the read.

A macro's output is good only in the cycle after a read, and it is unknown
after a cycle without read enable. ``jt_ram_1r1w`` registers the line of every
first-level group at the edge after the read, whatever the hold, and its first
level takes the macro output if that edge is unheld and the registered line
at a later unheld edge. ``jt_shp_ram_fast`` registers its word at the edge
after the read and gives the macro output in the cycle after the read and the
registered word from then until the next read. Neither wrapper relies on
anything of the macro output past the cycle after an access.

.. list-table::
   :header-rows: 1

   * - Memory
     - Word
     - Macros at 4,096 queues
     - Macros at 1,024 queues
     - Macros at 64 queues
   * - head lengths
     - 14 bits
     - 64
     - 16
     - flops
   * - queue profiles
     - 74 bits
     - 128 (2 wide, 64 deep)
     - 32
     - 2
   * - queue TATs
     - 88 bits
     - 128 (2 wide, 64 deep)
     - 32
     - 2
   * - node profiles
     - 74 bits
     - 8
     - 2
     - flops
   * - node TATs
     - 88 bits
     - 8
     - 2
     - flops
   * - queue calendar slot heads, two copies
     - 24, 20, 12 bits
     - 64 (2 a row)
     - 16 (2 a row)
     - flops
   * - queue calendar next pointers, two copies
     - 13, 11, 7 bits
     - 32 (4 a row)
     - 8 (4 a row)
     - flops
   * - queue calendar wake times, two copies
     - 64 bits
     - 128
     - 32
     - flops
   * - node calendar slot heads, two copies
     - 16, 12, 4 bits
     - 32 (4 a row)
     - 8 (4 a row)
     - flops
   * - node calendar next pointers, two copies
     - 9, 7, 3 bits
     - flops
     - flops
     - flops
   * - node calendar wake times, two copies
     - 64 bits
     - 8
     - flops
     - flops
   * - total
     -
     - 600
     - 148
     - 4

The calendar sizes follow the reference, layout and small builds, which have
as many slots as queues. The head copies have S words and the other calendar
memories one word per entity.

Host slots and commands
-----------------------

``jt_shp_csr`` accepts a command at the edge that raises BVALID. At that edge
it copies the staged profile into ``csr_commit_profile`` for a commit and
raises ``csr_sel_host_valid`` with the op: kind, target, index, refill and the
new enable. The selector grants the slot in the first cycle with no
selectable queue. ``host_wait`` counts the cycles the request has waited
outside init, and once it reaches 1,024 the next cycle is granted and no queue
is selected in it. In the slot cycle the selector writes a commit's new enable,
samples the target's flags into ``sel_csr_read_flags`` and sends the host op
down the pipeline in place of a dequeue.

The host op then works like a dequeue on its target. A commit writes its
profile in S1. In S4 a port commit loads ``port_profile_r``, and every host op
loads ``host_profile_r`` with the profile it reports, the new one for a commit
and the stored one for a read. The capped add keeps the TAT or refills it. In
S7 ``upd_csr_done`` loads the ``READ_*`` registers with that profile, the
result TAT (the port's register for a port op) and the sampled flags, and
``CMD_BUSY`` clears at the same edge. A command runs alone, so one register
carries the host profile, and ``csr_commit_profile`` stays still until the
command is done.

Init and reset
--------------

The block has one clock and one asynchronous, active-low reset. The reset
clears the control registers: the selector flags and arbiter masks, the pause
register and the host wait count, the op kind and write flags of every stage,
the port profile, TAT and ok registers, the calendar flags, occupied bits,
toggles, ``walk_slot``, walker states and re-insert queue pointers, and in
``jt_shp_csr`` the time base, counts, staged profile, command state and AXI
channel registers. Datapath registers and the memory arrays are not reset.
Their values are used only under a valid, occupied or calendar flag that is
reset.

``jt_shp_mem`` starts its init pass at reset. It writes one queue word of each
memory per clock and, in the first Q / 16 clocks, one node word, all zero, and
clears ``mem_init_busy`` after Q clocks. Init owns the write ports, because no
queue is selected, no host slot is granted and command writes are refused
while it runs. Heads are taken during init, and the head length memory needs
no init because a length is read only for a taken head. The calendar memories
need none either, because an entry exists only after a write-back has written
its wake and the insert port its pointer.

Checkers
--------

Each unit has a checker module ``jt_shp_<unit>_checker`` bound to it in
``rtl/shaper/bind/``. ``jt_shp_top_checker`` asserts across units that every
enabled entity with its ok flag clear is in service, has an op in flight or
has a calendar flag, and that the flags, the valids between units and the
fields they qualify are known from the first cycle after reset. The calendar
checker keeps a shadow of the place of every entry (pending register,
re-insert queue, insert port, list or walker) and checks each release against
the newest wake and the lateness bound. The checkers are in the simulation
file list and not in the synthesized one.
