// Assertions for the elapsed time, the credits and the late-refresh pulse.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acc_checker
  import jt_pkg::*;
#(
    parameter int TIME_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    input op_t                     haz_acc_op_r3,
    input logic     [ STAMP_W-1:0] haz_acc_source_r3,
    input op_t                     op_r4,
    input logic     [ STAMP_W-1:0] elapsed_r4,
    input op_t                     op_r7,
    input profile_t                profile_r7,
    input logic     [CREDIT_W-1:0] committed_credit_r7,
    input logic     [CREDIT_W-1:0] excess_credit_r7,
    input logic                    acc_csr_late
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int WIDE_W = 128;
  localparam logic [WIDE_W-1:0] CREDIT_MAX = (WIDE_W'(1) << CREDIT_W) - 1;

  logic [STAMP_W-1:0] elapsed_r5;
  logic [STAMP_W-1:0] elapsed_r6;
  logic [STAMP_W-1:0] elapsed_r7;

  function automatic logic [WIDE_W-1:0] exact_credit(logic [STAMP_W-1:0] elapsed, rate_t rate);
    logic [WIDE_W-1:0] product;
    product = (WIDE_W'(elapsed) * WIDE_W'(rate.mant)) << rate.expo;
    return (product > CREDIT_MAX) ? CREDIT_MAX : product;
  endfunction

  // ELAPSED SHADOW
  always_ff @(posedge clk) begin
    if (!hold) begin
      elapsed_r5 <= elapsed_r4;
      elapsed_r6 <= elapsed_r5;
      elapsed_r7 <= elapsed_r6;
    end
  end

  // ELAPSED TIME
  // Only state ops read a source time, so the others may carry unknown values.
  a_elapsed_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold && is_state_op(haz_acc_op_r3.kind) |=> elapsed_r4 == STAMP_W'((WIDE_W'($past(
      haz_acc_op_r3.stamp
  )) + (WIDE_W'(1) << TIME_W) - WIDE_W'($past(
      haz_acc_source_r3
  ))) % (WIDE_W'(1) << TIME_W)));

  a_elapsed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_state_op(op_r4.kind) |-> WIDE_W'(elapsed_r4) < (WIDE_W'(1) << TIME_W));

  // LATE PULSE
  a_late_state_op :
  assert property (@(posedge clk) disable iff (!rst_n) acc_csr_late == (!hold && is_state_op(
      op_r4.kind
  ) && elapsed_r4[TIME_W-1]));

  // CREDITS
  a_committed_credit :
  assert property (@(posedge clk) disable iff (!rst_n) is_state_op(
      op_r7.kind
  ) |-> WIDE_W'(committed_credit_r7) == exact_credit(
      elapsed_r7, profile_r7.cir
  ));

  a_excess_credit :
  assert property (@(posedge clk) disable iff (!rst_n) is_state_op(
      op_r7.kind
  ) |-> WIDE_W'(excess_credit_r7) == ((profile_r7.mode == MODE_SRTCM) ? '0 : exact_credit(
      elapsed_r7, profile_r7.eir
  )));

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_acc jt_acc_checker #(.TIME_W(TIME_W)) u_acc_checker (.*);
