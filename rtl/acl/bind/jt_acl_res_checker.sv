// Assertions on the ACL result unit: merge, result memory access and the output register.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_res_checker
  import jt_acl_pkg::*;
#(
    parameter int RULE_IDS = 8192,
    parameter int LEVELS   = 4
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    // MERGE STAGE
    input slot_t      bkt_res_slot,
    input walk_t      bkt_res_walk,
    input candidate_t bkt_res_candidate,
    input candidate_t spl_res_candidate,

    // HOST
    input logic        [ STAGE_W-1:0] csr_res_data,
    input logic        [RESULT_W-1:0] csr_res_global_default,
    input completion_t                res_csr_completion,

    // RESULT
    input logic    res_down_valid,
    input result_t res_down_result,

    // RESULT MEMORY PORT
    input logic                        memory_read,
    input logic                        memory_write,
    input logic [$clog2(RULE_IDS)-1:0] memory_address,
    input logic [        RESULT_W-1:0] memory_word
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int INDEX_BITS = $clog2(RULE_IDS);

  // Stage numbers count from S(4 LEVELS), as in the unit.
  localparam int HOME_STAGE = result_stage(LEVELS);

  typedef struct packed {
    logic                  lookup;
    logic                  result_write;
    logic                  result_read;
    logic [INDEX_BITS-1:0] index;
    logic                  hit;
    logic [RULE_ID_W-1:0]  rule_id;
    logic                  error;
    logic                  use_global;
    logic [RESULT_W-1:0]   default_result;
    logic [TAG_W-1:0]      tag;
  } expected_t;

  // SHADOW PIPELINE
  // The merge is recomputed here from the unit's inputs and carried to the
  // output with its own hold-enabled registers.
  expected_t expected_s9;
  expected_t expected_s10;
  expected_t expected_s11;
  expected_t expected_s12;
  expected_t expected_s13;
  expected_t expected_out;
  logic [RESULT_W-1:0] global_out;
  logic [RESULT_W-1:0] word_out;

  logic spill_first;

  always_comb begin
    spill_first = spl_res_candidate.valid && (!bkt_res_candidate.valid ||
        {spl_res_candidate.rule_priority, spl_res_candidate.rule_id} <
        {bkt_res_candidate.rule_priority, bkt_res_candidate.rule_id});

    expected_s9 = '0;
    expected_s9.lookup = bkt_res_slot.kind == SLOT_LOOKUP;
    expected_s9.result_write = bkt_res_slot.kind == SLOT_COMMAND &&
        bkt_res_slot.command.target == TABLE_RESULT && !bkt_res_slot.command.read;
    expected_s9.result_read = bkt_res_slot.kind == SLOT_COMMAND &&
        bkt_res_slot.command.target == TABLE_RESULT && bkt_res_slot.command.read;
    expected_s9.index = bkt_res_slot.command.index[INDEX_BITS-1:0];
    if (expected_s9.lookup) begin
      expected_s9.hit = spill_first || bkt_res_candidate.valid;
      if (spill_first) expected_s9.rule_id = spl_res_candidate.rule_id;
      else if (bkt_res_candidate.valid) expected_s9.rule_id = bkt_res_candidate.rule_id;
      expected_s9.index = expected_s9.rule_id[INDEX_BITS-1:0];
      expected_s9.error = bkt_res_slot.list_error;
      expected_s9.use_global = bkt_res_walk.use_global;
      expected_s9.default_result = bkt_res_walk.default_result;
      expected_s9.tag = bkt_res_slot.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_s10 <= '0;
      expected_s11 <= '0;
      expected_s12 <= '0;
      expected_s13 <= '0;
      expected_out <= '0;
      global_out   <= '0;
      word_out     <= '0;
    end else if (!down_acl_hold) begin
      expected_s10 <= expected_s9;
      expected_s11 <= expected_s10;
      expected_s12 <= expected_s11;
      expected_s13 <= expected_s12;
      expected_out <= expected_s13;
      global_out   <= csr_res_global_default;
      word_out     <= memory_word;
    end
  end

  // MERGE INPUTS
  // A list out of range or disabled has no tree entry and no spill mask.
  a_global_without_candidates :
  assert property (@(posedge clk) disable iff (!rst_n)
    bkt_res_slot.kind == SLOT_LOOKUP && bkt_res_walk.use_global |->
      !bkt_res_candidate.valid && !spl_res_candidate.valid)
  else $error("candidate for a disabled or out-of-range list");

  a_error_uses_global :
  assert property (@(posedge clk) disable iff (!rst_n)
    bkt_res_slot.kind == SLOT_LOOKUP && bkt_res_slot.list_error |-> bkt_res_walk.use_global)
  else $error("out-of-range list without the global default");

  // RESULT MEMORY
  // Only the slot in the home stage touches the memory, and a write waits for
  // an unheld cycle so that it happens exactly once.
  a_write_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    memory_write |-> expected_s10.result_write && memory_address == expected_s10.index)
  else $error("result memory written outside S%0d", HOME_STAGE);

  a_write_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) memory_write |-> !down_acl_hold)
  else $error("result memory written under hold");

  a_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_s10.result_write && !down_acl_hold |-> memory_write)
  else $error("result write command did not write");

  a_read_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    memory_read |->
      (expected_s10.lookup && expected_s10.hit || expected_s10.result_read) &&
      memory_address == expected_s10.index)
  else $error("result memory read outside S%0d", HOME_STAGE);

  a_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    expected_s10.lookup && expected_s10.hit || expected_s10.result_read |-> memory_read)
  else $error("result memory not read for a hit or a read command");

  // COMPLETION
  a_completion_when :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_csr_completion.done ==
      (!down_acl_hold && (expected_s10.result_write || expected_s13.result_read)))
  else $error("result command completion in the wrong cycle");

  a_completion_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_csr_completion.data ===
      (res_csr_completion.done && expected_s13.result_read ? STAGE_W'(memory_word) : '0))
  else $error("result completion data wrong");

  // OUTPUT REGISTER
  a_output_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !res_down_valid |-> res_down_result == '0)
  else $error("result outputs not zero without a result");

  a_output_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_down_valid == expected_out.lookup &&
      (!res_down_valid ||
        res_down_result.hit == expected_out.hit &&
        res_down_result.rule_id == expected_out.rule_id &&
        res_down_result.error == expected_out.error &&
        res_down_result.tag == expected_out.tag))
  else $error("result does not follow its merge");

  a_output_default :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_down_valid && !res_down_result.hit |->
      res_down_result.result ==
        (expected_out.use_global ? global_out : expected_out.default_result))
  else $error("miss result is not the right default");

  a_output_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_down_valid && res_down_result.hit |-> res_down_result.result === word_out)
  else $error("hit result is not the result memory word");

  // RESET IN A WRITE CYCLE
  // The write enable is a register of its own, so nothing is decoded.
  jt_acl_write_checker #(
      .ADDRESS_W(INDEX_BITS),
      .DATA_W   (RESULT_W),
      .DECODED  (1'b0)
  ) u_write_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_select(memory_write),
      .address     (memory_address),
      .write_data  (csr_res_data[RESULT_W-1:0]),
      .decode      (1'b0)
  );

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_acl_res jt_acl_res_checker #(
    .RULE_IDS(RULE_IDS),
    .LEVELS  (LEVELS)
) u_res_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .down_acl_hold         (down_acl_hold),
    .bkt_res_slot          (bkt_res_slot),
    .bkt_res_walk          (bkt_res_walk),
    .bkt_res_candidate     (bkt_res_candidate),
    .spl_res_candidate     (spl_res_candidate),
    .csr_res_data          (csr_res_data),
    .csr_res_global_default(csr_res_global_default),
    .res_csr_completion    (res_csr_completion),
    .res_down_valid        (res_down_valid),
    .res_down_result       (res_down_result),
    .memory_read           (memory_read),
    .memory_write          (memory_write),
    .memory_address        (address_s10),
    .memory_word           (memory_word_s13)
);
