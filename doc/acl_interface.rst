Jesolo-TCM ACL lookup interface specification
=============================================

The ACL lookup classifies one IPv4 five-tuple per clock against the access
list named by the packet and returns the result word of the best matching
rule at a fixed latency. Firmware compiles each list into a decision tree of
up to four levels whose leaves name a bucket row of up to eight rules, plus a
small spill table of rules that would otherwise be copied into many buckets.
The block walks the tree one level at a time, matches the key against the
leaf's bucket row and the list's spill entries in parallel, and picks the
best rule by (priority, rule ID).

Table writes travel down the pipeline in an idle slot of their own and change
each table at the stage where lookups read it. Every lookup therefore sees
every table exactly as it stood when the lookup entered the pipeline, and the
programming rules below turn this into updates that never misclassify a key.

This document is what we verify against. Where the text and the RTL disagree,
the text decides which is fixed.

Parameters
----------

The top level ``jt_acl_top`` has seven parameters. Every other width follows
from them and from the package ``jt_acl_pkg``. Every size is a power of two.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Reference
     - Reduced build
     - Small build
     - Meaning
   * - ``NUM_LISTS``
     - 256
     - 16
     - 4
     - access lists, 2 to 256
   * - ``LEVELS``
     - 4
     - 4
     - 2
     - tree levels below the root, 1 to 4
   * - ``LEVEL_SIZE``
     - 4,096
     - 512
     - 16
     - entries in each level, 16 to 4,096
   * - ``WAYS``
     - 8
     - 8
     - 4
     - rules in a bucket row, 2 to 8
   * - ``ROWS``
     - 2,048
     - 256
     - 8
     - bucket rows, 8 to 2,048
   * - ``RULE_IDS``
     - 8,192
     - 1,024
     - 64
     - result table entries, 64 to 8,192
   * - ``SPILL_ENTRIES``
     - 32
     - 16
     - 4
     - spill table entries, 4 to 32

The lookup latency is L = 4 x ``LEVELS`` + 15 unheld cycles: 31 in the
reference and reduced builds, 23 in the small build.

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
     - active-low reset, asynchronous assertion, deasserted synchronously
   * - ``up_acl_valid``
     - in
     - 1
     - a key is offered
   * - ``up_acl_list``
     - in
     - 8
     - access list
   * - ``up_acl_src_addr``, ``up_acl_dst_addr``
     - in
     - 32 each
     - IPv4 source and destination address
   * - ``up_acl_src_port``, ``up_acl_dst_port``
     - in
     - 16 each
     - source and destination port
   * - ``up_acl_protocol``
     - in
     - 8
     - IP protocol
   * - ``up_acl_tag``
     - in
     - 16
     - returned with the result
   * - ``down_acl_hold``
     - in
     - 1
     - hold from the following stage
   * - ``acl_down_valid``
     - out
     - 1
     - a result is presented
   * - ``acl_down_hit``
     - out
     - 1
     - a rule matched
   * - ``acl_down_rule_id``
     - out
     - 13
     - the matching rule's ID, zero without a hit
   * - ``acl_down_result``
     - out
     - 16
     - result word
   * - ``acl_down_error``
     - out
     - 1
     - the list was out of range
   * - ``acl_down_tag``
     - out
     - 16
     - the key's tag
   * - ``s_axi_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, ``awprot`` and ``arprot``
       ignored

Key and result timing
~~~~~~~~~~~~~~~~~~~~~

A key is taken in a cycle where ``up_acl_valid`` is high and
``down_acl_hold`` is low. There is no ready signal. A result is delivered in a
cycle where ``acl_down_valid`` is high and ``down_acl_hold`` is low.

The result of a key taken in cycle c is delivered in the L-th unheld cycle
after c, so with no hold it is delivered in cycle c + L. Results leave in the
order their keys were taken, and every taken key gets exactly one result
unless a reset intervenes. While the hold is high every stage keeps its
contents and the result ports keep their values. ``acl_down_valid`` is low in
every cycle that carries no result, and the other result outputs are then
zero.

The hold freezes the key path and any command in it, but not the host port.

