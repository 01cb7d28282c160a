// Spill table: entries in flops, one matcher per entry and the best-of-entries select.
module jt_acl_spl
  import jt_acl_pkg::*;
#(
    parameter int SPILL_ENTRIES = 32,
    parameter int LEVELS        = 4
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    // S4
    // The slot's list and tag, mask bits past the build's entries and staged
    // bits above a rule are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t                 lvl_spl_slot,
    input logic  [MAX_SPILL-1:0] lvl_spl_mask,
    input logic  [  STAGE_W-1:0] csr_spl_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // S4L+9
    output candidate_t  spl_res_candidate,
    output completion_t spl_csr_completion
);

  localparam int ENTRY_BITS = index_bits(SPILL_ENTRIES);

  // SELECT TREE
  // Pairs at S4 into S5, then groups of up to four into S6 and S7.
  // Thirty-two entries need all three levels, and smaller tables keep the
  // same stages.
  localparam int FIRST_GROUPS = (SPILL_ENTRIES + 1) / 2;
  localparam int SECOND_SIZE = (FIRST_GROUPS < 4) ? FIRST_GROUPS : 4;
  localparam int SECOND_GROUPS = (FIRST_GROUPS + SECOND_SIZE - 1) / SECOND_SIZE;
  localparam int SELECT_DONE_STAGE = SPILL_STAGE + 3;
  localparam int MERGE_STAGE = merge_stage(LEVELS);

  logic                           hold;
  logic                           home_lookup;
  logic                           home_command;
  logic                           home_write;
  logic                           home_read;
  logic       [   ENTRY_BITS-1:0] home_entry;

  logic       [SPILL_ENTRIES-1:0] entry_valid;
  logic       [       RULE_W-1:1] entry_fields   [                  SPILL_ENTRIES];
  rule_t                          entry_rule     [                  SPILL_ENTRIES];
  logic       [SPILL_ENTRIES-1:0] entry_write;
  logic       [SPILL_ENTRIES-1:0] entry_match;
  candidate_t                     entry_candidate[                  SPILL_ENTRIES];

  candidate_t                     first_best     [                   FIRST_GROUPS];
  candidate_t                     first_best_s5  [                   FIRST_GROUPS];
  candidate_t                     second_best    [                  SECOND_GROUPS];
  candidate_t                     second_best_s6 [                  SECOND_GROUPS];
  candidate_t                     spill_best;
  candidate_t                     delay_s        [SELECT_DONE_STAGE:MERGE_STAGE-1];

  assign hold = down_acl_hold;

  // HOME STAGE DECODE
  assign home_lookup = lvl_spl_slot.kind == SLOT_LOOKUP;
  assign home_command = (lvl_spl_slot.kind == SLOT_COMMAND) &&
      (lvl_spl_slot.command.target == TABLE_SPILL);
  assign home_write = home_command && !lvl_spl_slot.command.read;
  assign home_read = home_command && lvl_spl_slot.command.read;
  assign home_entry = lvl_spl_slot.command.index[ENTRY_BITS-1:0];

  // ENTRIES
  // Only the valid bits are reset, the fields keep their contents.
  for (genvar entry = 0; entry < SPILL_ENTRIES; entry++) begin : g_entry
    assign entry_write[entry] = home_write && (home_entry == ENTRY_BITS'(entry)) && !hold;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid[entry] <= 1'b0;
      end else if (entry_write[entry]) begin
        entry_valid[entry] <= csr_spl_data[0];
      end
    end

    always_ff @(posedge clk) begin
      if (entry_write[entry]) begin
        entry_fields[entry] <= csr_spl_data[RULE_W-1:1];
      end
    end

    assign entry_rule[entry] = rule_t'({entry_fields[entry], entry_valid[entry]});

    // MATCH
    jt_acl_match u_match (
        .rule (entry_rule[entry]),
        .key  (lvl_spl_slot.key),
        .match(entry_match[entry])
    );

    always_comb begin
      entry_candidate[entry] = '0;
      if (home_lookup && lvl_spl_mask[entry] && entry_valid[entry] && entry_match[entry]) begin
        entry_candidate[entry].valid = 1'b1;
        entry_candidate[entry].rule_priority = entry_rule[entry].rule_priority;
        entry_candidate[entry].rule_id = entry_rule[entry].rule_id;
      end
    end
  end

  // FIRST SELECT LEVEL
  for (genvar group = 0; group < FIRST_GROUPS; group++) begin : g_first
    candidate_t members[2];

    assign members[0] = entry_candidate[2*group];
    if (2 * group + 1 < SPILL_ENTRIES) begin : g_two
      assign members[1] = entry_candidate[2*group+1];
    end else begin : g_one
      assign members[1] = '0;
    end

    jt_acl_best #(
        .N(2)
    ) u_best (
        .candidates(members),
        .best      (first_best[group])
    );
  end

  // SECOND SELECT LEVEL
  for (genvar group = 0; group < SECOND_GROUPS; group++) begin : g_second
    candidate_t members[SECOND_SIZE];

    for (genvar member = 0; member < SECOND_SIZE; member++) begin : g_member
      if (group * SECOND_SIZE + member < FIRST_GROUPS) begin : g_used
        assign members[member] = first_best_s5[group*SECOND_SIZE+member];
      end else begin : g_pad
        assign members[member] = '0;
      end
    end

    jt_acl_best #(
        .N(SECOND_SIZE)
    ) u_best (
        .candidates(members),
        .best      (second_best[group])
    );
  end

  // LAST SELECT LEVEL
  jt_acl_best #(
      .N(SECOND_GROUPS)
  ) u_best (
      .candidates(second_best_s6),
      .best      (spill_best)
  );

  // SELECT REGISTERS AND DELAY TO THE MERGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int group = 0; group < FIRST_GROUPS; group++) begin
        first_best_s5[group] <= '0;
      end
      for (int group = 0; group < SECOND_GROUPS; group++) begin
        second_best_s6[group] <= '0;
      end
      for (int stage = SELECT_DONE_STAGE; stage < MERGE_STAGE; stage++) begin
        delay_s[stage] <= '0;
      end
      spl_res_candidate <= '0;
    end else if (!hold) begin
      first_best_s5              <= first_best;
      second_best_s6             <= second_best;
      delay_s[SELECT_DONE_STAGE] <= spill_best;
      for (int stage = SELECT_DONE_STAGE + 1; stage < MERGE_STAGE; stage++) begin
        delay_s[stage] <= delay_s[stage-1];
      end
      spl_res_candidate <= delay_s[MERGE_STAGE-1];
    end
  end

  // COMPLETION
  // A write completes at its edge, a read captures the entry in the same cycle.
  always_comb begin
    spl_csr_completion = '0;
    if (home_command) begin
      spl_csr_completion.done = !hold;
    end
    if (home_read) begin
      spl_csr_completion.data = STAGE_W'(entry_rule[home_entry]);
    end
  end

endmodule
