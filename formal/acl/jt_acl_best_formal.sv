// Proof harness for the best-of-N selects and the merge, each unit between free inputs.
module jt_acl_best_formal
  import jt_acl_pkg::*;
#(
    parameter int SELECT = 0,  // 0 jt_acl_best alone, 1 bucket row, 2 spill, 3 merge
    parameter int LEVELS = 4,
    parameter int WAYS = 8,
    parameter int ROWS = 8,
    parameter int SPILL_ENTRIES = 32,
    parameter int RULE_IDS = 64
) (
    input logic clk,

    // FREE INPUTS
    input logic                       reset,
    input logic                       down_acl_hold,
    input candidate_t                 candidates     [MAX_SPILL],
    input slot_t                      slot,
    input walk_t                      walk,
    input logic       [MAX_SPILL-1:0] spill_mask,
    input logic       [  STAGE_W-1:0] csr_data,
    input candidate_t                 tree_candidate,
    input candidate_t                 spill_candidate,
    input logic       [ RESULT_W-1:0] global_default
);

  // REFERENCE SELECT
  // The chosen candidate is valid exactly when one of the choices is. It
  // then ranks no lower than any valid choice, and it is the first valid
  // choice of its rank.
  function automatic logic is_best(candidate_t chosen, candidate_t choices[MAX_SPILL], int first,
                                   int count);
    logic any_valid;
    logic found;
    logic ok;
    any_valid = 1'b0;
    found = 1'b0;
    ok = 1'b1;
    for (int index = first; index < first + count; index++) begin
      if (choices[index].valid) begin
        any_valid = 1'b1;
        if ({choices[index].rule_priority, choices[index].rule_id} <
            {chosen.rule_priority, chosen.rule_id}) begin
          ok = 1'b0;
        end
        if (!found && {choices[index].rule_priority, choices[index].rule_id} ==
            {chosen.rule_priority, chosen.rule_id}) begin
          found = 1'b1;
          if (chosen != choices[index]) ok = 1'b0;
        end
      end
    end
    return any_valid ? chosen.valid && found && ok : !chosen.valid;
  endfunction

  // The lower of two candidates, the first on a tie
  function automatic candidate_t lower(candidate_t first, candidate_t second);
    if (second.valid && (!first.valid ||
        {second.rule_priority, second.rule_id} < {first.rule_priority, first.rule_id})) begin
      return second;
    end
    return first;
  endfunction

  // RESET
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  assign rst_n = started_r && !reset;

  // JT_ACL_BEST ALONE
  // Every N the builds use, with invalid candidates carrying any fields.
  if (SELECT == 0) begin : g_alone
    localparam int SIZES = 6;
    localparam int SIZE[SIZES] = '{1, 2, 3, 4, 5, 8};

    for (genvar size = 0; size < SIZES; size++) begin : g_size
      localparam int N = SIZE[size];
      candidate_t inputs[N];
      candidate_t best;

      for (genvar index = 0; index < N; index++) begin : g_input
        assign inputs[index] = candidates[index];
      end

      jt_acl_best #(
          .N(N)
      ) u_best (
          .candidates(inputs),
          .best      (best)
      );

      always_comb begin
        a_best : assert (is_best(best, candidates, 0, N));
      end

      if (N > 1) begin : g_cases
        always_comb begin
          cover (best.valid && best == candidates[N-1] && candidates[0].valid &&
                 candidates[0].rule_priority == best.rule_priority);
          cover (candidates[0].valid && candidates[N-1].valid &&
                 {candidates[0].rule_priority, candidates[0].rule_id} ==
                 {candidates[N-1].rule_priority, candidates[N-1].rule_id} &&
                 best == candidates[0] && candidates[1].valid &&
                 !({candidates[1].rule_priority, candidates[1].rule_id} <
                   {candidates[0].rule_priority, candidates[0].rule_id}));
        end
      end else begin : g_one
        always_comb begin
          cover (best.valid);
        end
      end
    end
  end

  // BUCKET ROW
  // The real jt_acl_bkt with eight ways. Its way candidates, formed from the
  // way memories and the matchers, are taken as they are, and the output two
  // unheld edges later must be the scan's best of them.
  if (SELECT == 1) begin : g_row
    slot_t       bkt_res_slot;
    walk_t       bkt_res_walk;
    candidate_t  bkt_res_candidate;
    completion_t bkt_csr_completion;
    candidate_t  ways_now[MAX_SPILL];
    candidate_t  ways_r[MAX_SPILL];  // at the pair registers
    candidate_t  ways_rr[MAX_SPILL];  // at the output register

    jt_acl_bkt #(
        .WAYS  (WAYS),
        .ROWS  (ROWS),
        .LEVELS(LEVELS)
    ) dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .down_acl_hold     (down_acl_hold),
        .lvl_bkt_slot      (slot),
        .lvl_bkt_walk      (walk),
        .csr_bkt_data      (csr_data),
        .bkt_res_slot      (bkt_res_slot),
        .bkt_res_walk      (bkt_res_walk),
        .bkt_res_candidate (bkt_res_candidate),
        .bkt_csr_completion(bkt_csr_completion)
    );

    for (genvar index = 0; index < MAX_SPILL; index++) begin : g_way
      if (index < WAYS) begin : g_used
        assign ways_now[index] = dut.way_candidate[index];
      end else begin : g_unused
        assign ways_now[index] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int index = 0; index < MAX_SPILL; index++) begin
          ways_r[index]  <= '0;
          ways_rr[index] <= '0;
        end
      end else if (!down_acl_hold) begin
        ways_r  <= ways_now;
        ways_rr <= ways_r;
      end
    end

    always_comb begin
      if (rst_n) begin
        a_row_best : assert (is_best(bkt_res_candidate, ways_rr, 0, WAYS));
        for (int pair = 0; pair < WAYS / 2; pair++) begin
          assert (is_best(dut.pair_best_r4[pair], ways_r, 2 * pair, 2));
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (bkt_res_candidate.valid && bkt_res_candidate == ways_rr[WAYS-1] &&
               ways_rr[0].valid && ways_rr[3].valid);
        cover (bkt_res_candidate.valid && ways_rr[2].valid && ways_rr[5].valid &&
               {ways_rr[2].rule_priority, ways_rr[2].rule_id} ==
               {ways_rr[5].rule_priority, ways_rr[5].rule_id});
      end
    end
  end

  // SPILL
  // The real jt_acl_spl with 32 entries. Its entry candidates at the home
  // stage are taken as they are, and the output at the merge stage must be
  // the scan's best of them.
  if (SELECT == 2) begin : g_spill
    localparam int DONE_STAGE = SPILL_STAGE + 3;
    localparam int MERGE = merge_stage(LEVELS);
    localparam int FIRST_GROUPS = (SPILL_ENTRIES + 1) / 2;
    localparam int SECOND_SIZE = (FIRST_GROUPS < 4) ? FIRST_GROUPS : 4;
    localparam int SECOND_GROUPS = (FIRST_GROUPS + SECOND_SIZE - 1) / SECOND_SIZE;

    candidate_t  spl_res_candidate;
    completion_t spl_csr_completion;
    candidate_t  entries_now[MAX_SPILL];
    candidate_t  entries_s5[MAX_SPILL];
    candidate_t  entries_s6[MAX_SPILL];
    candidate_t  expected[DONE_STAGE:MERGE];

    jt_acl_spl #(
        .SPILL_ENTRIES(SPILL_ENTRIES),
        .LEVELS       (LEVELS)
    ) dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .down_acl_hold     (down_acl_hold),
        .lvl_spl_slot      (slot),
        .lvl_spl_mask      (spill_mask),
        .csr_spl_data      (csr_data),
        .spl_res_candidate (spl_res_candidate),
        .spl_csr_completion(spl_csr_completion)
    );

    for (genvar index = 0; index < MAX_SPILL; index++) begin : g_entry
      if (index < SPILL_ENTRIES) begin : g_used
        assign entries_now[index] = dut.entry_candidate[index];
      end else begin : g_unused
        assign entries_now[index] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int index = 0; index < MAX_SPILL; index++) begin
          entries_s5[index] <= '0;
          entries_s6[index] <= '0;
        end
        for (int stage = DONE_STAGE; stage <= MERGE; stage++) expected[stage] <= '0;
      end else if (!down_acl_hold) begin
        entries_s5 <= entries_now;
        entries_s6 <= entries_s5;
        expected[DONE_STAGE] <= dut.spill_best;
        for (int stage = DONE_STAGE + 1; stage <= MERGE; stage++) begin
          expected[stage] <= expected[stage-1];
        end
      end
    end

    // The best of all entries is formed in S6, and the delay to the merge
    // stage must keep it.
    always_comb begin
      if (rst_n) begin
        a_spill_best : assert (is_best(dut.spill_best, entries_s6, 0, SPILL_ENTRIES));
        a_spill_delay : assert (spl_res_candidate == expected[MERGE]);
        for (int group = 0; group < FIRST_GROUPS; group++) begin
          assert (is_best(dut.first_best_s5[group], entries_s5, 2 * group, 2));
        end
        for (int group = 0; group < SECOND_GROUPS; group++) begin
          assert (is_best(dut.second_best_s6[group], entries_s6, 2 * SECOND_SIZE * group,
                          2 * SECOND_SIZE));
        end
        for (int stage = DONE_STAGE; stage < MERGE; stage++) begin
          assert (dut.delay_s[stage] == expected[stage]);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (dut.spill_best.valid && dut.spill_best == entries_s6[SPILL_ENTRIES-1]);
        cover (dut.spill_best.valid && entries_s6[1].valid && entries_s6[30].valid &&
               {entries_s6[1].rule_priority, entries_s6[1].rule_id} ==
               {entries_s6[30].rule_priority, entries_s6[30].rule_id});
      end
    end
  end

  // MERGE
  // The real jt_acl_res. The lower of the tree and spill candidates at the
  // merge stage must come out as the hit and rule ID five unheld edges later.
  if (SELECT == 3) begin : g_merge
    localparam int DELAY = result_stage(LEVELS) + 4 - merge_stage(LEVELS);

    typedef struct packed {
      logic                 lookup;
      logic                 hit;
      logic [RULE_ID_W-1:0] rule_id;
    } merged_t;

    completion_t res_csr_completion;
    logic        res_down_valid;
    result_t     res_down_result;
    merged_t     merged;
    merged_t     expected[1:DELAY];
    candidate_t  winner;

    jt_acl_res #(
        .RULE_IDS(RULE_IDS),
        .LEVELS  (LEVELS)
    ) dut (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .down_acl_hold         (down_acl_hold),
        .bkt_res_slot          (slot),
        .bkt_res_walk          (walk),
        .csr_res_data          (csr_data),
        .bkt_res_candidate     (tree_candidate),
        .spl_res_candidate     (spill_candidate),
        .csr_res_global_default(global_default),
        .res_csr_completion    (res_csr_completion),
        .res_down_valid        (res_down_valid),
        .res_down_result       (res_down_result)
    );

    always_comb begin
      winner = lower(tree_candidate, spill_candidate);
      merged = '0;
      merged.lookup = slot.kind == SLOT_LOOKUP;
      if (merged.lookup) begin
        merged.hit = winner.valid;
        merged.rule_id = winner.valid ? winner.rule_id : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int stage = 1; stage <= DELAY; stage++) expected[stage] <= '0;
      end else if (!down_acl_hold) begin
        expected[1] <= merged;
        for (int stage = 2; stage <= DELAY; stage++) expected[stage] <= expected[stage-1];
      end
    end

    always_comb begin
      if (rst_n) begin
        a_merge_valid : assert (res_down_valid == expected[DELAY].lookup);
        a_merge_best : assert (res_down_result.hit == expected[DELAY].hit &&
                               res_down_result.rule_id == expected[DELAY].rule_id);
        for (int stage = 1; stage <= DELAY; stage++) begin
          if (!expected[stage].lookup) assert (!expected[stage].hit);
          if (!expected[stage].hit) assert (expected[stage].rule_id == '0);
        end
        assert (dut.track_s10.lookup == expected[1].lookup && dut.track_s10.hit == expected[1].hit &&
                dut.track_s10.rule_id == expected[1].rule_id);
        assert (dut.track_s11.lookup == expected[2].lookup && dut.track_s11.hit == expected[2].hit &&
                dut.track_s11.rule_id == expected[2].rule_id);
        assert (dut.track_s12.lookup == expected[3].lookup && dut.track_s12.hit == expected[3].hit &&
                dut.track_s12.rule_id == expected[3].rule_id);
        assert (dut.track_s13.lookup == expected[4].lookup && dut.track_s13.hit == expected[4].hit &&
                dut.track_s13.rule_id == expected[4].rule_id);
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (res_down_valid && res_down_result.hit && expected[DELAY].hit &&
               res_down_result.rule_id != '0);
      end
      if (rst_n && slot.kind == SLOT_LOOKUP && tree_candidate.valid && spill_candidate.valid) begin
        cover (tree_candidate.rule_priority == spill_candidate.rule_priority &&
               tree_candidate.rule_id > spill_candidate.rule_id);
        cover (tree_candidate.rule_priority > spill_candidate.rule_priority &&
               tree_candidate.rule_id < spill_candidate.rule_id);
      end
    end
  end

endmodule
