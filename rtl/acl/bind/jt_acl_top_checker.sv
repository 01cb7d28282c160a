// Assertions across the ACL units: keys to results, command slots and known control.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_top_checker
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS = 256,
    parameter int LEVELS    = 4
) (
    input logic clk,
    input logic rst_n,

    // KEY AND HOLD
    input logic              up_acl_valid,
    input logic [LIST_W-1:0] up_acl_list,
    input logic [ TAG_W-1:0] up_acl_tag,
    input logic              down_acl_hold,

    // RESULT
    input logic                 acl_down_valid,
    input logic                 acl_down_hit,
    input logic [RULE_ID_W-1:0] acl_down_rule_id,
    input logic [ RESULT_W-1:0] acl_down_result,
    input logic                 acl_down_error,
    input logic [    TAG_W-1:0] acl_down_tag,

    // HOST PORT VALIDS AND READIES
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,

    // COMMAND PATH
    input slot_t                                 ing_slot_s0,
    input logic                                  ing_csr_grant,
    input logic                                  csr_ing_pending,
    input command_t                              csr_ing_command,
    input logic                                  command_accept,
    input completion_t [TABLE_RESULT:TABLE_ROOT] units_csr_completion
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int LATENCY = lookup_latency(LEVELS);
  localparam int TABLES = int'(TABLE_RESULT) + 1;
  localparam int STAGE_COUNT_W = $clog2(LATENCY + 1);

  typedef struct packed {
    logic             valid;
    logic             error;
    logic [TAG_W-1:0] tag;
  } expected_t;

  logic unheld;
  logic key_taken;
  logic idle_slot;

  assign unheld = !down_acl_hold;
  assign key_taken = up_acl_valid && unheld;
  assign idle_slot = !up_acl_valid && unheld;

  // KEYS TO RESULTS
  // Entry n holds the key taken n unheld cycles ago, so the last entry is the
  // result due at the ports in this cycle.
  expected_t expected[1:LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LATENCY; stage++) begin
        expected[stage] <= '0;
      end
    end else if (unheld) begin
      expected[1].valid <= key_taken;
      expected[1].error <= key_taken && 32'(up_acl_list) >= 32'(NUM_LISTS);
      expected[1].tag   <= key_taken ? up_acl_tag : '0;
      for (int stage = 2; stage <= LATENCY; stage++) begin
        expected[stage] <= expected[stage-1];
      end
    end
  end

  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acl_down_valid == expected[LATENCY].valid)
  else
    $error(
        "result valid %0b, expected %0b at %0d unheld cycles",
        acl_down_valid,
        expected[LATENCY].valid,
        LATENCY
    );

  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    acl_down_valid |->
      acl_down_tag == expected[LATENCY].tag && acl_down_error == expected[LATENCY].error)
  else
    $error(
        "result tag %h error %0b, expected tag %h error %0b",
        acl_down_tag,
        acl_down_error,
        expected[LATENCY].tag,
        expected[LATENCY].error
    );

  a_result_zero_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !acl_down_valid |->
      !acl_down_hit && acl_down_rule_id == '0 && acl_down_result == '0 && !acl_down_error &&
      acl_down_tag == '0)
  else $error("result outputs not zero without a result");

  a_rule_id_without_hit :
  assert property (@(posedge clk) disable iff (!rst_n) !acl_down_hit |-> acl_down_rule_id == '0)
  else $error("rule ID without a hit");

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      down_acl_hold
  ) |-> $stable(
      acl_down_valid
  ) && $stable(
      acl_down_hit
  ) && $stable(
      acl_down_rule_id
  ) && $stable(
      acl_down_result
  ) && $stable(
      acl_down_error
  ) && $stable(
      acl_down_tag
  ))
  else $error("result ports changed under hold");

  // COMMAND SLOT
  // A pending command takes the first idle slot, and that slot takes no key.
  a_grant_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_csr_grant |-> idle_slot && csr_ing_pending)
  else $error("command granted outside an idle slot");

  a_grant_first_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_pending && idle_slot |-> ing_csr_grant)
  else $error("pending command passed over an idle slot");

  a_slot_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    key_taken |=> ing_slot_s0.kind == SLOT_LOOKUP && ing_slot_s0.tag == $past(
      up_acl_tag
  ))
  else $error("taken key did not enter S0");

  a_slot_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_csr_grant |=> ing_slot_s0.kind == SLOT_COMMAND && ing_slot_s0.command == $past(
      csr_ing_command
  ))
  else $error("granted command did not enter S0");

  a_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle_slot && !ing_csr_grant |=> ing_slot_s0.kind == SLOT_IDLE)
  else $error("S0 not idle after an idle slot");

  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      down_acl_hold
  ) |-> $stable(
      ing_slot_s0
  ))
  else $error("S0 changed under hold");

  // ONE COMMAND IN FLIGHT
  // A command is followed from acceptance to completion. Its completion must
  // come from its own table in the unheld cycle of that table's home stage
  // (the data capture stage for a read).
  logic                     in_flight;
  logic                     granted;
  logic [STAGE_COUNT_W-1:0] stage;
  logic [       TABLES-1:0] done_bits;
  logic                     completion;
  int                       home;

  always_comb begin
    for (int code = 0; code < TABLES; code++) begin
      done_bits[code] = units_csr_completion[code].done;
    end
    completion = done_bits != '0;
  end

  always_comb begin
    unique case (csr_ing_command.target)
      TABLE_ROOT, TABLE_LEVEL1, TABLE_LEVEL2, TABLE_LEVEL3, TABLE_LEVEL4:
      home = level_stage(int'(csr_ing_command.target)) + (csr_ing_command.read ? RAM_DELAY : 0);
      TABLE_BUCKET: home = bucket_stage(LEVELS) + (csr_ing_command.read ? RAM_DELAY : 0);
      TABLE_SPILL: home = SPILL_STAGE;
      TABLE_RESULT: home = result_stage(LEVELS) + (csr_ing_command.read ? RAM_DELAY : 0);
      default: home = -1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
      granted <= 1'b0;
      stage <= '0;
    end else begin
      if (command_accept) in_flight <= 1'b1;
      else if (completion) in_flight <= 1'b0;

      if (ing_csr_grant) granted <= 1'b1;
      else if (completion) granted <= 1'b0;

      if (ing_csr_grant) stage <= '0;
      else if (granted && unheld && stage != '1) stage <= stage + 1'b1;
    end
  end

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) command_accept |-> !in_flight)
  else $error("second command accepted while one is in flight");

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      done_bits
  ) && (!completion || granted && in_flight))
  else $error("completion %b without a granted command", done_bits);

  a_completion_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    completion |->
      done_bits == (TABLES'(1) << csr_ing_command.target) && unheld && int'(stage) == home)
  else $error("completion of table %0d in S%0d, home S%0d", csr_ing_command.target, stage, home);

  a_completion_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    granted && unheld && int'(stage) == home |-> completion)
  else $error("command of table %0d not completed at S%0d", csr_ing_command.target, home);

  // KNOWN CONTROL
  // These can only fail in a four-state run.
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {acl_down_valid, ing_slot_s0.kind, ing_csr_grant, csr_ing_pending, done_bits}
  ) && !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}
  ))
  else $error("unknown control after reset");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) acl_down_valid |-> !$isunknown(
      {acl_down_hit, acl_down_rule_id, acl_down_error, acl_down_tag}
  ))
  else $error("unknown result fields");

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_acl_top jt_acl_top_checker #(
    .NUM_LISTS(NUM_LISTS),
    .LEVELS   (LEVELS)
) u_top_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .up_acl_valid        (up_acl_valid),
    .up_acl_list         (up_acl_list),
    .up_acl_tag          (up_acl_tag),
    .down_acl_hold       (down_acl_hold),
    .acl_down_valid      (acl_down_valid),
    .acl_down_hit        (acl_down_hit),
    .acl_down_rule_id    (acl_down_rule_id),
    .acl_down_result     (acl_down_result),
    .acl_down_error      (acl_down_error),
    .acl_down_tag        (acl_down_tag),
    .s_axi_awready       (s_axi_awready),
    .s_axi_wready        (s_axi_wready),
    .s_axi_bvalid        (s_axi_bvalid),
    .s_axi_arready       (s_axi_arready),
    .s_axi_rvalid        (s_axi_rvalid),
    .ing_slot_s0         (ing_slot_s0),
    .ing_csr_grant       (ing_csr_grant),
    .csr_ing_pending     (csr_ing_pending),
    .csr_ing_command     (csr_ing_command),
    .command_accept      (u_csr.command_accept),
    .units_csr_completion(units_csr_completion)
);
