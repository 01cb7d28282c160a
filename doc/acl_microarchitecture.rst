Jesolo-TCM ACL lookup microarchitecture
=======================================

The ACL lookup is a straight pipeline with no loop. One slot enters per
unheld cycle and carries a lookup, a command or nothing. Every stage register
is enabled by the inverted hold, so the hold freezes the pipeline as a whole
and the latency counts unheld cycles only. Each table is read by a lookup,
and written or read by a command, at one stage of its own, its home stage.
All the memories are single port through ``jt_ram_1rw``, because a slot never
carries both a lookup and a command.

Stages
------

A slot is in S0 in the cycle after the edge that takes its key or its
command. The RAM wrappers return data three unheld edges after the read, so a
slot that reads in Sk uses the data in Sk+3. With L the number of levels:

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - cycle before S0
     - ``jt_acl_ing``
     - key taken, list range check, grant of an idle slot to a pending command
   * - S0
     - ``jt_acl_lvl`` (root)
     - root memory and enable flop read by list, root write
   * - S3
     - ``jt_acl_lvl`` (root)
     - enable and range check, default and spill mask chosen, gather and child
       address
   * - S4k, k = 1 to L
     - ``jt_acl_lvl`` (level k)
     - level memory read at the child address when the entry is a node, write
   * - S4k+3
     - ``jt_acl_lvl`` (level k)
     - entry replaced by the read data, gather and child address
   * - S4 to S7
     - ``jt_acl_spl``
     - 32 matchers and the first select level in S4 (home), best of 32 by S7,
       delayed to S4L+9
   * - S4L+4
     - ``jt_acl_bkt``
     - way memories read at the leaf's row, write of one way
   * - S4L+7, S4L+8
     - ``jt_acl_bkt``
     - eight matchers and best of two, then best of four
   * - S4L+9
     - ``jt_acl_res``
     - merge of the tree and spill candidates
   * - S4L+10
     - ``jt_acl_res``
     - result memory read by the winner's rule ID, write
   * - S4L+13
     - ``jt_acl_res``
     - result word or default, output register

The output register is loaded at the end of S4L+13, so a result is delivered
4L+15 unheld cycles after its key: 31 in the reference build.

Home stages
-----------

.. list-table::
   :header-rows: 1

   * - Table
     - Home stage
     - Read data captured
     - Storage
   * - root and list enables
     - S0
     - S3
     - RAM of 122 bits, one enable flop per list
   * - level k
     - S4k
     - S4k+3
     - RAM of 74 bits
   * - spill
     - S4
     - S4
     - flops
   * - bucket
     - S4L+4
     - S4L+7
     - one RAM of 238 bits per way
   * - result
     - S4L+10
     - S4L+13
     - RAM of 16 bits

A command's completion is signalled in the unheld cycle in which its unit
writes the table or captures the read data. The registers clear
``CMD_BUSY`` at that edge.

Memories over 4,096 bits are built from fakeram7_2048x39 macros by
``jt_ram_1rw``, smaller ones from flops. The macro output is good only in the
cycle after a read. It is unknown after a cycle without enable, and a write
cycle loads it with the old word of the written row. The wrapper therefore
registers the read word at the edge after the read, whatever the hold. Its
next stage takes the macro output if that edge is unheld and the registered
word at a later unheld edge, so the data of a read is kept through any hold
and any write, and the design relies on nothing of the macro output past the
cycle after an access. At the reference build the ACL uses 80 macros: four
for the root, sixteen for the levels, 56 for the bucket ways and four for the
result table.

Units and interfaces
--------------------

Every unit takes ``clk``, ``rst_n`` and ``down_acl_hold``. Slots, walks and
candidates are the packed structs of ``jt_acl_pkg``. A unit's input is the
register of its home stage, owned by the unit before it, and its output is a
register of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - ``jt_acl_ing``
     - key ports, ``csr_ing_pending``, ``csr_ing_command``
     - ``ing_slot_s0``, ``ing_csr_grant`` (the command takes this cycle's
       slot), ``ing_csr_error`` (an out-of-range key is taken this cycle)
   * - ``jt_acl_lvl``
     - ``up_lvl_slot``, ``up_lvl_walk`` (home stage), ``csr_lvl_data``
     - ``lvl_down_slot``, ``lvl_down_walk`` (home + 4), ``lvl_spl_mask``
       (root only, S4), ``lvl_csr_completion``
   * - ``jt_acl_spl``
     - ``lvl_spl_slot``, ``lvl_spl_mask`` (S4), ``csr_spl_data``
     - ``spl_res_candidate`` (S4L+9), ``spl_csr_completion``
   * - ``jt_acl_bkt``
     - ``lvl_bkt_slot``, ``lvl_bkt_walk`` (S4L+4), ``csr_bkt_data``
     - ``bkt_res_slot``, ``bkt_res_walk``, ``bkt_res_candidate`` (S4L+9),
       ``bkt_csr_completion``
   * - ``jt_acl_res``
     - ``bkt_res_*``, ``spl_res_candidate``, ``csr_res_data``,
       ``csr_res_global_default``
     - result ports, ``res_csr_completion``
   * - ``jt_acl_csr``
     - AXI, ``ing_csr_grant``, ``ing_csr_error``, ``units_csr_completion``
       (indexed by table code)
     - AXI, ``csr_ing_pending``, ``csr_ing_command``, ``csr_units_data``
       (the entry of the command in flight), ``csr_res_global_default``

The command in flight keeps its entry in the registers' in-flight copy, which
is wired to every unit, and its slot carries only the command's operation,
table and index. A command can only complete after the slot that carries it
was granted, so the in-flight copy is stable for as long as any unit needs it.

The command field of each home stage register (``ing_slot_s0`` and every
``lvl_down_slot``), the result address of S4L+10 and the in-flight copy have
no reset. A reset in mid-cycle then changes only the slot kinds at the home
stages and the result unit's write flag, so a write enable can fall but not
rise, and the address and data under it hold.

Shared helpers
--------------

``jt_acl_match`` compares one rule with a key, combinationally.
``jt_acl_best`` picks the best of N candidates by (priority, rule ID) in a
balanced tree, the lower index winning a tie. ``jt_acl_bkt`` uses them for
its ways and ``jt_acl_spl`` for its entries.