Traffic limits
~~~~~~~~~~~~~~

The upstream stage leaves at least one idle slot in every 1,024 unheld
cycles. An idle slot is a cycle in which ``down_acl_hold`` is low and
``up_acl_valid`` is low. Host commands use idle slots, so this bounds the time
a command waits.

The lookup
----------

The key is the 104-bit vector K formed from the key ports, with bit 0 the
least significant.

.. list-table::
   :header-rows: 1

   * - Key bits
     - Field
   * - [31:0]
     - source address
   * - [63:32]
     - destination address
   * - [79:64]
     - source port
   * - [95:80]
     - destination port
   * - [103:96]
     - protocol

A key of list l is classified as follows.

1. If l is ``NUM_LISTS`` or more, the result has no hit, the global default
   result and the error flag set, and the error count is incremented. No
   table is read.
2. If the enable bit of l's root entry is clear, the result has no hit and the
   global default result. The error flag is clear.
3. Otherwise the walk starts with the node word of l's root entry as the
   current entry and goes through levels 1 to ``LEVELS`` in order. At each
   level, a current entry that is a node is replaced by the entry of that
   level at the node's child address. An empty entry or a leaf stays the
   current entry through the remaining levels.
4. A current entry that is still a node after the last level counts as empty.
5. If the current entry is a leaf, the tree candidate is the best rule among
   the ways of the leaf's bucket row that are valid, in the leaf's way mask
   and match the key. Otherwise there is no tree candidate.
6. The spill candidate is the best rule among the spill entries that are
   valid, in the spill mask of l's root entry and match the key.
7. The better of the two candidates wins. The result has hit set, the winner's
   rule ID, and the result word that the result table holds at that ID. With
   no candidate the result has no hit, rule ID zero and the default result of
   l's root entry.

The list's root entry, its enable bit and the spill mask are those of the
root entry read by the same lookup, so the tree, the default and the spill
set change together with one root write.

Child address and gather
~~~~~~~~~~~~~~~~~~~~~~~~

A node names a count n and eight key bit positions p0 to p7. The gathered
index has bit i equal to K[p_i] for i below min(n, 8), and zero above. A
position of 104 or more reads as zero. A count above eight counts as eight,
and a count of zero gives index zero. The child address is
(base + index) modulo ``LEVEL_SIZE``, where base is the node's 12-bit child
base.

Match and ranking
~~~~~~~~~~~~~~~~~

A rule matches key K when all of these hold:

- (source address XOR source value) AND source mask is zero, and the same for
  the destination address;
- source port low <= source port <= source port high, and the same for the
  destination port, with unsigned compares, so a low bound above the high
  bound never matches;
- (protocol XOR protocol value) AND protocol mask is zero.

Value bits outside a mask have no effect. Of two rules, the one with the lower
(priority, rule ID), taken as one 29-bit unsigned number with the priority on
top, is better. Firmware gives every rule of a list its own pair. Where two
copies with the same pair meet (the same rule in a bucket and in the spill, or
in two ways) they are one rule and the outcome is the same whichever is
chosen.

A leaf's bucket row is taken modulo ``ROWS``. Way mask bits at or above
``WAYS`` and spill mask bits at or above ``SPILL_ENTRIES`` are ignored. The
result table is indexed by the rule ID modulo ``RULE_IDS``, and the full
13-bit ID is delivered.

Entry formats
-------------

Entries are written and read through the staging and readback registers, with
entry bit i in bit i mod 32 of word i / 32. Staged bits above an entry's width
are ignored, and readback bits above it read as zero. Fields are given at the
reference widths in every build.

Node word
~~~~~~~~~

The node word is the whole of a level entry and the low part of a root entry.
Its kind field decides how the rest is read.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [1:0]
     - kind
     - 0 empty, 1 node, 2 leaf, 3 read as empty
   * - [5:2]
     - count
     - node: key bits gathered, above 8 reads as 8
   * - [6+7i+6:6+7i]
     - position i, i = 0 to 7
     - node: key bit position of index bit i, 104 to 127 read as zero
   * - [73:62]
     - base
     - node: child base
   * - [12:2]
     - row
     - leaf: bucket row
   * - [20:13]
     - way mask
     - leaf: bit w admits way w

