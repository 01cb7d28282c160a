// Assertions for the bucket row: timing against a slot shadow, way accesses, select and completion.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_bkt_checker
  import jt_acl_pkg::*;
#(
    parameter int WAYS   = 8,
    parameter int ROWS   = 2048,
    parameter int LEVELS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    input slot_t               lvl_bkt_slot,
    input walk_t               lvl_bkt_walk,
    input logic  [STAGE_W-1:0] csr_bkt_data,

    input slot_t       bkt_res_slot,
    input walk_t       bkt_res_walk,
    input candidate_t  bkt_res_candidate,
    input completion_t bkt_csr_completion,

    // Way ports and the select inputs
    input logic       [index_bits(ROWS)-1:0] home_row,
    input logic       [            WAYS-1:0] way_read,
    input logic       [            WAYS-1:0] way_write,
    input candidate_t                        way_candidate[WAYS]
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int READ_STAGE = RAM_DELAY;  // edges from home to the way data
  localparam int OUT_STAGE = merge_stage(LEVELS) - bucket_stage(LEVELS);
  localparam int ROW_BITS = index_bits(ROWS);

  // HOME STAGE
  leaf_t home_leaf;
  logic  home_lookup;
  logic  home_write;
  logic  home_read;
  int    home_way;

  assign home_leaf = leaf_t'(lvl_bkt_walk.entry);
  assign home_lookup = lvl_bkt_slot.kind == SLOT_LOOKUP && home_leaf.kind == KIND_LEAF;
  assign home_write = lvl_bkt_slot.kind == SLOT_COMMAND &&
      lvl_bkt_slot.command.target == TABLE_BUCKET && !lvl_bkt_slot.command.read;
  assign home_read = lvl_bkt_slot.kind == SLOT_COMMAND &&
      lvl_bkt_slot.command.target == TABLE_BUCKET && lvl_bkt_slot.command.read;
  assign home_way = int'(lvl_bkt_slot.command.index[WAY_INDEX_W-1:0]);

  // SLOT SHADOW
  // Entry k holds what was at home k unheld edges ago.
  slot_t                     shadow_slot      [           1:OUT_STAGE];
  logic                      shadow_use_global[           1:OUT_STAGE];
  logic       [RESULT_W-1:0] shadow_default   [           1:OUT_STAGE];
  logic                      shadow_lookup    [           1:OUT_STAGE];
  logic       [MAX_WAYS-1:0] shadow_way_mask  [           1:OUT_STAGE];
  logic                      shadow_read      [           1:OUT_STAGE];
  candidate_t                expected_best    [READ_STAGE+1:OUT_STAGE];
  candidate_t                ways_best;

  // Lowest (priority, rule ID) of the valid way candidates, the first way on a tie
  always_comb begin
    ways_best = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (way_candidate[way].valid && (!ways_best.valid ||
          {way_candidate[way].rule_priority, way_candidate[way].rule_id} <
          {ways_best.rule_priority, ways_best.rule_id})) begin
        ways_best = way_candidate[way];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= OUT_STAGE; stage++) begin
        shadow_slot[stage]       <= '0;
        shadow_use_global[stage] <= 1'b0;
        shadow_default[stage]    <= '0;
        shadow_lookup[stage]     <= 1'b0;
        shadow_way_mask[stage]   <= '0;
        shadow_read[stage]       <= 1'b0;
      end
      for (int stage = READ_STAGE + 1; stage <= OUT_STAGE; stage++) begin
        expected_best[stage] <= '0;
      end
    end else if (!down_acl_hold) begin
      shadow_slot[1]       <= lvl_bkt_slot;
      shadow_use_global[1] <= lvl_bkt_walk.use_global;
      shadow_default[1]    <= lvl_bkt_walk.default_result;
      shadow_lookup[1]     <= home_lookup;
      shadow_way_mask[1]   <= home_leaf.way_mask;
      shadow_read[1]       <= home_read;
      for (int stage = 2; stage <= OUT_STAGE; stage++) begin
        shadow_slot[stage]       <= shadow_slot[stage-1];
        shadow_use_global[stage] <= shadow_use_global[stage-1];
        shadow_default[stage]    <= shadow_default[stage-1];
        shadow_lookup[stage]     <= shadow_lookup[stage-1];
        shadow_way_mask[stage]   <= shadow_way_mask[stage-1];
        shadow_read[stage]       <= shadow_read[stage-1];
      end
      expected_best[READ_STAGE+1] <= ways_best;
      for (int stage = READ_STAGE + 2; stage <= OUT_STAGE; stage++) begin
        expected_best[stage] <= expected_best[stage-1];
      end
    end
  end

  // OUTPUTS IN STEP WITH THE SLOT
  a_slot_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) bkt_res_slot == shadow_slot[OUT_STAGE]);

  a_walk_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_res_walk.use_global == shadow_use_global[OUT_STAGE] &&
      bkt_res_walk.default_result == shadow_default[OUT_STAGE]);

  a_candidate_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_res_candidate.valid |-> shadow_lookup[OUT_STAGE] && bkt_res_slot.kind == SLOT_LOOKUP);

  // SELECT
  a_best_of_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_best[OUT_STAGE].valid ? bkt_res_candidate == expected_best[OUT_STAGE] :
      !bkt_res_candidate.valid);

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    a_way_admitted :
    assert property (@(posedge clk) disable iff (!rst_n)
        way_candidate[way].valid |->
        shadow_lookup[READ_STAGE] && shadow_way_mask[READ_STAGE][way]);

    // WAY ACCESS
    a_read_at_home :
    assert property (@(posedge clk) disable iff (!rst_n)
        way_read[way] |-> home_lookup || (home_read && home_way == way));

    a_write_at_home :
    assert property (@(posedge clk) disable iff (!rst_n)
        way_write[way] |-> !down_acl_hold && home_write && home_way == way);

    a_write_made :
    assert property (@(posedge clk) disable iff (!rst_n)
        home_write && home_way == way && !down_acl_hold |-> way_write[way]);

    a_lookup_reads :
    assert property (@(posedge clk) disable iff (!rst_n) home_lookup |-> way_read[way]);
  end

  a_lookup_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_lookup |-> home_row == home_leaf.row[ROW_BITS-1:0]);

  a_command_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_write || home_read |->
      home_row == lvl_bkt_slot.command.index[WAY_INDEX_W+:ROW_BITS]);

  // COMPLETION
  a_completion_for_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_csr_completion.done == (!down_acl_hold && (home_write || shadow_read[READ_STAGE])));

  // Under the one-command rule a write never meets a read in flight. Where
  // a testbench overlaps them, the read data is presented.
  a_write_completion_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_csr_completion.done && home_write && !shadow_read[READ_STAGE] |->
      bkt_csr_completion.data == '0);

  a_read_completion_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_csr_completion.done |-> bkt_csr_completion.data[STAGE_W-1:RULE_W] == '0);

  // COVERAGE
  c_all_ways_match :
  cover property (@(posedge clk) disable iff (!rst_n)
      shadow_lookup[READ_STAGE] && shadow_way_mask[READ_STAGE][WAYS-1:0] == '1 &&
      ways_best.valid);

  c_candidate_under_hold :
  cover property (@(posedge clk) disable iff (!rst_n) bkt_res_candidate.valid && down_acl_hold);

  c_read_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
      bkt_csr_completion.done && shadow_read[READ_STAGE]);

  // RESET IN A WRITE CYCLE
  jt_acl_write_checker #(
      .SELECTS  (WAYS),
      .ADDRESS_W(ROW_BITS),
      .DATA_W   (RULE_W),
      .DECODE_W (COMMAND_W)
  ) u_write_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_select(way_write),
      .address     (home_row),
      .write_data  (csr_bkt_data[RULE_W-1:0]),
      .decode      (lvl_bkt_slot.command)
  );

  // verilator lint_on SYNCASYNCNET

endmodule

bind jt_acl_bkt jt_acl_bkt_checker #(
    .WAYS  (WAYS),
    .ROWS  (ROWS),
    .LEVELS(LEVELS)
) u_bkt_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .down_acl_hold     (down_acl_hold),
    .lvl_bkt_slot      (lvl_bkt_slot),
    .lvl_bkt_walk      (lvl_bkt_walk),
    .csr_bkt_data      (csr_bkt_data),
    .bkt_res_slot      (bkt_res_slot),
    .bkt_res_walk      (bkt_res_walk),
    .bkt_res_candidate (bkt_res_candidate),
    .bkt_csr_completion(bkt_csr_completion),
    .home_row          (home_row),
    .way_read          (way_read),
    .way_write         (way_write),
    .way_candidate     (way_candidate)
);
