// Same-meter loop, decision and debit in R9, and the verdict delay R10 to R13.
module jt_dec
  import jt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    // R8
    input op_t                             acc_dec_op_r8,
    input profile_t                        acc_dec_profile_r8,
    input loop_terms_t                     acc_dec_terms_r8,
    input logic         [ADJ_LENGTH_W-1:0] acc_dec_length_r8,
    // The base stamp is not needed, because the new update time is the op's own stamp.
    /* verilator lint_off UNUSEDSIGNAL */
    input meter_state_t                    haz_dec_base_r8,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            haz_dec_loop_r8,

    // R9
    output result_t   dec_haz_result_r9,
    output result_t   dec_mem_write_r9,
    output result_t   dec_csr_result_r9,
    output profile_t  dec_csr_profile_r9,
    output count_op_t dec_cnt_op_r9,

    // R13
    output logic               dec_down_valid,
    output logic [COLOR_W-1:0] dec_down_color,
    output logic               dec_down_drop,
    output logic [  TAG_W-1:0] dec_down_tag
);

  localparam int TERM_W = BUCKET_W + 4;
  localparam int VERDICT_DELAY = LATENCY - 10;  // R10 to R13

  typedef struct packed {
    logic             valid;
    color_e           color;
    logic             drop;
    logic [TAG_W-1:0] tag;
  } verdict_t;

  logic                             load;

  // STAGE 9
  loop_terms_t                      terms;
  logic signed  [       TERM_W-1:0] committed;  // base buckets
  logic signed  [       TERM_W-1:0] excess;
  logic signed  [       TERM_W-1:0] committed_margin_sum;
  logic signed  [       TERM_W-1:0] committed_credit_sum;
  logic signed  [       TERM_W-1:0] committed_test_sum;
  logic signed  [       TERM_W-1:0] excess_margin_sum;
  logic signed  [       TERM_W-1:0] coupled_margin_sum;
  logic signed  [       TERM_W-1:0] excess_credit_sum;
  logic signed  [       TERM_W-1:0] coupled_credit_sum;
  logic signed  [       TERM_W-1:0] excess_test_sum;
  logic signed  [       TERM_W-1:0] coupled_test_sum;
  logic                             committed_over;
  logic                             coupled;
  logic                             excess_over;
  logic signed  [       TERM_W-1:0] excess_raw;
  logic signed  [       TERM_W-1:0] excess_test;
  logic signed  [       TERM_W-1:0] committed_accrued;
  logic signed  [       TERM_W-1:0] excess_accrued;
  logic signed  [       TERM_W-1:0] committed_debited;
  logic signed  [       TERM_W-1:0] excess_debited;
  logic signed  [       TERM_W-1:0] committed_clamped;
  logic signed  [       TERM_W-1:0] excess_clamped;
  logic                             committed_fits;
  logic                             excess_fits;
  logic                             peak_mode;
  logic                             green_allowed;
  logic                             yellow_allowed;
  logic                             green;
  logic                             yellow;
  color_e                           meter_color;
  // The bits above the bucket width are read only by the checker, which asserts they are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed  [       TERM_W-1:0] committed_new;
  logic signed  [       TERM_W-1:0] excess_new;
  /* verilator lint_on UNUSEDSIGNAL */
  meter_state_t                     state_new;

  // R9
  logic                             result_valid_r9;
  op_t                              result_op_r9;
  meter_state_t                     result_state_r9;
  logic                             write_valid_r9;
  op_t                              write_op_r9;
  meter_state_t                     write_state_r9;
  profile_t                         profile_r9;
  color_e                           color_r9;
  logic         [ ADJ_LENGTH_W-1:0] length_r9;

  // R10 TO R13
  action_e                          action_r9;
  verdict_t                         verdict_r9;
  verdict_t     [VERDICT_DELAY-1:0] verdict_r;  // entry 0 is R10

  assign load = !hold;
  assign terms = acc_dec_terms_r8;

  // BASE SELECT
  assign committed = $signed(
      TERM_W'(haz_dec_loop_r8 ? result_state_r9.committed : haz_dec_base_r8.committed)
  );
  assign excess = $signed(
      TERM_W'(haz_dec_loop_r8 ? result_state_r9.excess : haz_dec_base_r8.excess)
  );

  // LOOP SUMS
  assign committed_margin_sum = committed + terms.cap_margin;
  assign committed_credit_sum = committed + terms.committed_credit;
  assign committed_test_sum = committed + terms.committed_test;
  assign excess_margin_sum = excess + terms.excess_cap_margin;
  assign coupled_margin_sum = excess + committed + terms.coupled_cap_margin;
  assign excess_credit_sum = excess + terms.excess_credit;
  assign coupled_credit_sum = excess + committed + terms.coupled_credit;
  assign excess_test_sum = excess + terms.excess_test;
  assign coupled_test_sum = excess + committed + terms.coupled_test;

  // SIGN SELECT
  assign committed_over = !committed_margin_sum[TERM_W-1];
  assign coupled = terms.couple && committed_over;
  assign excess_over = coupled ? !coupled_margin_sum[TERM_W-1] : !excess_margin_sum[TERM_W-1];
  assign excess_raw = coupled ? coupled_credit_sum : excess_credit_sum;
  assign excess_test = coupled ? coupled_test_sum : excess_test_sum;

  assign committed_accrued = committed_over ? $signed(
      TERM_W'(terms.committed_cap)
  ) : committed_credit_sum;
  assign excess_accrued = excess_over ? $signed(TERM_W'(terms.excess_cap)) : excess_raw;
  assign committed_fits = committed_over ? terms.committed_cap_fits : !committed_test_sum[TERM_W-1];
  assign excess_fits = excess_over ? terms.excess_cap_fits : !excess_test[TERM_W-1];
  assign committed_debited = committed_over ? $signed(
      TERM_W'(terms.committed_full)
  ) : committed_test_sum;
  assign excess_debited = excess_over ? $signed(TERM_W'(terms.excess_full)) : excess_test;

  // A commit carries its clamp in the test terms, so a non-negative test sum selects the clamp.
  assign committed_clamped = committed_test_sum[TERM_W-1] ? committed_credit_sum : $signed(
      TERM_W'(terms.committed_full)
  );
  assign excess_clamped = excess_test[TERM_W-1] ? excess_raw : $signed(TERM_W'(terms.excess_full));

  // DECISION
  assign peak_mode = acc_dec_profile_r8.mode == MODE_TRTCM;
  assign green_allowed = !acc_dec_profile_r8.color_aware || (acc_dec_op_r8.precolor == COLOR_GREEN);
  assign yellow_allowed = !acc_dec_profile_r8.color_aware || !acc_dec_op_r8.precolor[1];
  assign green = green_allowed && committed_fits && (!peak_mode || excess_fits);
  assign yellow = !green && yellow_allowed && excess_fits;

  always_comb begin
    meter_color = COLOR_GREEN;
    committed_new = committed_accrued;
    excess_new = excess_accrued;

    case (acc_dec_op_r8.kind)
      OP_PACKET: begin
        if (green) begin
          meter_color   = COLOR_GREEN;
          committed_new = committed_debited;
          if (peak_mode) begin
            excess_new = excess_debited;
          end
        end else if (yellow) begin
          meter_color = COLOR_YELLOW;
          excess_new  = excess_debited;
        end else begin
          meter_color = COLOR_RED;
        end
      end
      OP_COMMIT: begin
        committed_new = committed_clamped;
        excess_new = excess_clamped;
      end
      default: ;
    endcase
  end

  assign state_new.committed = committed_new[BUCKET_W-1:0];
  assign state_new.excess = excess_new[BUCKET_W-1:0];
  assign state_new.stamp = acc_dec_op_r8.stamp;

  // R9
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_r9 <= 1'b0;
      result_op_r9    <= '0;
      write_valid_r9  <= 1'b0;
      write_op_r9     <= '0;
      color_r9        <= COLOR_GREEN;
    end else if (load) begin
      result_valid_r9 <= is_state_op(acc_dec_op_r8.kind);
      result_op_r9    <= acc_dec_op_r8;
      write_valid_r9  <= is_state_op(acc_dec_op_r8.kind);
      write_op_r9     <= acc_dec_op_r8;
      color_r9        <= meter_color;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      result_state_r9 <= state_new;
      write_state_r9  <= state_new;
      profile_r9      <= acc_dec_profile_r8;
      length_r9       <= acc_dec_length_r8;
    end
  end

  assign dec_haz_result_r9.valid = result_valid_r9;
  assign dec_haz_result_r9.op = result_op_r9;
  assign dec_haz_result_r9.state = result_state_r9;

  assign dec_mem_write_r9.valid = write_valid_r9;
  assign dec_mem_write_r9.op = write_op_r9;
  assign dec_mem_write_r9.state = write_state_r9;

  // The host readback shares the memory copy to keep its fan-out off the loop register.
  assign dec_csr_result_r9 = dec_mem_write_r9;
  assign dec_csr_profile_r9 = profile_r9;

  assign dec_cnt_op_r9.kind = write_op_r9.kind;
  assign dec_cnt_op_r9.meter = write_op_r9.meter;
  assign dec_cnt_op_r9.color = color_r9;
  assign dec_cnt_op_r9.adjusted_length = length_r9;
  assign dec_cnt_op_r9.clear = (write_op_r9.kind == OP_COUNT) && write_op_r9.flag;

  // STAGE 10 ACTIONS
  always_comb begin
    case (color_r9)
      COLOR_GREEN: action_r9 = profile_r9.action_green;
      COLOR_YELLOW: action_r9 = profile_r9.action_yellow;
      default: action_r9 = profile_r9.action_red;
    endcase
  end

  always_comb begin
    verdict_r9 = '0;

    case (write_op_r9.kind)
      OP_PACKET: begin
        verdict_r9.valid = 1'b1;
        verdict_r9.tag   = write_op_r9.tag;
        verdict_r9.drop  = action_r9 == ACTION_DROP;
        if (action_r9 == ACTION_REMARK || action_r9 == ACTION_DROP) begin
          verdict_r9.color = color_r9;
        end else begin
          verdict_r9.color = write_op_r9.precolor[1] ? COLOR_RED : write_op_r9.precolor;
        end
      end
      OP_PASS: begin
        verdict_r9.valid = 1'b1;
        verdict_r9.tag = write_op_r9.tag;
        verdict_r9.color = (write_op_r9.flag || write_op_r9.precolor[1]) ? COLOR_RED :
            write_op_r9.precolor;
      end
      default: ;
    endcase
  end

  // VERDICT DELAY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_r <= '0;
    end else if (load) begin
      verdict_r <= {verdict_r[VERDICT_DELAY-2:0], verdict_r9};
    end
  end

  assign dec_down_valid = verdict_r[VERDICT_DELAY-1].valid;
  assign dec_down_color = verdict_r[VERDICT_DELAY-1].color;
  assign dec_down_drop  = verdict_r[VERDICT_DELAY-1].drop;
  assign dec_down_tag   = verdict_r[VERDICT_DELAY-1].tag;

endmodule