A leaf ignores bits [73:21] and an empty entry ignores bits [73:2].

Root entry
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [73:0]
     - node word
   * - [89:74]
     - default result of the list
   * - [121:90]
     - spill mask, bit e admits spill entry e
   * - [122]
     - enable

The enable bit is held in a register beside the root memory, which reset
clears. The other fields are kept in the memory through a reset.

Rule entry
~~~~~~~~~~

Bucket ways and spill entries use one format of 238 bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - valid
   * - [32:1], [64:33]
     - source address value, source address mask
   * - [96:65], [128:97]
     - destination address value, destination address mask
   * - [144:129], [160:145]
     - source port low, source port high
   * - [176:161], [192:177]
     - destination port low, destination port high
   * - [200:193], [208:201]
     - protocol value, protocol mask
   * - [224:209]
     - priority
   * - [237:225]
     - rule ID

Result entry
~~~~~~~~~~~~

A result entry is the 16-bit result word in bits [15:0].

Tables
------

.. list-table::
   :header-rows: 1

   * - Table
     - Code
     - Index
     - Entries
   * - root
     - 0
     - list
     - ``NUM_LISTS``
   * - level 1 to 4
     - 1 to 4
     - entry
     - ``LEVEL_SIZE`` each, levels 1 to ``LEVELS`` only
   * - bucket
     - 5
     - row x 8 + way
     - ``ROWS`` rows of ``WAYS`` ways
   * - spill
     - 6
     - entry
     - ``SPILL_ENTRIES``
   * - result
     - 7
     - rule ID
     - ``RULE_IDS``

A bucket index has the way in bits [2:0] and the row above them. Memory
entries hold unknown values until written and keep their values through a
reset (see Reset). Spill valid bits and list enable bits are cleared by reset.

Host access
-----------

Register map
~~~~~~~~~~~~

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
     - 0x4A54414C
     - block identification
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - [3:0] log2 ``NUM_LISTS``, [7:4] ``LEVELS``, [11:8] log2 ``LEVEL_SIZE``,
       [15:12] log2 ``ROWS``, [19:16] ``WAYS``, [23:20] log2 ``RULE_IDS``,
       [29:24] ``SPILL_ENTRIES``
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] ``CMD_BUSY``, [1] ``CMD_PENDING``
   * - 0x00C
     - ``COMMAND``
     - RW
     - 0
     - [15:0] index, [19:16] table, [24] read (else write); a write runs the
       command
   * - 0x010
     - ``ERROR_COUNT``
     - RW
     - 0
     - out-of-range keys, saturating at 2^32 - 1; a write clears it
   * - 0x014
     - ``GLOBAL_DEFAULT``
     - RW
     - 0
     - [15:0] result of a disabled or out-of-range list
   * - 0x040 to 0x05C
     - ``STAGE0`` to ``STAGE7``
     - RW
     - 0
     - entry to write, bits [32k+31:32k] in ``STAGEk``
   * - 0x060 to 0x07C
     - ``READ0`` to ``READ7``
     - RO
     - 0
     - entry read by the last read command

Reserved bits of ``COMMAND`` and ``GLOBAL_DEFAULT`` are ignored when written
and read as zero.

Access rules
~~~~~~~~~~~~

Every access gets a response. OKAY means the access took effect, SLVERR
means it had no effect at all.

- Offsets are decoded on all 12 address bits, so an address that is not a
  multiple of 4 is unmapped.
- A read of an unmapped offset returns zero with SLVERR. A write to an
  unmapped offset or to a read-only register is refused with SLVERR.
- A write whose ``wstrb`` is not all ones is refused with SLVERR.
- A write to ``COMMAND`` with a table code above 7, a level above ``LEVELS``,
  or an index at or beyond the table's size (for the bucket, a row at or above
  ``ROWS`` or a way at or above ``WAYS``) is refused with SLVERR and runs
  nothing. It is answered without waiting for a command in flight.
