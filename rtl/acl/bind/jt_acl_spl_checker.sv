// Assertions for the spill table: entry writes, select against a shadow minimum, delay and completion.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_spl_checker
  import jt_acl_pkg::*;
#(
    parameter int SPILL_ENTRIES = 32,
    parameter int LEVELS        = 4
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    input slot_t                 lvl_spl_slot,
    input logic  [MAX_SPILL-1:0] lvl_spl_mask,
    input logic  [  STAGE_W-1:0] csr_spl_data,

    input candidate_t  spl_res_candidate,
    input completion_t spl_csr_completion,

    // Entry state and the select inputs
    input logic       [            SPILL_ENTRIES-1:0] entry_valid,
    input logic       [            SPILL_ENTRIES-1:0] entry_write,
    input logic       [index_bits(SPILL_ENTRIES)-1:0] entry_index,
    input candidate_t                                 entry_candidate[SPILL_ENTRIES]
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int OUT_STAGE = merge_stage(LEVELS) - SPILL_STAGE;
  localparam int ENTRY_BITS = index_bits(SPILL_ENTRIES);

  // HOME STAGE
  logic home_lookup;
  logic home_write;
  logic home_read;
  int   home_entry;

  assign home_lookup = lvl_spl_slot.kind == SLOT_LOOKUP;
  assign home_write = lvl_spl_slot.kind == SLOT_COMMAND &&
      lvl_spl_slot.command.target == TABLE_SPILL && !lvl_spl_slot.command.read;
  assign home_read = lvl_spl_slot.kind == SLOT_COMMAND &&
      lvl_spl_slot.command.target == TABLE_SPILL && lvl_spl_slot.command.read;
  assign home_entry = int'(lvl_spl_slot.command.index[ENTRY_BITS-1:0]);

  // SHADOW
  // Entry k holds what was at home k unheld edges ago.
  logic       shadow_lookup[1:OUT_STAGE];
  candidate_t expected_best[1:OUT_STAGE];
  candidate_t entries_best;

  // Lowest (priority, rule ID) of the valid entry candidates, the first entry on a tie
  always_comb begin
    entries_best = '0;
    for (int entry = 0; entry < SPILL_ENTRIES; entry++) begin
      if (entry_candidate[entry].valid && (!entries_best.valid ||
          {entry_candidate[entry].rule_priority, entry_candidate[entry].rule_id} <
          {entries_best.rule_priority, entries_best.rule_id})) begin
        entries_best = entry_candidate[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= OUT_STAGE; stage++) begin
        shadow_lookup[stage] <= 1'b0;
        expected_best[stage] <= '0;
      end
    end else if (!down_acl_hold) begin
      shadow_lookup[1] <= home_lookup;
      expected_best[1] <= entries_best;
      for (int stage = 2; stage <= OUT_STAGE; stage++) begin
        shadow_lookup[stage] <= shadow_lookup[stage-1];
        expected_best[stage] <= expected_best[stage-1];
      end
    end
  end

  // CANDIDATE
  a_candidate_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_res_candidate.valid |-> shadow_lookup[OUT_STAGE]);

  a_best_of_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_best[OUT_STAGE].valid ? spl_res_candidate == expected_best[OUT_STAGE] :
      !spl_res_candidate.valid);

  for (genvar entry = 0; entry < SPILL_ENTRIES; entry++) begin : g_entry
    a_entry_admitted :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_candidate[entry].valid |->
        home_lookup && lvl_spl_mask[entry] && entry_valid[entry]);

    // ENTRY WRITES
    a_write_at_home :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_write[entry] |-> !down_acl_hold && home_write && home_entry == entry);

    a_write_made :
    assert property (@(posedge clk) disable iff (!rst_n)
        home_write && home_entry == entry && !down_acl_hold |-> entry_write[entry]);
  end

  // COMPLETION
  a_completion_for_spill :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_csr_completion.done == (!down_acl_hold && (home_write || home_read)));

  a_write_completion_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_csr_completion.done && home_write |-> spl_csr_completion.data == '0);

  a_read_completion_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      spl_csr_completion.done |-> spl_csr_completion.data[STAGE_W-1:RULE_W] == '0);

  // COVERAGE
  c_every_entry_matches :
  cover property (@(posedge clk) disable iff (!rst_n)
      home_lookup && entry_candidate[0].valid && entry_candidate[SPILL_ENTRIES-1].valid);

  c_candidate_under_hold :
  cover property (@(posedge clk) disable iff (!rst_n) spl_res_candidate.valid && down_acl_hold);

  // RESET IN A WRITE CYCLE
  jt_acl_write_checker #(
      .SELECTS  (SPILL_ENTRIES),
      .ADDRESS_W(ENTRY_BITS),
      .DATA_W   (RULE_W - 1),
      .DECODE_W (COMMAND_W)
  ) u_write_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_select(entry_write),
      .address     (entry_index),
      .write_data  (csr_spl_data[RULE_W-1:1]),
      .decode      (lvl_spl_slot.command)
  );

  // verilator lint_on SYNCASYNCNET

endmodule

bind jt_acl_spl jt_acl_spl_checker #(
    .SPILL_ENTRIES(SPILL_ENTRIES),
    .LEVELS       (LEVELS)
) u_spl_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .down_acl_hold     (down_acl_hold),
    .lvl_spl_slot      (lvl_spl_slot),
    .lvl_spl_mask      (lvl_spl_mask),
    .csr_spl_data      (csr_spl_data),
    .spl_res_candidate (spl_res_candidate),
    .spl_csr_completion(spl_csr_completion),
    .entry_valid       (entry_valid),
    .entry_write       (entry_write),
    .entry_index       (home_entry),
    .entry_candidate   (entry_candidate)
);
