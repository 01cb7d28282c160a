// Assertions for the sweeper's owed count, pointer and request.
module jt_swp_checker
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768,
    parameter int OWED_W     = $clog2(NUM_METERS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        mem_swp_init_busy,
    input logic        ing_swp_grant,
    input logic        expired,
    input logic [31:0] timer_r,

    input logic [ OWED_W-1:0] owed_r,
    input logic               swp_ing_request,
    input logic [INDEX_W-1:0] swp_ing_meter
);

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  localparam logic [INDEX_W-1:0] LAST_METER = INDEX_W'(NUM_METERS - 1);

  // BOUNDS
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(owed_r) <= NUM_METERS);

  a_pointer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(swp_ing_meter) < NUM_METERS);

  // REQUEST
  a_request_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) owed_r != '0 |-> swp_ing_request);

  a_no_request_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n) owed_r == '0 |-> !swp_ing_request);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ing_swp_grant |-> swp_ing_request);

  // POINTER
  a_grant_steps_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_swp_grant && !mem_swp_init_busy
      |=> swp_ing_meter == (($past(
      swp_ing_meter
  ) == LAST_METER) ? '0 : $past(
      swp_ing_meter
  ) + 1'b1));

  a_pointer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ing_swp_grant && !mem_swp_init_busy |=> $stable(
      swp_ing_meter
  ));

  // OWED COUNT
  a_owed_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_swp_grant && !expired && !mem_swp_init_busy |=> owed_r == $past(
      owed_r
  ) - 1'b1);

  a_owed_added :
  assert property (@(posedge clk) disable iff (!rst_n)
      expired && !ing_swp_grant && !mem_swp_init_busy && 32'(owed_r) < NUM_METERS
      |=> owed_r == $past(
      owed_r
  ) + 1'b1);

  // INIT
  a_init_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_swp_init_busy |=> owed_r == '0 && timer_r == '0 && swp_ing_meter == '0 && !swp_ing_request);

  // verilator lint_on SYNCASYNCNET

endmodule

bind jt_swp jt_swp_checker #(.NUM_METERS(NUM_METERS)) u_swp_checker (.*);
