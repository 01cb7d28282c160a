// Assertions for the loop results, the debit rules and the verdict ports.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_dec_checker
  import jt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    input op_t                         acc_dec_op_r8,
    input loop_terms_t                 acc_dec_terms_r8,
    input meter_state_t                haz_dec_base_r8,
    input logic                        haz_dec_loop_r8,
    input logic signed  [BUCKET_W+3:0] committed_new,
    input logic signed  [BUCKET_W+3:0] excess_new,
    input result_t                     dec_haz_result_r9,
    input result_t                     dec_mem_write_r9,
    input profile_t                    dec_csr_profile_r9,
    input count_op_t                   dec_cnt_op_r9,
    input logic                        dec_down_valid,
    input logic         [ COLOR_W-1:0] dec_down_color,
    input logic                        dec_down_drop,
    input logic         [   TAG_W-1:0] dec_down_tag
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int WIDE_W = 128;
  localparam int VERDICT_DELAY = LATENCY - 10;

  logic     [       WIDE_W-1:0] base_committed;
  logic     [       WIDE_W-1:0] base_excess;
  logic     [       WIDE_W-1:0] committed_sum;
  logic     [       WIDE_W-1:0] committed_cap;
  logic     [       WIDE_W-1:0] excess_cap;
  logic     [       WIDE_W-1:0] overflow;
  logic     [       WIDE_W-1:0] excess_sum;
  logic     [       WIDE_W-1:0] committed_accrued;
  logic     [       WIDE_W-1:0] excess_accrued;
  op_kind_e [VERDICT_DELAY-1:0] kind_r;  // entry 0 is R10

  // INDEPENDENT ACCRUAL
  assign base_committed = WIDE_W'(haz_dec_loop_r8 ? dec_haz_result_r9.state.committed :
                                                    haz_dec_base_r8.committed);
  assign base_excess = WIDE_W'(haz_dec_loop_r8 ? dec_haz_result_r9.state.excess :
                                                 haz_dec_base_r8.excess);
  assign committed_cap = WIDE_W'(acc_dec_terms_r8.committed_cap);
  assign excess_cap = WIDE_W'(acc_dec_terms_r8.excess_cap);
  assign committed_sum = base_committed + WIDE_W'(acc_dec_terms_r8.committed_credit);
  assign committed_accrued = (committed_sum > committed_cap) ? committed_cap : committed_sum;
  assign overflow = (committed_sum > committed_cap) ? committed_sum - committed_cap : '0;
  assign excess_sum = base_excess + WIDE_W'(acc_dec_terms_r8.excess_credit) +
      (acc_dec_terms_r8.couple ? overflow : '0);
  assign excess_accrued = (excess_sum > excess_cap) ? excess_cap : excess_sum;

  // VERDICT KIND SHADOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_r <= {VERDICT_DELAY{OP_BUBBLE}};
    end else if (!hold) begin
      kind_r <= {kind_r[VERDICT_DELAY-2:0], dec_haz_result_r9.op.kind};
    end
  end

  // BUCKET RANGE
  a_new_buckets_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) is_state_op(
      acc_dec_op_r8.kind
  ) |-> committed_new[BUCKET_W+3:BUCKET_W] == '0 && excess_new[BUCKET_W+3:BUCKET_W] == '0);

  a_result_within_caps :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_haz_result_r9.valid |->
      dec_haz_result_r9.state.committed <= {dec_csr_profile_r9.cbs, FRAC_W'(0)} &&
      dec_haz_result_r9.state.excess <= {dec_csr_profile_r9.ebs, FRAC_W'(0)});

  a_result_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dec_haz_result_r9.valid == is_state_op(
      dec_haz_result_r9.op.kind
  ));

  a_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_mem_write_r9.valid == dec_haz_result_r9.valid &&
      dec_mem_write_r9.op == dec_haz_result_r9.op &&
      (!dec_haz_result_r9.valid || dec_mem_write_r9.state == dec_haz_result_r9.state));

  // RED KEEPS THE ACCRUAL
  a_red_no_debit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold && acc_dec_op_r8.kind == OP_PACKET |=>
      dec_cnt_op_r9.color != COLOR_RED ||
      (WIDE_W'(dec_haz_result_r9.state.committed) == $past(
      committed_accrued
  ) && WIDE_W'(dec_haz_result_r9.state.excess) == $past(
      excess_accrued
  )));

  // VERDICT PORTS
  a_verdict_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_down_valid == (kind_r[VERDICT_DELAY-1] inside {OP_PACKET, OP_PASS}));

  a_idle_verdict_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dec_down_valid |-> dec_down_color == '0 && !dec_down_drop && dec_down_tag == '0);

  a_verdict_color_legal :
  assert property (@(posedge clk) disable iff (!rst_n) dec_down_color != 2'd3);

  a_verdict_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> $stable(
      {dec_down_valid, dec_down_color, dec_down_drop, dec_down_tag}
  ));

  a_result_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> $stable(dec_haz_result_r9));

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_dec jt_dec_checker u_dec_checker (.*);
