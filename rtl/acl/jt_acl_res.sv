// ACL result unit: candidate merge, result memory and the output register.
module jt_acl_res
  import jt_acl_pkg::*;
#(
    parameter int RULE_IDS = 8192,
    /* verilator lint_off UNUSEDPARAM */
    parameter int LEVELS = 4  // stage numbers of the bound checker
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    // MERGE STAGE INPUTS
    // Only the kind, tag, error and command of the slot, the defaults of the
    // walk and the low word of the command entry are taken.
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_t                    bkt_res_slot,
    input walk_t                    bkt_res_walk,
    input logic       [STAGE_W-1:0] csr_res_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input candidate_t               bkt_res_candidate,
    input candidate_t               spl_res_candidate,

    // HOST
    input  logic        [RESULT_W-1:0] csr_res_global_default,
    output completion_t                res_csr_completion,

    // RESULT
    output logic    res_down_valid,
    output result_t res_down_result
);

  localparam int RESULT_INDEX_W = index_bits(RULE_IDS);

  typedef struct packed {
    logic                 lookup;
    logic                 readback;        // result read command
    logic                 list_error;
    logic [TAG_W-1:0]     tag;
    logic                 use_global;
    logic [RESULT_W-1:0]  default_result;
    logic                 hit;
    logic [RULE_ID_W-1:0] rule_id;
  } track_t;

  // The stage suffixes of this unit count from S(4 LEVELS), so _s10 is the
  // result memory's home stage whatever the build.
  logic                         spill_wins_s9;
  logic                         hit_s9;
  logic    [     RULE_ID_W-1:0] rule_id_s9;
  logic                         lookup_s9;
  logic                         result_command_s9;
  track_t                       track_s9;

  track_t                       track_s10;
  track_t                       track_s11;
  track_t                       track_s12;
  track_t                       track_s13;
  logic                         write_s10;
  logic    [RESULT_INDEX_W-1:0] address_s10;

  logic                         memory_read;
  logic                         memory_write;
  logic    [      RESULT_W-1:0] memory_word_s13;

  result_t                      result_s13;

  // MERGE
  // A tie goes to the tree. Both copies then carry the same rule ID, so the
  // result does not depend on the choice.
  assign spill_wins_s9 = better(spl_res_candidate, bkt_res_candidate);
  assign hit_s9 = spill_wins_s9 ? spl_res_candidate.valid : bkt_res_candidate.valid;
  assign rule_id_s9 = spill_wins_s9 ? spl_res_candidate.rule_id : bkt_res_candidate.rule_id;

  assign lookup_s9 = bkt_res_slot.kind == SLOT_LOOKUP;
  assign result_command_s9 = bkt_res_slot.kind == SLOT_COMMAND &&
      bkt_res_slot.command.target == TABLE_RESULT;

  always_comb begin
    track_s9 = '0;
    track_s9.lookup = lookup_s9;
    track_s9.readback = result_command_s9 && bkt_res_slot.command.read;
    if (lookup_s9) begin
      track_s9.list_error = bkt_res_slot.list_error;
      track_s9.tag = bkt_res_slot.tag;
      track_s9.use_global = bkt_res_walk.use_global;
      track_s9.default_result = bkt_res_walk.default_result;
      track_s9.hit = hit_s9;
      track_s9.rule_id = hit_s9 ? rule_id_s9 : '0;
    end
  end

  // RESULT STAGE REGISTERS
  // The address has no reset, so that a reset in a write cycle lowers the
  // write enable alone and leaves the address in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_s10 <= '0;
      write_s10 <= 1'b0;
    end else if (!down_acl_hold) begin
      track_s10 <= track_s9;
      write_s10 <= result_command_s9 && !bkt_res_slot.command.read;
    end
  end

  always_ff @(posedge clk) begin
    if (!down_acl_hold) begin
      address_s10 <= lookup_s9 ? RESULT_INDEX_W'(rule_id_s9) :
          RESULT_INDEX_W'(bkt_res_slot.command.index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_s11 <= '0;
      track_s12 <= '0;
      track_s13 <= '0;
    end else if (!down_acl_hold) begin
      track_s11 <= track_s10;
      track_s12 <= track_s11;
      track_s13 <= track_s12;
    end
  end

  // RESULT MEMORY
  // The wrapper takes a write whatever the hold, so the write is held back to
  // the unheld cycle that moves the command on.
  assign memory_read  = track_s10.lookup && track_s10.hit || track_s10.readback;
  assign memory_write = write_s10 && !down_acl_hold;

  jt_ram_1rw #(
      .DEPTH(RULE_IDS),
      .WIDTH(RESULT_W)
  ) u_result_memory (
      .clk         (clk),
      .rst_n       (rst_n),
      .hold        (down_acl_hold),
      .read_enable (memory_read),
      .write_enable(memory_write),
      .address     (address_s10),
      .write_data  (csr_res_data[RESULT_W-1:0]),
      .read_data   (memory_word_s13)
  );

  // COMPLETION
  always_comb begin
    res_csr_completion = '0;
    if (!down_acl_hold) begin
      res_csr_completion.done = write_s10 || track_s13.readback;
      if (track_s13.readback) res_csr_completion.data = STAGE_W'(memory_word_s13);
    end
  end

  // OUTPUT REGISTER
  // The global default is taken in the cycle whose edge loads the register.
  always_comb begin
    result_s13 = '0;
    if (track_s13.lookup) begin
      result_s13.hit = track_s13.hit;
      result_s13.rule_id = track_s13.rule_id;
      result_s13.error = track_s13.list_error;
      result_s13.tag = track_s13.tag;
      if (track_s13.hit) result_s13.result = memory_word_s13;
      else if (track_s13.use_global) result_s13.result = csr_res_global_default;
      else result_s13.result = track_s13.default_result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_down_valid  <= 1'b0;
      res_down_result <= '0;
    end else if (!down_acl_hold) begin
      res_down_valid  <= track_s13.lookup;
      res_down_result <= result_s13;
    end
  end

endmodule