- A write to ``ERROR_COUNT`` sets it to zero, whatever the data. An
  out-of-range key taken in the cycle the clear takes effect is counted after
  the clear, so none is lost.

The slave takes one write and one read at a time. From the second cycle after
reset (see Reset), each of ``AWREADY``, ``WREADY`` and ``ARREADY`` is high
exactly while its channel holds no request. It falls at the clock edge that
takes a request and rises again at the edge where the response to it is taken.

A write takes effect at the clock edge that raises its response, so the
register holds the new value in the first cycle BVALID is high. A read samples
the register at the clock edge that raises its response, so it returns the
value of the cycle before RVALID rises.

A result carries the ``GLOBAL_DEFAULT`` value of the cycle before the one in
which it first appears at the result ports. An out-of-range key is counted in
``ERROR_COUNT`` at the edge that takes it.

Commands
--------

Firmware writes an entry into ``STAGE0`` to ``STAGE7`` and then writes
``COMMAND`` with the operation, the table and the index. A write command
copies the staged entry into the table, a read command copies the table entry
into ``READ0`` to ``READ7``.

One command is in flight at a time. A command write is accepted at the edge
that raises its write response. When no command is in flight it is accepted
at once. While one is in flight the response waits, and the command is
accepted at the earliest edge after the earlier command completes. The
staged entry is copied at acceptance, so the staging registers may be
rewritten as soon as the response is seen.

Command slot
~~~~~~~~~~~~

A command takes the first idle slot at or after the first cycle in which its
BVALID is high, that is the first such cycle in which ``up_acl_valid`` and
``down_acl_hold`` are both low. No key is delayed or dropped by a command,
and the command's slot delivers no result. Within the traffic limits a
command enters within 1,024 unheld cycles of its acceptance.

The slot then moves down the pipeline with the lookups and changes, or reads,
its table at the stage where lookups read that table. In a sequence of slots
every table sees the lookups and commands in slot order:

- a lookup sees every command whose slot entered before its own, and no
  command whose slot entered after it, whatever the tables involved;
- two commands take effect in the order of their slots.

Completion
~~~~~~~~~~

``CMD_PENDING`` is set from acceptance through the cycle g in which the
command takes its slot, and is clear from cycle g + 1.
``CMD_BUSY`` is set from acceptance until the command completes: a write
completes when its table is written, a read when its data is in the readback
registers. A read of ``STATUS`` that shows ``CMD_BUSY`` clear after a read
command therefore always finds the command's data in ``READ0`` to ``READ7``.
Reading back an entry that was never written returns unknown data.

A command that takes its slot in cycle g completes at its k-th unheld edge
after cycle g, with k from the table below and L = ``LEVELS``. With no hold,
``CMD_BUSY`` is therefore clear from cycle g + k + 1, and a command write
that waited for it is accepted at the edge after that completion.

.. list-table::
   :header-rows: 1

   * - Table
     - k for a write
     - k for a read
   * - root
     - 1
     - 4
   * - level n
     - 4n + 1
     - 4n + 4
   * - spill
     - 5
     - 5
   * - bucket
     - 4L + 5
     - 4L + 8
   * - result
     - 4L + 11
     - 4L + 14

Reset
-----

The block has one clock domain and one reset. Reset clears every slot in the
pipeline, the result ports, the command in flight and its pending state, the
staging and readback registers, ``COMMAND``, every list enable, every spill
valid bit and ``ERROR_COUNT``, and sets ``GLOBAL_DEFAULT`` to its reset value.
After reset every list is disabled, so every key gets the global default until
firmware enables a list.

Reset clears the list enables and spill valid bits and no other table bit.
Apart from them, whenever ``rst_n`` falls no table entry changes except the
one that the command in flight writes. That entry holds either its old or its
new value, whole, unless ``rst_n`` falls within the setup and hold window of
the clock edge that makes the write, which can leave it unknown. Firmware
that cannot tell whether a command completed before a reset writes its entry
again.

No key is taken and no AXI transfer is accepted while ``rst_n`` is low. A
key offered in the first cycle after reset is taken. The AXI readies are low
in the first cycle after reset and rise at its closing edge, so an access
offered in that cycle is taken at the end of the second cycle. A result due
from a key taken before reset is never delivered.

