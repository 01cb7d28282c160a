// Hazard tracker: in-flight table, stage-1 match, source time and base state.
module jt_haz
  import jt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    input op_t          ing_haz_op_r0,
    input meter_state_t mem_haz_state_r3,
    // Only the buckets are forwarded, because the base takes the source time as its stamp.
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t      dec_haz_result_r9,
    /* verilator lint_on UNUSEDSIGNAL */

    output op_t                        haz_op_r3,
    output logic         [STAMP_W-1:0] haz_acc_source_r3,
    output meter_state_t               haz_dec_base_r8,
    output logic                       haz_dec_loop_r8
);

  // While stage 8 picks the base, the older op at distance d sits in R(7+d).
  localparam int BASE_STAGE = 7;
  localparam int HISTORY_FIRST = 10;
  localparam int HISTORY_LAST = BASE_STAGE + STATE_WINDOW;
  localparam int TABLE_FIRST = 4;  // R1 to R3 are read from the op carrier

  typedef struct packed {
    logic [BUCKET_W-1:0] committed;
    logic [BUCKET_W-1:0] excess;
  } buckets_t;

  typedef struct packed {
    logic               state;
    logic [INDEX_W-1:0] meter;
    logic [STAMP_W-1:0] stamp;
  } inflight_t;

  logic advance;
  assign advance = !hold;

  // OP CARRIER
  op_t op_r1;
  op_t op_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_r1     <= '0;
      op_r2     <= '0;
      haz_op_r3 <= '0;
    end else if (advance) begin
      op_r1     <= ing_haz_op_r0;
      op_r2     <= op_r1;
      haz_op_r3 <= op_r2;
    end
  end

  // IN-FLIGHT TABLE
  inflight_t               window      [          1:STATE_WINDOW];
  logic                    tail_state_r[TABLE_FIRST:STATE_WINDOW];
  logic      [INDEX_W-1:0] tail_meter_r[TABLE_FIRST:STATE_WINDOW];
  logic      [STAMP_W-1:0] tail_stamp_r[TABLE_FIRST:STATE_WINDOW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = TABLE_FIRST; stage <= STATE_WINDOW; stage++) begin
        tail_state_r[stage] <= 1'b0;
      end
    end else if (advance) begin
      tail_state_r[TABLE_FIRST] <= window[TABLE_FIRST-1].state;
      for (int stage = TABLE_FIRST + 1; stage <= STATE_WINDOW; stage++) begin
        tail_state_r[stage] <= tail_state_r[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      tail_meter_r[TABLE_FIRST] <= window[TABLE_FIRST-1].meter;
      tail_stamp_r[TABLE_FIRST] <= window[TABLE_FIRST-1].stamp;
      for (int stage = TABLE_FIRST + 1; stage <= STATE_WINDOW; stage++) begin
        tail_meter_r[stage] <= tail_meter_r[stage-1];
        tail_stamp_r[stage] <= tail_stamp_r[stage-1];
      end
    end
  end

  always_comb begin
    window[1] = '{state: is_state_op(op_r1.kind), meter: op_r1.meter, stamp: op_r1.stamp};
    window[2] = '{state: is_state_op(op_r2.kind), meter: op_r2.meter, stamp: op_r2.stamp};
    window[3] = '{
        state: is_state_op(haz_op_r3.kind),
        meter: haz_op_r3.meter,
        stamp: haz_op_r3.stamp
    };
    for (int stage = TABLE_FIRST; stage <= STATE_WINDOW; stage++) begin
      window[stage] = '{
          state: tail_state_r[stage],
          meter: tail_meter_r[stage],
          stamp: tail_stamp_r[stage]
      };
    end
  end

  // STAGE 1 MATCH
  // Scan from the far end so that the nearest older op wins.
  match_t               match_s1;
  logic   [STAMP_W-1:0] stamp_s1;

  always_comb begin
    match_s1 = '0;
    stamp_s1 = '0;
    for (int distance = STATE_WINDOW; distance >= 1; distance--) begin
      if (is_state_op(
              ing_haz_op_r0.kind
          ) && window[distance].state && window[distance].meter == ing_haz_op_r0.meter) begin
        match_s1.hit      = 1'b1;
        match_s1.distance = DISTANCE_W'(distance);
        stamp_s1          = window[distance].stamp;
      end
    end
  end

  // MATCH CARRIER
  match_t               match_r[1:BASE_STAGE];
  logic   [STAMP_W-1:0] stamp_r[         1:3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= BASE_STAGE; stage++) begin
        match_r[stage] <= '0;
      end
    end else if (advance) begin
      match_r[1] <= match_s1;
      for (int stage = 2; stage <= BASE_STAGE; stage++) begin
        match_r[stage] <= match_r[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stamp_r[1] <= stamp_s1;
      stamp_r[2] <= stamp_r[1];
      stamp_r[3] <= stamp_r[2];
    end
  end

  // SOURCE TIME
  assign haz_acc_source_r3 = match_r[3].hit ? stamp_r[3] : mem_haz_state_r3.stamp;

  // MEMORY WORD CARRIER
  buckets_t               memory_r[4:BASE_STAGE];
  logic     [STAMP_W-1:0] source_r[4:BASE_STAGE];

  always_ff @(posedge clk) begin
    if (advance) begin
      memory_r[4] <= '{committed: mem_haz_state_r3.committed, excess: mem_haz_state_r3.excess};
      source_r[4] <= haz_acc_source_r3;
      for (int stage = 5; stage <= BASE_STAGE; stage++) begin
        memory_r[stage] <= memory_r[stage-1];
        source_r[stage] <= source_r[stage-1];
      end
    end
  end

  // RESULT HISTORY
  // Every R9 result is copied, state op or not, because a match only ever points at a state op.
  buckets_t history_r[HISTORY_FIRST:HISTORY_LAST];

  always_ff @(posedge clk) begin
    if (advance) begin
      history_r[HISTORY_FIRST] <= '{
          committed: dec_haz_result_r9.state.committed,
          excess: dec_haz_result_r9.state.excess
      };
      for (int stage = HISTORY_FIRST + 1; stage <= HISTORY_LAST; stage++) begin
        history_r[stage] <= history_r[stage-1];
      end
    end
  end

  // STAGE 8 BASE SELECT
  // At distance 1 the older op is still in R8, so the decision stage uses its own
  // R9 and the base word is left at the memory value.
  buckets_t base_s8;
  logic     loop_s8;

  always_comb begin
    base_s8 = memory_r[BASE_STAGE];
    loop_s8 = match_r[BASE_STAGE].hit && match_r[BASE_STAGE].distance == DISTANCE_W'(1);
    if (match_r[BASE_STAGE].hit && match_r[BASE_STAGE].distance == DISTANCE_W'(2)) begin
      base_s8 = '{
          committed: dec_haz_result_r9.state.committed,
          excess: dec_haz_result_r9.state.excess
      };
    end
    for (int distance = 3; distance <= STATE_WINDOW; distance++) begin
      if (match_r[BASE_STAGE].hit && match_r[BASE_STAGE].distance == DISTANCE_W'(distance)) begin
        base_s8 = history_r[BASE_STAGE+distance];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_dec_loop_r8 <= 1'b0;
    end else if (advance) begin
      haz_dec_loop_r8 <= loop_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      haz_dec_base_r8 <= '{
          committed: base_s8.committed,
          excess: base_s8.excess,
          stamp: source_r[BASE_STAGE]
      };
    end
  end

endmodule
