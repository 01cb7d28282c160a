// Proof harness for the sweeper revisit bound with the slot arbiter under the traffic limits.
module jt_swp_formal
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 16,
    parameter int TIME_W     = 20,
    parameter int IDLE_GAP   = 16
) (
    input logic clk,

    // FREE INPUTS
    input logic                   hold,
    input logic                   up_valid,
    input logic                   host_request,
    input host_op_e               host_op,
    input logic     [INDEX_W-1:0] watched_meter,
    input logic     [       31:0] interval
);

  localparam longint unsigned INTERVAL_MAX = sweep_interval_max(NUM_METERS, TIME_W, IDLE_GAP);
  localparam int COUNT_W = 32;
  localparam int RUN_W = $clog2(IDLE_GAP + 1);
  localparam logic [COUNT_W-1:0] METERS = COUNT_W'(NUM_METERS);
  localparam logic [COUNT_W-1:0] GAP = COUNT_W'(IDLE_GAP);
  localparam logic [COUNT_W-1:0] BACKLOG_UNHELD = 2 * METERS * GAP;  // 2NG

  // RESET AND CONSTANTS
  // Reset is applied in the first cycle only. Init leaves the sweeper as reset does, with nothing
  // owed and the pointer at meter 0, so the bound after an init pass is the same.
  logic started_r = 1'b0;
  logic rst_n;
  logic [INDEX_W-1:0] watched_first_r;
  logic [31:0] interval_first_r;

  always_ff @(posedge clk) begin
    started_r        <= 1'b1;
    watched_first_r  <= watched_meter;
    interval_first_r <= interval;
  end

  assign rst_n = started_r;

  always_comb begin
    assume (watched_meter < INDEX_W'(NUM_METERS));
    assume (interval >= 32'd1 && 64'(interval) <= INTERVAL_MAX);
    if (started_r) begin
      assume (watched_meter == watched_first_r);
      assume (interval == interval_first_r);
    end
    assume (host_op != host_op_e'(2'd3));
  end

  // UPSTREAM IDLE-SLOT LIMIT
  // busy_run_r counts the unheld cycles with a descriptor since the last idle slot.
  logic [RUN_W-1:0] busy_run_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_run_r <= '0;
    end else if (!hold) begin
      busy_run_r <= up_valid ? busy_run_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (!hold && up_valid) assume (32'(busy_run_r) < IDLE_GAP - 1);
  end

  // DESIGN
  logic               swp_ing_request;
  logic [INDEX_W-1:0] swp_ing_meter;
  logic               ing_swp_grant;
  logic               ing_csr_host_grant;

  /* verilator lint_off PINCONNECTEMPTY */
  jt_ing #(
      .NUM_METERS(NUM_METERS)
  ) u_ing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hold                (hold),
      .up_ing_valid        (up_valid),
      .up_ing_index        ('0),
      .up_ing_length       ('0),
      .up_ing_precolor     ('0),
      .up_ing_tag          ('0),
      .csr_ing_enable      (1'b0),
      .csr_ing_limit       ('0),
      .csr_ing_time        ('0),
      .csr_ing_grant_stop  (1'b0),
      .swp_ing_request     (swp_ing_request),
      .swp_ing_meter       (swp_ing_meter),
      .csr_ing_host_request(host_request),
      .csr_ing_host_op     (host_op),
      .csr_ing_host_meter  ('0),
      .csr_ing_host_flag   (1'b0),
      .haz_ing_op_r3       ('0),
      .mem_ing_profile_r3  ('0),
      .ing_op_r0           (),
      .ing_swp_grant       (ing_swp_grant),
      .ing_csr_host_grant  (ing_csr_host_grant),
      .ing_csr_out_of_range(),
      .ing_csr_drained     (),
      .ing_acc_cost_r4     (),
      .ing_acc_length_r4   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  jt_swp #(
      .NUM_METERS(NUM_METERS)
  ) u_swp (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_swp_interval (interval),
      .mem_swp_init_busy(1'b0),
      .ing_swp_grant    (ing_swp_grant),
      .swp_ing_request  (swp_ing_request),
      .swp_ing_meter    (swp_ing_meter)
  );

  // AGE OF THE WATCHED METER
  // age_r counts clocks since the last sweep of the watched meter, or since reset, and stops at
  // N x I. late_unheld_r then counts the unheld cycles until the sweep.
  logic [COUNT_W-1:0] owed_limit;
  logic               swept;
  logic [COUNT_W-1:0] age_r;
  logic [COUNT_W-1:0] late_unheld_r;

  assign owed_limit = METERS * interval;
  assign swept = ing_swp_grant && swp_ing_meter == watched_meter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_r         <= '0;
      late_unheld_r <= '0;
    end else if (swept) begin
      age_r         <= '0;
      late_unheld_r <= '0;
    end else begin
      if (age_r != owed_limit) age_r <= age_r + 1'b1;
      if (age_r == owed_limit && !hold) late_unheld_r <= late_unheld_r + 1'b1;
    end
  end

  // REVISIT BOUND
  // Within N x I clocks and then 2NG unheld cycles. The hold limit places 2NG unheld cycles within
  // 2^(T-2) clocks.
  always_comb begin
    if (started_r) assert (late_unheld_r < BACKLOG_UNHELD);
  end

  // INVARIANTS FOR THE INDUCTION
  // ahead is the number of sweeps still to be granted before the watched meter's own.
  logic [COUNT_W-1:0] owed;
  logic [COUNT_W-1:0] ahead;
  logic [COUNT_W-1:0] timer;
  logic [COUNT_W-1:0] owed_reach;
  logic [COUNT_W-1:0] next_grant;

  assign owed = COUNT_W'(u_swp.owed_r);
  assign timer = u_swp.timer_r;
  assign ahead = COUNT_W'((watched_meter - swp_ing_meter) & INDEX_W'(NUM_METERS - 1));
  assign owed_reach = interval * (owed + METERS - 1 - ahead) + timer;
  assign next_grant = GAP - COUNT_W'(busy_run_r) + (u_ing.host_turn_r ? GAP : '0);

  always_comb begin
    if (started_r) begin
      assert (32'(busy_run_r) < IDLE_GAP);
      assert (timer < interval);
      assert (owed <= METERS);
      assert (32'(swp_ing_meter) < NUM_METERS);
      assert (swp_ing_request == (owed != '0));
      assert (age_r <= owed_limit);
      assert (owed > ahead || owed_reach >= age_r);
      if (age_r != owed_limit) assert (late_unheld_r == '0);
      if (age_r == owed_limit) begin
        assert (owed > ahead);
        assert (late_unheld_r + next_grant + 2 * GAP * ahead <= BACKLOG_UNHELD);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && swept) begin
      cover (age_r == owed_limit);
      cover (late_unheld_r > GAP && u_ing.host_turn_r);
      cover (interval > 32'd2 && late_unheld_r > 32'd2);
    end
    cover (started_r && 64'(interval) == INTERVAL_MAX);
  end

endmodule