Reset asserts asynchronously, and the result ports are registers that reset
clears, so they change as ``rst_n`` falls, at any phase of the clock. A result
on the ports in the cycle in which ``rst_n`` falls can therefore reach a
following stage that keeps running either whole, not at all, or with some
bits cleared, for example with part of its result word. A following stage
that is not reset with the block must take no result from the ports in that
cycle, for example by holding ``down_acl_hold`` high in it.

Meetings on one entry
---------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - a command and a lookup on one entry, at any slot distance
     - the lookup sees the command if and only if the command's slot entered
       first
   * - a root write that changes the tree, default, spill mask and enable
     - one slot, a lookup sees all four new or all four old
   * - a spill entry written and a root entry that admits it
     - two slots, a lookup between them sees the new entry only if the old
       mask admitted it
   * - a write and a read of the same entry as successive commands
     - the read returns the written entry
   * - the hold in any cycle of a command's flight
     - the command's slot is frozen with the others and keeps its place
   * - a command write while another command is in flight
     - its response waits until the earlier command completes
   * - an out-of-range key and a write to ``ERROR_COUNT`` at one edge
     - the key is counted after the clear
   * - a ``GLOBAL_DEFAULT`` write and a result
     - the result takes the value of the cycle before it first appears
   * - a reset during a command
     - ``CMD_BUSY`` is clear after reset, the entry the command writes holds
       its old or its new value, whole, and no other entry changes (see
       Reset)

Programming
-----------

The visible set
~~~~~~~~~~~~~~~

What a key K of an enabled list l can match is its visible set: the valid
ways in the way mask of the bucket row that K's walk reaches, and the valid
spill entries in l's spill mask. Firmware keeps one invariant for every
enabled list: for every key, the list's best matching rule is in the key's
visible set, and nothing in the visible set is better than it. A list is the
ranked set of its rules, so the invariant makes the lookup return the list's
best match for every key.

An edit turns an old list into a new one. It is hitless when, for every key,
the lookup returns the old list's best match up to one write and the new
list's best match from that write on.

Write order
~~~~~~~~~~~

Every edit uses one order:

1. Write the result words of the rule IDs that the new list brings in. A rule
   ID freed by an edit is reused only in a later edit.
2. Add, best first across buckets and spill, every rule copy that the new
   tables hold and the old ones lack. This includes copies of surviving rules
   into buckets where they become a key's best match once a better rule goes.
   A spill add writes the entry, then the root entry with its mask bit set.
3. Remove, worst first, every copy that the new tables lack: invalidate a
   way, clear a way mask bit by a leaf write, or clear a spill mask bit by a
   root write and then invalidate the spill entry once no list admits it.

A key's best match after step 2 is the better of the old and the new best,
and each write of step 3 can only hand it over to the new best, so a key
changes from the old best to the new one once. A rule's action changes by one
result write. A rule's match fields change through a new copy under a new rule
ID: add the new copy, then remove the old one.

Cuts
~~~~

A structural change is built where no lookup can reach it and made live by
one write:

- a rebuilt subtree or a new bucket row is written into free entries, every
  way of a new row in its leaf's mask first, and made live by one write of the
  parent entry or the root entry;
- a leaf split writes the new children and their rows first and then turns
  the leaf into a node with one write;
- a new list, or a whole-list replacement, writes its tree, rows and spill
  entries first and goes live with one root write that sets the tree, the
  default result, the spill mask and the enable together. The old list's
  entries and spill entries are freed after that write.

A cut made in the middle of an edit must make live the visible sets as they
stand at that point of the order: the old rules plus the adds made so far, or,
in step 3, minus the removes made so far. Enabling or disabling a list is one
root write.

Reuse
~~~~~

Because every lookup sees the tables as of its own slot, firmware can reuse a
freed entry, row, spill entry or rule ID right after the write that made it
unreachable, without waiting for lookups to drain. A reused row is admitted
only through a way mask whose ways have all been written for the new leaf, so
stale ways never match.
