// Cover points of the test plan, bound into the top level for the coverage build only.

// Lint takes disable iff as a synchronous use of the asynchronous reset, and only a few fields of
// the op and loop-term structs are covered.
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
module jt_cover_points
  import jt_pkg::*;
#(
    parameter int TIME_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic up_tcm_valid,
    input logic down_tcm_hold,
    input logic tcm_down_valid,
    input logic tcm_down_drop,

    input logic       s_axi_bvalid,
    input logic [1:0] s_axi_bresp,
    input logic       s_axi_rvalid,
    input logic [1:0] s_axi_rresp,

    input logic               ing_swp_grant,
    input logic               ing_csr_host_grant,
    input logic               ing_csr_out_of_range,
    input logic               swp_ing_request,
    input logic               csr_ing_host_request,
    input logic [STAMP_W-1:0] csr_time,
    input logic               mem_init_busy,

    input op_t         acc_dec_op_r8,
    input loop_terms_t acc_dec_terms_r8,
    input logic        haz_dec_loop_r8,
    input logic        acc_csr_late,
    input count_op_t   dec_cnt_op_r9
);

  localparam logic [STAMP_W-1:0] TIME_LAST = STAMP_W'((64'd1 << TIME_W) - 1);
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic packet_r8;
  logic commit_r8;

  assign packet_r8 = acc_dec_op_r8.kind == OP_PACKET;
  assign commit_r8 = acc_dec_op_r8.kind == OP_COMMIT;

  // VERDICT PORT
  cover_verdict_held :
  cover property (@(posedge clk) disable iff (!rst_n) tcm_down_valid && down_tcm_hold);
  cover_verdict_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) tcm_down_valid && tcm_down_drop);
  cover_hold_released :
  cover property (@(posedge clk) disable iff (!rst_n) down_tcm_hold [* 8] ##1 !down_tcm_hold);

  // SAME-METER LOOP AND COMMITS
  cover_loop_packet :
  cover property (@(posedge clk) disable iff (!rst_n) haz_dec_loop_r8 && packet_r8);
  cover_loop_packet_held :
  cover property (@(posedge clk) disable iff (!rst_n) haz_dec_loop_r8 && packet_r8 &&
                  down_tcm_hold);
  cover_loop_commit :
  cover property (@(posedge clk) disable iff (!rst_n) haz_dec_loop_r8 && commit_r8);
  cover_commit_init :
  cover property (@(posedge clk) disable iff (!rst_n) commit_r8 && acc_dec_op_r8.flag);

  // ACCRUAL AND DECISION
  cover_frame_over_both_caps :
  cover property (@(posedge clk) disable iff (!rst_n) packet_r8 &&
                  !acc_dec_terms_r8.committed_cap_fits && !acc_dec_terms_r8.excess_cap_fits);
  cover_coupled_packet :
  cover property (@(posedge clk) disable iff (!rst_n) packet_r8 && acc_dec_terms_r8.couple);
  cover_late :
  cover property (@(posedge clk) disable iff (!rst_n) acc_csr_late);
  cover_time_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) csr_time == TIME_LAST ##1 csr_time == '0);

  // COUNTERS
  // A count op right behind a packet of its meter meets that packet's update in the counter
  // read-modify-write.
  cover_clear_after_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
                  dec_cnt_op_r9.kind == OP_PACKET ##1
                  dec_cnt_op_r9.kind == OP_COUNT && dec_cnt_op_r9.clear &&
                  dec_cnt_op_r9.meter == $past(
      dec_cnt_op_r9.meter
  ));
  cover_packet_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
                  dec_cnt_op_r9.kind == OP_COUNT && dec_cnt_op_r9.clear ##1
                  dec_cnt_op_r9.kind == OP_PACKET &&
                  dec_cnt_op_r9.meter == $past(
      dec_cnt_op_r9.meter
  ));

  // SLOTS
  cover_sweep_granted_over_host :
  cover property (@(posedge clk) disable iff (!rst_n) ing_swp_grant && csr_ing_host_request);
  cover_host_granted_over_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) ing_csr_host_grant && swp_ing_request);
  cover_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n) ing_csr_out_of_range);
  cover_init_under_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) mem_init_busy && up_tcm_valid);

  // HOST PORT
  cover_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && s_axi_bresp == RESP_SLVERR);
  cover_read_refused :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && s_axi_rresp == RESP_SLVERR);
  cover_write_read_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(s_axi_bvalid) && $rose(s_axi_rvalid));

  // RESET
  cover_reset_under_traffic :
  cover property (@(posedge clk) rst_n && up_tcm_valid ##1 !rst_n);
  cover_reset_with_verdict :
  cover property (@(posedge clk) rst_n && tcm_down_valid ##1 !rst_n);

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on SYNCASYNCNET

bind jt_top jt_cover_points #(
    .TIME_W(TIME_W)
) u_cover_points (
    .clk                 (clk),
    .rst_n               (rst_n),
    .up_tcm_valid        (up_tcm_valid),
    .down_tcm_hold       (down_tcm_hold),
    .tcm_down_valid      (tcm_down_valid),
    .tcm_down_drop       (tcm_down_drop),
    .s_axi_bvalid        (s_axi_bvalid),
    .s_axi_bresp         (s_axi_bresp),
    .s_axi_rvalid        (s_axi_rvalid),
    .s_axi_rresp         (s_axi_rresp),
    .ing_swp_grant       (ing_swp_grant),
    .ing_csr_host_grant  (ing_csr_host_grant),
    .ing_csr_out_of_range(ing_csr_out_of_range),
    .swp_ing_request     (swp_ing_request),
    .csr_ing_host_request(csr_ing_host_request),
    .csr_time            (csr_time),
    .mem_init_busy       (mem_init_busy),
    .acc_dec_op_r8       (acc_dec_op_r8),
    .acc_dec_terms_r8    (acc_dec_terms_r8),
    .haz_dec_loop_r8     (haz_dec_loop_r8),
    .acc_csr_late        (acc_csr_late),
    .dec_cnt_op_r9       (dec_cnt_op_r9)
);
