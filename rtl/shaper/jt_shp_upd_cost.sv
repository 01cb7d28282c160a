// Debit cost and clamp terms of one bucket, from S4 to S6.
module jt_shp_upd_cost
  import jt_shp_pkg::*;
(
    input logic clk,

    // S4
    input logic      [ADJ_LENGTH_W-1:0] length_s4,     // L + A, clamped at zero
    input interval_t                    interval_s4,
    input logic      [       TOL_W-1:0] tolerance_s4,
    input logic      [      TIME_W-1:0] stamp_s4,

    // S6
    output logic        [COST_W-1:0] cost_s6,
    output logic signed [TIME_W-1:0] limit_s6,      // t - tau in whole clocks
    output logic signed [ TAT_W-1:0] clamp_cost_s6  // (t - tau) x 2^24 + cost
);

  // S5
  logic        [PRODUCT_W-1:0] product_s5;
  logic        [    EXP_W-1:0] expo_s5;
  logic signed [   TIME_W-1:0] limit_s5;
  logic        [   COST_W-1:0] cost_s5;
  logic signed [    TAT_W-1:0] clamp_s5;
  logic signed [    TAT_W-1:0] clamp_cost_s5;

  // PRODUCT AND LIMIT
  always_ff @(posedge clk) begin
    product_s5 <= PRODUCT_W'(length_s4) * PRODUCT_W'(interval_s4.mant);
    expo_s5    <= interval_s4.expo;
    limit_s5   <= $signed(stamp_s4 - TIME_W'(tolerance_s4));
  end

  // SHIFT AND CLAMP SUM
  assign cost_s5 = COST_W'(product_s5) << expo_s5;
  assign clamp_s5 = $signed({limit_s5, FRAC_W'(0)});
  assign clamp_cost_s5 = clamp_s5 + $signed(TAT_W'(cost_s5));

  always_ff @(posedge clk) begin
    cost_s6       <= cost_s5;
    limit_s6      <= limit_s5;
    clamp_cost_s6 <= clamp_cost_s5;
  end

endmodule
