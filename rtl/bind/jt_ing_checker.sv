// Assertions for the intake register, the slot arbiter and the drain flag.
module jt_ing_checker
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    input logic                   up_ing_valid,
    input logic     [INDEX_W-1:0] up_ing_index,
    input logic                   csr_ing_enable,
    input logic     [  INDEX_W:0] csr_ing_limit,
    input logic                   csr_ing_grant_stop,
    input logic                   swp_ing_request,
    input logic     [INDEX_W-1:0] swp_ing_meter,
    input logic                   csr_ing_host_request,
    input host_op_e               csr_ing_host_op,
    input logic     [INDEX_W-1:0] csr_ing_host_meter,

    input op_t                     ing_op_r0,
    input logic                    ing_swp_grant,
    input logic                    ing_csr_host_grant,
    input logic                    ing_csr_out_of_range,
    input logic                    ing_csr_drained,
    input logic [      COST_W-1:0] ing_acc_cost_r4,
    input logic [ADJ_LENGTH_W-1:0] ing_acc_length_r4
);

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  logic eligible;
  logic swp_denied_r;
  logic host_denied_r;

  assign eligible = !hold && !up_ing_valid && !csr_ing_grant_stop;

  // DENIED REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_denied_r  <= 1'b0;
      host_denied_r <= 1'b0;
    end else begin
      if (ing_swp_grant || !swp_ing_request) begin
        swp_denied_r <= 1'b0;
      end else if (eligible) begin
        swp_denied_r <= 1'b1;
      end
      if (ing_csr_host_grant || !csr_ing_host_request) begin
        host_denied_r <= 1'b0;
      end else if (eligible) begin
        host_denied_r <= 1'b1;
      end
    end
  end

  // GRANTS
  a_swp_grant_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ing_swp_grant |-> eligible);

  a_host_grant_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ing_csr_host_grant |-> eligible);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_swp_grant && ing_csr_host_grant));

  a_swp_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ing_swp_grant |-> swp_ing_request);

  a_host_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ing_csr_host_grant |-> csr_ing_host_request);

  a_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      eligible && (swp_ing_request || csr_ing_host_request)
      |-> ing_swp_grant || ing_csr_host_grant);

  a_swp_waits_two_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      eligible && swp_ing_request && swp_denied_r |-> ing_swp_grant);

  a_host_waits_two_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      eligible && csr_ing_host_request && host_denied_r |-> ing_csr_host_grant);

  a_host_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ing_host_request |-> csr_ing_host_op inside {HOST_SNAPSHOT, HOST_COMMIT, HOST_COUNT});

  // R0 CONTENTS
  a_r0_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_op_r0.kind inside {OP_BUBBLE, OP_PACKET, OP_PASS, OP_SWEEP, OP_SNAPSHOT, OP_COMMIT,
                             OP_COUNT});

  a_packet_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold && !csr_ing_enable |=> ing_op_r0.kind != OP_PACKET);

  a_packet_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold && up_ing_valid && ({1'b0, up_ing_index} >= csr_ing_limit)
      |=> ing_op_r0.kind == OP_PASS);

  a_descriptor_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold && up_ing_valid
      |=> ing_op_r0.kind inside {OP_PACKET, OP_PASS} && ing_op_r0.meter == $past(
      up_ing_index
  ));

  a_sweep_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_swp_grant |=> ing_op_r0.kind == OP_SWEEP && ing_op_r0.meter == $past(
      swp_ing_meter
  ));

  a_host_op_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_csr_host_grant
      |=> ing_op_r0.kind inside {OP_SNAPSHOT, OP_COMMIT, OP_COUNT}
          && ing_op_r0.meter == $past(
      csr_ing_host_meter
  ));

  a_bubble_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold && !up_ing_valid && !ing_swp_grant && !ing_csr_host_grant
      |=> ing_op_r0.kind == OP_BUBBLE);

  a_r0_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> $stable(ing_op_r0));

  a_meter_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) is_state_op(
      ing_op_r0.kind
  ) || is_count_op(
      ing_op_r0.kind
  ) |-> 32'(ing_op_r0.meter) < NUM_METERS);

  // ERROR PULSE
  a_out_of_range_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_csr_out_of_range |-> !hold && up_ing_valid && csr_ing_enable);

  a_out_of_range_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_csr_out_of_range |=> ing_op_r0.kind == OP_PASS && ing_op_r0.flag);

  // DRAIN FLAG
  a_drained_low :
  assert property (@(posedge clk) disable iff (!rst_n) is_state_op(
      ing_op_r0.kind
  ) || is_count_op(
      ing_op_r0.kind
  ) |-> !ing_csr_drained);

  // STAGE 4
  a_cost_whole_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) ing_acc_cost_r4[FRAC_W-1:0] == '0);

  a_cost_matches_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_acc_cost_r4 == '0 || ing_acc_cost_r4[COST_W-1:FRAC_W] == ADJ_LENGTH_W'(1)
      || ing_acc_cost_r4[COST_W-1:FRAC_W] == ing_acc_length_r4);

  a_stage4_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> $stable(
      ing_acc_cost_r4
  ) && $stable(
      ing_acc_length_r4
  ));

  // verilator lint_on SYNCASYNCNET

endmodule

bind jt_ing jt_ing_checker #(.NUM_METERS(NUM_METERS)) u_ing_checker (.*);
