// Proof harness for state forwarding: jt_haz and jt_dec between a one-meter memory and free accrual.
module jt_state_formal
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 16,
    parameter int BUCKET_FORMAL_W = 12,  // live low bits of every bucket
    parameter int STAMP_FORMAL_W = 8  // live low bits of every stamp
) (
    input logic clk,

    // FREE INPUTS
    input logic                                hold,
    input op_kind_e                            next_kind,
    input logic          [        INDEX_W-1:0] next_meter,
    input logic          [ STAMP_FORMAL_W-1:0] next_stamp,
    input profile_t                            profile_r8,
    input logic [2:0]    [  BUCKET_FORMAL_W:0] margin_sums_r8,   // signed, committed excess coupled
    input logic [2:0]    [BUCKET_FORMAL_W-1:0] credit_sums_r8,
    input logic [2:0]    [  BUCKET_FORMAL_W:0] test_sums_r8,     // signed
    input logic [3:0]    [BUCKET_FORMAL_W-1:0] bounds_r8,        // caps, then full values
    input logic          [                2:0] flags_r8,         // cap fits C and E, couple
    input logic          [   ADJ_LENGTH_W-1:0] length_r8,
    input logic          [BUCKET_FORMAL_W-1:0] other_committed,  // read data of any other meter
    input logic          [BUCKET_FORMAL_W-1:0] other_excess,
    input logic          [ STAMP_FORMAL_W-1:0] other_stamp,
    input logic          [        INDEX_W-1:0] watched_meter
);

  localparam int DECIDE_STAGE = 8;  // op whose base jt_dec selects
  localparam int RESULT_STAGE = 9;
  localparam int HISTORY_FIRST = 10;
  localparam int HISTORY_LAST = DECIDE_STAGE - 1 + STATE_WINDOW;  // R16, reached by a match in R7
  localparam int LAST_STAGE = DECIDE_STAGE + STATE_WINDOW;  // R17, reached by a match in R8
  localparam int TERM_W = BUCKET_W + 4;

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

  function automatic narrow_state_t narrow(meter_state_t state);
    return
    '{
        committed: state.committed[BUCKET_FORMAL_W-1:0],
        excess: state.excess[BUCKET_FORMAL_W-1:0],
        stamp: state.stamp[STAMP_FORMAL_W-1:0]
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

  // OP CARRIER R1 TO R17
  // R4 to R8 stand in for the accrual unit, and R10 on for the ops whose results sit in the history
  // registers. Each op also carries a flag that is set by a hold while it is in R1 or later.
  op_t  op_q  [1:LAST_STAGE];
  logic held_q[1:LAST_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= LAST_STAGE; stage++) begin
        op_q[stage]   <= '0;
        held_q[stage] <= 1'b0;
      end
    end else if (advance) begin
      op_q[1]   <= op_r0;
      held_q[1] <= 1'b0;
      for (int stage = 2; stage <= LAST_STAGE; stage++) begin
        op_q[stage]   <= op_q[stage-1];
        held_q[stage] <= held_q[stage-1];
      end
    end else begin
      for (int stage = 1; stage <= LAST_STAGE; stage++) held_q[stage] <= 1'b1;
    end
  end

  // STATE MEMORY OF THE WATCHED METER
  // Read from R0 at the edge that loads R1 with the data in R3, written from R9 at the edge that
  // loads R10. A read and a write on one edge return the old word.
  result_t       dec_haz_result_r9;
  result_t       dec_mem_write_r9;
  narrow_state_t memory_word;
  narrow_state_t other_word;
  narrow_state_t read_q           [1:3];

  assign other_word = '{committed: other_committed, excess: other_excess, stamp: other_stamp};

  always_ff @(posedge clk) begin
    if (advance) begin
      if (dec_mem_write_r9.valid && dec_mem_write_r9.op.meter == watched_meter) begin
        memory_word <= narrow(dec_mem_write_r9.state);
      end
      read_q[1] <= watched_state(op_r0) ? memory_word : other_word;
      read_q[2] <= read_q[1];
      read_q[3] <= read_q[2];
    end
  end

  // LOOP TERMS
  // Each term is formed from the base that jt_dec selects, so that every loop sum is a free narrow
  // value. The margin and test sums are signed, because their signs pick the result, and the credit
  // sums are within the bucket bits. Every new bucket then stays within the live bits. Note that a
  // wrong base no longer shows in the results, which is why the base itself is asserted.
  logic signed [TERM_W-1:0] committed_base;
  logic signed [TERM_W-1:0] excess_base;
  loop_terms_t              terms_r8;

  assign committed_base = u_dec.committed;
  assign excess_base    = u_dec.excess;

  function automatic logic signed [TERM_W-1:0] sum_signed(logic [BUCKET_FORMAL_W:0] value);
    return TERM_W'($signed(value));
  endfunction

  always_comb begin
    terms_r8.cap_margin         = sum_signed(margin_sums_r8[0]) - committed_base;
    terms_r8.excess_cap_margin  = sum_signed(margin_sums_r8[1]) - excess_base;
    terms_r8.coupled_cap_margin = sum_signed(margin_sums_r8[2]) - excess_base - committed_base;
    terms_r8.committed_credit   = TERM_W'(credit_sums_r8[0]) - committed_base;
    terms_r8.excess_credit      = TERM_W'(credit_sums_r8[1]) - excess_base;
    terms_r8.coupled_credit     = TERM_W'(credit_sums_r8[2]) - excess_base - committed_base;
    terms_r8.committed_test     = sum_signed(test_sums_r8[0]) - committed_base;
    terms_r8.excess_test        = sum_signed(test_sums_r8[1]) - excess_base;
    terms_r8.coupled_test       = sum_signed(test_sums_r8[2]) - excess_base - committed_base;
    terms_r8.committed_cap      = BUCKET_W'(bounds_r8[0]);
    terms_r8.excess_cap         = BUCKET_W'(bounds_r8[1]);
    terms_r8.committed_full     = BUCKET_W'(bounds_r8[2]);
    terms_r8.excess_full        = BUCKET_W'(bounds_r8[3]);
    terms_r8.committed_cap_fits = flags_r8[0];
    terms_r8.excess_cap_fits    = flags_r8[1];
    terms_r8.couple             = flags_r8[2];
  end

  // DESIGN
  op_t                        haz_op_r3;
  logic         [STAMP_W-1:0] haz_acc_source_r3;
  meter_state_t               haz_dec_base_r8;
  logic                       haz_dec_loop_r8;
  profile_t                   dec_csr_profile_r9;
  count_op_t                  dec_cnt_op_r9;
  logic                       dec_down_valid;
  logic         [COLOR_W-1:0] dec_down_color;
  logic                       dec_down_drop;
  logic         [  TAG_W-1:0] dec_down_tag;

  jt_haz u_haz (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold             (hold),
      .ing_haz_op_r0    (op_r0),
      .mem_haz_state_r3 (widen(read_q[3])),
      .dec_haz_result_r9(dec_haz_result_r9),
      .haz_op_r3        (haz_op_r3),
      .haz_acc_source_r3(haz_acc_source_r3),
      .haz_dec_base_r8  (haz_dec_base_r8),
      .haz_dec_loop_r8  (haz_dec_loop_r8)
  );

  jt_dec u_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .hold              (hold),
      .acc_dec_op_r8     (op_q[DECIDE_STAGE]),
      .acc_dec_profile_r8(profile_r8),
      .acc_dec_terms_r8  (terms_r8),
      .acc_dec_length_r8 (length_r8),
      .haz_dec_base_r8   (haz_dec_base_r8),
      .haz_dec_loop_r8   (haz_dec_loop_r8),
      .dec_haz_result_r9 (dec_haz_result_r9),
      .dec_mem_write_r9  (dec_mem_write_r9),
      .dec_csr_result_r9 (),
      .dec_csr_profile_r9(dec_csr_profile_r9),
      .dec_cnt_op_r9     (dec_cnt_op_r9),
      .dec_down_valid    (dec_down_valid),
      .dec_down_color    (dec_down_color),
      .dec_down_drop     (dec_down_drop),
      .dec_down_tag      (dec_down_tag)
  );

  // NARROW BUCKETS
  always_comb begin
    if (started_r) begin
      a_new_buckets_narrow : assert (
          u_dec.state_new.committed >> BUCKET_FORMAL_W == '0 &&
          u_dec.state_new.excess >> BUCKET_FORMAL_W == '0);
    end
  end

  // SEQUENTIAL MODEL
  // Each state op of the watched meter replaces the state with the result jt_dec forms for it, in
  // the order taken.
  narrow_state_t sequential;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      sequential <= memory_word;
    end else if (advance && watched_state(op_q[DECIDE_STAGE])) begin
      sequential <= narrow(u_dec.state_new);
    end
  end

  // BASE OF THE DECISION EQUALS SEQUENTIAL STATE
  // The base is the pair of buckets jt_dec adds its loop terms to, after its own select between
  // R9 and the stage-8 base of jt_haz.
  logic [TERM_W-1:0] sequential_committed;
  logic [TERM_W-1:0] sequential_excess;

  assign sequential_committed = TERM_W'(sequential.committed);
  assign sequential_excess = TERM_W'(sequential.excess);

  always_comb begin
    if (started_r && watched_state(op_q[DECIDE_STAGE])) begin
      a_decision_base : assert (
          u_dec.committed == sequential_committed && u_dec.excess == sequential_excess);
    end
  end

  // BASE FROM JT_HAZ
  // From distance 2 on and from memory, jt_haz supplies the buckets, and at every distance the
  // source time.
  always_comb begin
    if (started_r && watched_state(op_q[DECIDE_STAGE])) begin
      a_loop_distance_one : assert (haz_dec_loop_r8 == watched_state(op_q[RESULT_STAGE]));
      a_base_stamp : assert (haz_dec_base_r8.stamp == STAMP_W'(sequential.stamp));
      if (!haz_dec_loop_r8) begin
        a_haz_base : assert (
            haz_dec_base_r8.committed == BUCKET_W'(sequential.committed) &&
            haz_dec_base_r8.excess == BUCKET_W'(sequential.excess));
      end
    end
  end

  // INVARIANTS FOR THE INDUCTION
  // Expected match of each watched state op in R1 to R8, and the newest watched op from R9 on.
  logic                  expect_hit     [1:DECIDE_STAGE];
  logic [DISTANCE_W-1:0] expect_distance[1:DECIDE_STAGE];
  logic                  newest_hit;
  int                    newest_stage;

  always_comb begin
    for (int stage = 1; stage <= DECIDE_STAGE; stage++) begin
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

  // Carried ops, the in-flight table and the R9 copies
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
      assert (dec_haz_result_r9.valid == is_state_op(op_q[RESULT_STAGE].kind));
      assert (dec_haz_result_r9.op == op_q[RESULT_STAGE]);
      assert (dec_mem_write_r9.valid == dec_haz_result_r9.valid);
      assert (dec_mem_write_r9.op == dec_haz_result_r9.op);
      if (dec_haz_result_r9.valid) assert (dec_mem_write_r9.state == dec_haz_result_r9.state);
    end
  end

  // Match, source time and memory word of every watched op
  always_comb begin
    if (started_r) begin
      for (int stage = 1; stage < DECIDE_STAGE; stage++) begin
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
      for (int stage = 4; stage < DECIDE_STAGE; stage++) begin
        if (watched_state(op_q[stage]) && expect_hit[stage]) begin
          assert (u_haz.source_r[stage] == expect_stamp(stage));
        end
        if (watched_state(op_q[stage]) && !expect_hit[stage]) begin
          assert (u_haz.memory_r[stage].committed == BUCKET_W'(memory_word.committed));
          assert (u_haz.memory_r[stage].excess == BUCKET_W'(memory_word.excess));
          assert (u_haz.source_r[stage] == STAMP_W'(memory_word.stamp));
        end
      end
    end
  end

  // Sequential state against the memory word, R9 and the result history
  always_comb begin
    if (started_r) begin
      if (!newest_hit || newest_stage != RESULT_STAGE) assert (sequential == memory_word);
      if (newest_hit && newest_stage == RESULT_STAGE) begin
        assert (dec_haz_result_r9.state == widen(sequential));
        assert (op_q[RESULT_STAGE].stamp == STAMP_W'(sequential.stamp));
      end
      for (int stage = HISTORY_FIRST; stage <= HISTORY_LAST; stage++) begin
        if (newest_hit && newest_stage == stage) begin
          assert (u_haz.history_r[stage].committed == BUCKET_W'(sequential.committed));
          assert (u_haz.history_r[stage].excess == BUCKET_W'(sequential.excess));
          assert (op_q[stage].stamp == STAMP_W'(sequential.stamp));
        end
      end
    end
  end

  // REACHED CASES
  // Every distance from 1 to 9 is reached with and without a hold since the newer op was read, and
  // the base from memory after an earlier write.
  logic                  written_r;
  logic                  decide_watched;
  logic [DISTANCE_W-1:0] decide_distance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_r <= 1'b0;
    end else if (advance && dec_mem_write_r9.valid && dec_mem_write_r9.op.meter == watched_meter) begin
      written_r <= 1'b1;
    end
  end

  assign decide_watched = started_r && watched_state(op_q[DECIDE_STAGE]);
  assign decide_distance = newest_hit ? DISTANCE_W'(newest_stage - DECIDE_STAGE) : '0;

  always_comb begin
    if (decide_watched && !hold) begin
      for (int distance = 1; distance <= STATE_WINDOW; distance++) begin
        cover (newest_hit && decide_distance == DISTANCE_W'(distance) && !held_q[DECIDE_STAGE]);
        cover (newest_hit && decide_distance == DISTANCE_W'(distance) && held_q[DECIDE_STAGE]);
      end
      cover (!newest_hit && written_r);
    end
    if (decide_watched && hold) cover (haz_dec_loop_r8);
  end

endmodule
