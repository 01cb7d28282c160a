// Best of N candidates by (priority, rule ID), the lower index winning a tie.
module jt_acl_best
  import jt_acl_pkg::*;
#(
    parameter int N = 8
) (
    input  candidate_t candidates[N],
    output candidate_t best
);

  localparam int DEPTH = (N > 1) ? $clog2(N) : 0;
  localparam int LEAVES = 1 << DEPTH;

  // PAIRWISE TREE
  // Level 0 holds the inputs padded with invalid candidates, and each level
  // halves the count. The right member wins only when strictly better.
  for (genvar level = 0; level <= DEPTH; level++) begin : g_level
    candidate_t node[LEAVES>>level];

    if (level == 0) begin : g_inputs
      for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
        if (leaf < N) begin : g_used
          assign node[leaf] = candidates[leaf];
        end else begin : g_pad
          assign node[leaf] = '0;
        end
      end
    end else begin : g_compare
      for (genvar pair = 0; pair < (LEAVES >> level); pair++) begin : g_pair
        assign node[pair] = better(
            g_level[level-1].node[2*pair+1], g_level[level-1].node[2*pair]
        ) ? g_level[level-1].node[2*pair+1] : g_level[level-1].node[2*pair];
      end
    end
  end

  assign best = g_level[DEPTH].node[0];

endmodule
