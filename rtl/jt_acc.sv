// Accrual pipeline R4 to R8: elapsed time, credits and the loop terms.
module jt_acc
  import jt_pkg::*;
#(
    parameter int TIME_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    // R3
    input op_t                    haz_acc_op_r3,
    input logic     [STAMP_W-1:0] haz_acc_source_r3,
    input profile_t               mem_acc_profile_r3,
    input profile_t               csr_acc_old_profile,
    input profile_t               csr_acc_new_profile,

    // R4
    input logic [      COST_W-1:0] ing_acc_cost_r4,
    input logic [ADJ_LENGTH_W-1:0] ing_acc_length_r4,

    // R8
    output op_t                            acc_dec_op_r8,
    output profile_t                       acc_dec_profile_r8,
    output loop_terms_t                    acc_dec_terms_r8,
    output logic        [ADJ_LENGTH_W-1:0] acc_dec_length_r8,
    output logic                           acc_csr_late
);

  localparam int HALF_W = STAMP_W / 2;
  localparam int PARTIAL_W = HALF_W + MANT_W;
  localparam int PRODUCT_W = STAMP_W + MANT_W;
  localparam int SHIFT_W = PRODUCT_W + (1 << EXP_W) - 1;
  localparam int TERM_W = BUCKET_W + 4;
  localparam logic [STAMP_W-1:0] TIME_MASK = STAMP_W'((64'd1 << TIME_W) - 1);

  // Per-op bounds, formed from the profiles and the cost ahead of the credits
  typedef struct packed {
    logic [BUCKET_W-1:0] committed_cap;
    logic [BUCKET_W-1:0] excess_cap;
    logic [BUCKET_W-1:0] committed_debit;     // cost, or the clamp of a commit
    logic [BUCKET_W-1:0] excess_debit;
    logic [BUCKET_W-1:0] committed_full;
    logic [BUCKET_W-1:0] excess_full;
    logic                committed_cap_fits;
    logic                excess_cap_fits;
    logic                couple;
  } bounds_t;

  typedef struct packed {
    logic [BUCKET_W:0] cap_sum;        // cap C + cap E
    logic [BUCKET_W:0] coupled_debit;  // cap C + excess debit
  } bound_sums_t;

  logic                           load;

  // R4
  op_t                            op_r4;
  profile_t                       profile_r4;
  logic        [     STAMP_W-1:0] elapsed_r4;
  profile_t                       profile_r3;
  logic        [     STAMP_W-1:0] elapsed_r3;

  // R5
  op_t                            op_r5;
  profile_t                       profile_r5;
  logic        [ADJ_LENGTH_W-1:0] length_r5;
  logic        [   PARTIAL_W-1:0] committed_low_r5;
  logic        [   PARTIAL_W-1:0] committed_high_r5;
  logic        [   PARTIAL_W-1:0] excess_low_r5;
  logic        [   PARTIAL_W-1:0] excess_high_r5;
  bounds_t                        bounds_r4;
  bounds_t                        bounds_r5;
  logic        [      MANT_W-1:0] excess_mant_r4;

  // R6
  op_t                            op_r6;
  profile_t                       profile_r6;
  logic        [ADJ_LENGTH_W-1:0] length_r6;
  logic        [   PRODUCT_W-1:0] committed_product_r6;
  logic        [   PRODUCT_W-1:0] excess_product_r6;
  bounds_t                        bounds_r6;
  bound_sums_t                    bound_sums_r5;
  bound_sums_t                    bound_sums_r6;

  // R7
  op_t                            op_r7;
  profile_t                       profile_r7;
  logic        [ADJ_LENGTH_W-1:0] length_r7;
  logic        [    CREDIT_W-1:0] committed_credit_r7;
  logic        [    CREDIT_W-1:0] excess_credit_r7;
  logic        [    CREDIT_W-1:0] committed_credit_r6;
  logic        [    CREDIT_W-1:0] excess_credit_r6;
  bounds_t                        bounds_r7;
  bound_sums_t                    bound_sums_r7;

  // R8
  loop_terms_t                    terms_r7;
  profile_t                       profile_out_r7;

  assign load = !hold;

  // STAGE 4 ELAPSED TIME
  // The commit op did not read the profile memory, so its accrual uses the captured old profile.
  assign profile_r3 = (haz_acc_op_r3.kind == OP_COMMIT) ? csr_acc_old_profile : mem_acc_profile_r3;
  assign elapsed_r3 = (haz_acc_op_r3.stamp - haz_acc_source_r3) & TIME_MASK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r4 <= '0;
    end else if (load) begin
      op_r4 <= haz_acc_op_r3;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      profile_r4 <= profile_r3;
      elapsed_r4 <= elapsed_r3;
    end
  end

  assign acc_csr_late   = load && is_state_op(op_r4.kind) && elapsed_r4[TIME_W-1];

  // STAGE 5 PARTIAL PRODUCTS
  assign excess_mant_r4 = (profile_r4.mode == MODE_SRTCM) ? '0 : profile_r4.eir.mant;

  // STAGE 5 BOUNDS
  always_comb begin
    logic [BUCKET_W-1:0] new_committed_cap;
    logic [BUCKET_W-1:0] new_excess_cap;
    logic [BUCKET_W-1:0] committed_clamp;
    logic [BUCKET_W-1:0] excess_clamp;
    logic [BUCKET_W-1:0] cost;

    bounds_r4.committed_cap = {profile_r4.cbs, FRAC_W'(0)};
    bounds_r4.excess_cap = {profile_r4.ebs, FRAC_W'(0)};
    new_committed_cap = {csr_acc_new_profile.cbs, FRAC_W'(0)};
    new_excess_cap = {csr_acc_new_profile.ebs, FRAC_W'(0)};
    committed_clamp = (new_committed_cap < bounds_r4.committed_cap) ?
        new_committed_cap : bounds_r4.committed_cap;
    excess_clamp = (new_excess_cap < bounds_r4.excess_cap) ? new_excess_cap : bounds_r4.excess_cap;
    cost = (op_r4.kind == OP_PACKET) ? BUCKET_W'(ing_acc_cost_r4) : '0;

    bounds_r4.committed_cap_fits = bounds_r4.committed_cap >= cost;
    bounds_r4.excess_cap_fits = bounds_r4.excess_cap >= cost;
    bounds_r4.couple = (profile_r4.mode == MODE_SRTCM) ||
        ((profile_r4.mode == MODE_RFC4115) && profile_r4.couple);

    // Commit with init debits nothing, so every test sum is non-negative and selects the new caps.
    if (op_r4.kind == OP_COMMIT) begin
      bounds_r4.committed_debit = op_r4.flag ? '0 : committed_clamp;
      bounds_r4.excess_debit = op_r4.flag ? '0 : excess_clamp;
      bounds_r4.committed_full = op_r4.flag ? new_committed_cap : committed_clamp;
      bounds_r4.excess_full = op_r4.flag ? new_excess_cap : excess_clamp;
    end else begin
      bounds_r4.committed_debit = cost;
      bounds_r4.excess_debit = cost;
      bounds_r4.committed_full = bounds_r4.committed_cap - cost;
      bounds_r4.excess_full = bounds_r4.excess_cap - cost;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r5 <= '0;
    end else if (load) begin
      op_r5 <= op_r4;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      profile_r5        <= profile_r4;
      length_r5         <= ing_acc_length_r4;
      bounds_r5         <= bounds_r4;
      committed_low_r5  <= elapsed_r4[HALF_W-1:0] * profile_r4.cir.mant;
      committed_high_r5 <= elapsed_r4[STAMP_W-1:HALF_W] * profile_r4.cir.mant;
      excess_low_r5     <= elapsed_r4[HALF_W-1:0] * excess_mant_r4;
      excess_high_r5    <= elapsed_r4[STAMP_W-1:HALF_W] * excess_mant_r4;
    end
  end

  // STAGE 6 FINAL PRODUCTS
  assign bound_sums_r5.cap_sum = {1'b0, bounds_r5.committed_cap} + {1'b0, bounds_r5.excess_cap};
  assign bound_sums_r5.coupled_debit = {1'b0, bounds_r5.committed_cap} +
      {1'b0, bounds_r5.excess_debit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r6 <= '0;
    end else if (load) begin
      op_r6 <= op_r5;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      profile_r6 <= profile_r5;
      length_r6 <= length_r5;
      bounds_r6 <= bounds_r5;
      bound_sums_r6 <= bound_sums_r5;
      committed_product_r6 <= PRODUCT_W'(committed_low_r5) + (PRODUCT_W'(committed_high_r5) << HALF_W);
      excess_product_r6 <= PRODUCT_W'(excess_low_r5) + (PRODUCT_W'(excess_high_r5) << HALF_W);
    end
  end

  // STAGE 7 SHIFT AND SATURATE
  function automatic logic [CREDIT_W-1:0] scale(logic [PRODUCT_W-1:0] product,
                                                logic [EXP_W-1:0] expo);
    logic [SHIFT_W-1:0] shifted;
    shifted = SHIFT_W'(product) << expo;
    return (|shifted[SHIFT_W-1:CREDIT_W]) ? '1 : shifted[CREDIT_W-1:0];
  endfunction

  assign committed_credit_r6 = scale(committed_product_r6, profile_r6.cir.expo);
  assign excess_credit_r6 = scale(excess_product_r6, profile_r6.eir.expo);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r7 <= '0;
    end else if (load) begin
      op_r7 <= op_r6;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      profile_r7          <= profile_r6;
      length_r7           <= length_r6;
      bounds_r7           <= bounds_r6;
      bound_sums_r7       <= bound_sums_r6;
      committed_credit_r7 <= committed_credit_r6;
      excess_credit_r7    <= excess_credit_r6;
    end
  end

  // STAGE 8 LOOP TERMS
  function automatic logic signed [TERM_W-1:0] widen(logic [BUCKET_W:0] value);
    return $signed(TERM_W'(value));
  endfunction

  always_comb begin
    logic signed [TERM_W-1:0] committed_credit;
    logic signed [TERM_W-1:0] excess_credit;

    committed_credit = $signed(TERM_W'(committed_credit_r7));
    excess_credit = $signed(TERM_W'(excess_credit_r7));

    terms_r7.cap_margin = committed_credit - widen({1'b0, bounds_r7.committed_cap});
    terms_r7.committed_credit = committed_credit;
    terms_r7.committed_test = committed_credit - widen({1'b0, bounds_r7.committed_debit});
    terms_r7.excess_cap_margin = excess_credit - widen({1'b0, bounds_r7.excess_cap});
    terms_r7.coupled_cap_margin = excess_credit + committed_credit - widen(bound_sums_r7.cap_sum);
    terms_r7.excess_credit = excess_credit;
    terms_r7.coupled_credit = excess_credit + committed_credit -
        widen({1'b0, bounds_r7.committed_cap});
    terms_r7.excess_test = excess_credit - widen({1'b0, bounds_r7.excess_debit});
    terms_r7.coupled_test = excess_credit + committed_credit - widen(bound_sums_r7.coupled_debit);
    terms_r7.committed_cap = bounds_r7.committed_cap;
    terms_r7.excess_cap = bounds_r7.excess_cap;
    terms_r7.committed_full = bounds_r7.committed_full;
    terms_r7.excess_full = bounds_r7.excess_full;
    terms_r7.committed_cap_fits = bounds_r7.committed_cap_fits;
    terms_r7.excess_cap_fits = bounds_r7.excess_cap_fits;
    terms_r7.couple = bounds_r7.couple;
  end

  // A commit hands the new profile on, because that is the profile in force after it.
  assign profile_out_r7 = (op_r7.kind == OP_COMMIT) ? csr_acc_new_profile : profile_r7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_dec_op_r8 <= '0;
    end else if (load) begin
      acc_dec_op_r8 <= op_r7;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      acc_dec_profile_r8 <= profile_out_r7;
      acc_dec_terms_r8   <= terms_r7;
      acc_dec_length_r8  <= length_r7;
    end
  end

endmodule
