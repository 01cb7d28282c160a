// Proof harness for state forwarding: jt_haz between a one-meter memory and a free decision stage.
module jt_haz_formal
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 16,
    parameter int BUCKET_FORMAL_W = 12,  // live low bits of every bucket
    parameter int STAMP_FORMAL_W = 8  // live low bits of every stamp
) (
    input logic clk,

    // FREE INPUTS
    input logic                           hold,
    input op_kind_e                       next_kind,
    input logic     [        INDEX_W-1:0] next_meter,
    input logic     [ STAMP_FORMAL_W-1:0] next_stamp,
    input logic     [BUCKET_FORMAL_W-1:0] next_committed,   // result of the op entering R9
    input logic     [BUCKET_FORMAL_W-1:0] next_excess,
    input logic     [BUCKET_FORMAL_W-1:0] other_committed,  // read data of any other meter
    input logic     [BUCKET_FORMAL_W-1:0] other_excess,
    input logic     [ STAMP_FORMAL_W-1:0] other_stamp,
    input logic     [        INDEX_W-1:0] watched_meter
);

  localparam int BASE_STAGE = 8;
  localparam int RESULT_STAGE = 9;
  localparam int LAST_STAGE = BASE_STAGE + STATE_WINDOW - 1;  // R16, reached by a match in R7

  typedef struct packed {
    logic [BUCKET_FORMAL_W-1:0] committed;
    logic [BUCKET_FORMAL_W-1:0] excess;
    logic [STAMP_FORMAL_W-1:0]  stamp;
  } narrow_state_t;

  function automatic meter_state_t widen(narrow_state_t state);
    return
    '{
        committed: BUCKET_W'(state.committed),
        excess: BUCKET_W'(state.excess),
        stamp: STAMP_W'(state.stamp)
    }
    ;
  endfunction

  // RESET AND THE WATCHED METER
  // Reset is applied in the first cycle only. A later reset is followed by init, which rewrites the
  // memory, so the sequential model would restart from the init values.
  logic started_r = 1'b0;
  logic rst_n;
  logic advance;
  logic [INDEX_W-1:0] watched_first_r;

  always_ff @(posedge clk) begin
    started_r       <= 1'b1;
    watched_first_r <= watched_meter;
  end

  assign rst_n   = started_r;
  assign advance = !hold;

  always_comb begin
    assume (watched_meter < INDEX_W'(NUM_METERS));
    if (started_r) assume (watched_meter == watched_first_r);
    assume (next_meter < INDEX_W'(NUM_METERS));
    assume (next_kind <= OP_COUNT);
  end

  function automatic logic watched_state(op_t op);
    return is_state_op(op.kind) && op.meter == watched_meter;
  endfunction

  // R0
  op_t op_r0;

  always_comb begin
    op_r0       = '0;
    op_r0.kind  = next_kind;
    op_r0.meter = next_meter;
    op_r0.stamp = STAMP_W'(next_stamp);
  end

  // OP CARRIER R1 TO R16
  // R4 to R8 stand in for the accrual unit, R9 for the decision register, and R10 on hold the ops
  // whose results sit in the history registers.
  op_t op_q[1:LAST_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LAST_STAGE; stage++) op_q[stage] <= '0;
    end else if (advance) begin
      op_q[1] <= op_r0;
      for (int stage = 2; stage <= LAST_STAGE; stage++) op_q[stage] <= op_q[stage-1];
    end
  end

  // DECISION STAND-IN
  // The new buckets are free, so any wrong base select shows up as a value mismatch.
  narrow_state_t result_next;
  narrow_state_t result_state_r9;
  result_t       result_r9;

  assign result_next = '{
          committed: next_committed,
          excess: next_excess,
          stamp: op_q[BASE_STAGE].stamp[STAMP_FORMAL_W-1:0]
      };

  always_ff @(posedge clk) begin
    if (advance) result_state_r9 <= result_next;
  end

  assign result_r9 = '{
          valid: is_state_op(op_q[RESULT_STAGE].kind),
          op: op_q[RESULT_STAGE],
          state: widen(result_state_r9)
      };

  // STATE MEMORY OF THE WATCHED METER
  // Read from R0 at the edge that loads R1 with the data in R3, written from R9 at the edge that
  // loads R10. A read and a write on one edge return the old word.
  narrow_state_t memory_word;
  narrow_state_t other_word;
  narrow_state_t read_q      [1:3];

  assign other_word = '{committed: other_committed, excess: other_excess, stamp: other_stamp};

  always_ff @(posedge clk) begin
    if (advance) begin
      if (watched_state(op_q[RESULT_STAGE])) memory_word <= result_state_r9;
      read_q[1] <= watched_state(op_r0) ? memory_word : other_word;
      read_q[2] <= read_q[1];
      read_q[3] <= read_q[2];
    end
  end

  // SEQUENTIAL MODEL
  // Each state op of the watched meter replaces the state as it enters R9, in the order taken.
  narrow_state_t sequential;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      sequential <= memory_word;
    end else if (advance && watched_state(op_q[BASE_STAGE])) begin
      sequential <= result_next;
    end
  end

  // DESIGN
  op_t                        haz_op_r3;
  logic         [STAMP_W-1:0] haz_acc_source_r3;
  meter_state_t               haz_dec_base_r8;
  logic                       haz_dec_loop_r8;

  jt_haz u_haz (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold             (hold),
      .ing_haz_op_r0    (op_r0),
      .mem_haz_state_r3 (widen(read_q[3])),
      .dec_haz_result_r9(result_r9),
      .haz_op_r3        (haz_op_r3),
      .haz_acc_source_r3(haz_acc_source_r3),
      .haz_dec_base_r8  (haz_dec_base_r8),
      .haz_dec_loop_r8  (haz_dec_loop_r8)
  );

  // FORWARDING EQUALS SEQUENTIAL UPDATE
  meter_state_t used_base_r8;

  assign used_base_r8 = '{
          committed: haz_dec_loop_r8 ? result_r9.state.committed : haz_dec_base_r8.committed,
          excess: haz_dec_loop_r8 ? result_r9.state.excess : haz_dec_base_r8.excess,
          stamp: haz_dec_base_r8.stamp
      };

  always_comb begin
    if (started_r && watched_state(op_q[BASE_STAGE])) begin
      assert (used_base_r8 == widen(sequential));
    end
  end

  // INVARIANTS FOR THE INDUCTION
  // Expected match of each watched state op in R1 to R8, and the newest watched result in R9 on.
  logic                  expect_hit     [1:BASE_STAGE];
  logic [DISTANCE_W-1:0] expect_distance[1:BASE_STAGE];
  logic                  newest_hit;
  int                    newest_stage;

  always_comb begin
    for (int stage = 1; stage <= BASE_STAGE; stage++) begin
      expect_hit[stage]      = 1'b0;
      expect_distance[stage] = '0;
      for (int distance = STATE_WINDOW; distance >= 1; distance--) begin
        if (stage + distance <= LAST_STAGE && watched_state(op_q[stage+distance])) begin
          expect_hit[stage]      = 1'b1;
          expect_distance[stage] = DISTANCE_W'(distance);
        end
      end
    end
    newest_hit   = 1'b0;
    newest_stage = RESULT_STAGE;
    for (int stage = LAST_STAGE; stage >= RESULT_STAGE; stage--) begin
      if (watched_state(op_q[stage])) begin
        newest_hit   = 1'b1;
        newest_stage = stage;
      end
    end
  end

  function automatic logic [STAMP_W-1:0] expect_stamp(int stage);
    return op_q[stage+int'(expect_distance[stage])].stamp;
  endfunction

  // Carried ops and the in-flight table
  always_comb begin
    if (started_r) begin
      for (int stage = 1; stage <= LAST_STAGE; stage++) begin
        assert (op_q[stage].stamp < STAMP_W'(1) << STAMP_FORMAL_W);
      end
      assert (u_haz.op_r1 == op_q[1]);
      assert (u_haz.op_r2 == op_q[2]);
      assert (haz_op_r3 == op_q[3]);
      for (int stage = 4; stage <= STATE_WINDOW; stage++) begin
        assert (u_haz.tail_state_r[stage] == is_state_op(op_q[stage].kind));
        if (u_haz.tail_state_r[stage]) begin
          assert (u_haz.tail_meter_r[stage] == op_q[stage].meter);
          assert (u_haz.tail_stamp_r[stage] == op_q[stage].stamp);
        end
      end
    end
  end

  // Match, source time and memory word of every watched op
  always_comb begin
    if (started_r) begin
      for (int stage = 1; stage < BASE_STAGE; stage++) begin
        if (watched_state(op_q[stage])) begin
          assert (u_haz.match_r[stage].hit == expect_hit[stage]);
          if (expect_hit[stage]) assert (u_haz.match_r[stage].distance == expect_distance[stage]);
        end
      end
      for (int stage = 1; stage <= 3; stage++) begin
        if (watched_state(op_q[stage]) && expect_hit[stage]) begin
          assert (u_haz.stamp_r[stage] == expect_stamp(stage));
        end
        if (watched_state(op_q[stage]) && !expect_hit[stage]) assert (read_q[stage] == memory_word);
      end
      for (int stage = 4; stage < BASE_STAGE; stage++) begin
        if (watched_state(op_q[stage]) && expect_hit[stage]) begin
          assert (u_haz.source_r[stage] == expect_stamp(stage));
        end
        if (watched_state(op_q[stage]) && !expect_hit[stage]) begin
          assert (u_haz.memory_r[stage].committed == BUCKET_W'(memory_word.committed));
          assert (u_haz.memory_r[stage].excess == BUCKET_W'(memory_word.excess));
          assert (u_haz.source_r[stage] == STAMP_W'(memory_word.stamp));
        end
      end
      if (watched_state(op_q[BASE_STAGE])) begin
        assert (haz_dec_loop_r8 == watched_state(op_q[RESULT_STAGE]));
      end
    end
  end

  // Sequential state against the memory word and the result history
  always_comb begin
    if (started_r) begin
      if (!newest_hit || newest_stage != RESULT_STAGE) assert (sequential == memory_word);
      if (newest_hit && newest_stage == RESULT_STAGE) assert (sequential == result_state_r9);
      for (int stage = RESULT_STAGE + 1; stage <= LAST_STAGE; stage++) begin
        if (newest_hit && newest_stage == stage) begin
          assert (u_haz.history_r[stage].committed == BUCKET_W'(sequential.committed));
          assert (u_haz.history_r[stage].excess == BUCKET_W'(sequential.excess));
          assert (op_q[stage].stamp == STAMP_W'(sequential.stamp));
        end
      end
      if (newest_hit && newest_stage == RESULT_STAGE) begin
        assert (op_q[RESULT_STAGE].stamp == STAMP_W'(sequential.stamp));
      end
    end
  end


  // REACHED CASES
  logic written_r;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_r <= 1'b0;
    end else if (advance && watched_state(op_q[RESULT_STAGE])) begin
      written_r <= 1'b1;
    end
  end

  always_comb begin
    if (started_r && !hold && watched_state(op_q[BASE_STAGE])) begin
      cover (haz_dec_loop_r8);
      cover (newest_hit && newest_stage == RESULT_STAGE + 1);
      cover (newest_hit && newest_stage == LAST_STAGE);
      cover (!newest_hit && written_r);
    end
    if (started_r && !hold && watched_state(op_q[BASE_STAGE-1])) begin
      cover (expect_hit[BASE_STAGE-1] && expect_distance[BASE_STAGE-1] == DISTANCE_W'(STATE_WINDOW));
    end
  end

endmodule
