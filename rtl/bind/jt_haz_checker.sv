// Assertions for the hazard match, source time and base state against a per-meter shadow.
module jt_haz_checker
  import jt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    input op_t          ing_haz_op_r0,
    input meter_state_t mem_haz_state_r3,
    input result_t      dec_haz_result_r9,

    input op_t                        haz_op_r3,
    input logic         [STAMP_W-1:0] haz_acc_source_r3,
    input meter_state_t               haz_dec_base_r8,
    input logic                       haz_dec_loop_r8,

    input match_t match_r1
);

  // The shadow arrays are dynamically sized and take blocking assignments only.
  // verilator lint_off BLKSEQ

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  localparam int BASE_STAGE = 8;
  localparam int RESULT_STAGE = 9;

  // SHADOW
  // Ops are numbered by the unheld cycle in which they enter R1, so the distance
  // between two ops is the difference of their numbers.
  longint unsigned               op_number;
  longint unsigned               last_state_number[int unsigned];
  meter_state_t                  newest_state     [int unsigned];

  // CHECKER PIPELINE
  op_t                           op_q             [1:RESULT_STAGE];
  match_t                        expect_match_q   [  1:BASE_STAGE];
  logic            [STAMP_W-1:0] source_q         [  4:BASE_STAGE];
  meter_state_t                  memory_q         [  4:BASE_STAGE];
  meter_state_t                  newest_q8;
  logic                          newest_known_q8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_number <= 0;
      last_state_number.delete();
      newest_state.delete();
      for (int stage = 1; stage <= RESULT_STAGE; stage++) begin
        op_q[stage] <= '0;
      end
      for (int stage = 1; stage <= BASE_STAGE; stage++) begin
        expect_match_q[stage] <= '0;
      end
      newest_known_q8 <= 1'b0;
    end else if (!hold) begin
      automatic int unsigned     meter = int'(ing_haz_op_r0.meter);
      automatic int unsigned     base_meter = int'(op_q[BASE_STAGE-1].meter);
      automatic match_t          expected = '0;
      automatic longint unsigned distance;

      // Expected match of the op entering R1
      if (is_state_op(ing_haz_op_r0.kind) && last_state_number.exists(meter)) begin
        distance = op_number - last_state_number[meter];
        if (distance <= 64'(STATE_WINDOW)) begin
          expected.hit      = 1'b1;
          expected.distance = DISTANCE_W'(distance);
        end
      end
      if (is_state_op(ing_haz_op_r0.kind)) begin
        last_state_number[meter] = op_number;
      end
      op_number <= op_number + 1;

      // Newest state of the op entering R8, with the result now in R9 counted
      if (dec_haz_result_r9.valid && int'(dec_haz_result_r9.op.meter) == base_meter) begin
        newest_q8       <= dec_haz_result_r9.state;
        newest_known_q8 <= 1'b1;
      end else if (newest_state.exists(base_meter)) begin
        newest_q8       <= newest_state[base_meter];
        newest_known_q8 <= 1'b1;
      end else begin
        newest_known_q8 <= 1'b0;
      end
      if (dec_haz_result_r9.valid) begin
        newest_state[int'(dec_haz_result_r9.op.meter)] = dec_haz_result_r9.state;
      end

      // Advance
      op_q[1]           <= ing_haz_op_r0;
      expect_match_q[1] <= expected;
      for (int stage = 2; stage <= RESULT_STAGE; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end
      for (int stage = 2; stage <= BASE_STAGE; stage++) begin
        expect_match_q[stage] <= expect_match_q[stage-1];
      end
      source_q[4] <= haz_acc_source_r3;
      memory_q[4] <= mem_haz_state_r3;
      for (int stage = 5; stage <= BASE_STAGE; stage++) begin
        source_q[stage] <= source_q[stage-1];
        memory_q[stage] <= memory_q[stage-1];
      end
    end
  end

  // Flags of the op in R8
  logic   state_r8;
  logic   loop_expected_r8;
  match_t match_r8;

  assign state_r8 = is_state_op(op_q[BASE_STAGE].kind);
  assign match_r8 = expect_match_q[BASE_STAGE];
  assign loop_expected_r8 = state_r8 && is_state_op(
      op_q[RESULT_STAGE].kind
  ) && op_q[BASE_STAGE].meter == op_q[RESULT_STAGE].meter;

  // MATCH
  a_match :
  assert property (@(posedge clk) disable iff (!rst_n) match_r1 == expect_match_q[1]);

  a_match_only_state_ops :
  assert property (@(posedge clk) disable iff (!rst_n) match_r1.hit |-> is_state_op(
      op_q[1].kind
  ) && match_r1.distance >= 1 && 32'(match_r1.distance) <= STATE_WINDOW);

  a_op_carried :
  assert property (@(posedge clk) disable iff (!rst_n) haz_op_r3 == op_q[3]);

  // LOOP
  a_loop_exact :
  assert property (@(posedge clk) disable iff (!rst_n) haz_dec_loop_r8 == loop_expected_r8);

  a_loop_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_expected_r8 |-> source_q[BASE_STAGE] == dec_haz_result_r9.state.stamp);

  // FORWARDED BASE
  a_forward_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && match_r8.hit && match_r8.distance >= 2 |-> newest_known_q8);

  a_forward_buckets :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && match_r8.hit && match_r8.distance >= 2
      |-> haz_dec_base_r8.committed == newest_q8.committed &&
      haz_dec_base_r8.excess == newest_q8.excess);

  a_forward_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && match_r8.hit && match_r8.distance >= 2
      |-> source_q[BASE_STAGE] == newest_q8.stamp);

  // MEMORY BASE
  a_memory_buckets :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && !match_r8.hit
      |-> haz_dec_base_r8.committed == memory_q[BASE_STAGE].committed &&
      haz_dec_base_r8.excess == memory_q[BASE_STAGE].excess);

  a_memory_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && !match_r8.hit |-> source_q[BASE_STAGE] == memory_q[BASE_STAGE].stamp);

  a_base_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 |-> haz_dec_base_r8.stamp == source_q[BASE_STAGE]);

  // verilator lint_on SYNCASYNCNET
  // verilator lint_on BLKSEQ

endmodule

bind jt_haz jt_haz_checker u_haz_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .hold             (hold),
    .ing_haz_op_r0    (ing_haz_op_r0),
    .mem_haz_state_r3 (mem_haz_state_r3),
    .dec_haz_result_r9(dec_haz_result_r9),
    .haz_op_r3        (haz_op_r3),
    .haz_acc_source_r3(haz_acc_source_r3),
    .haz_dec_base_r8  (haz_dec_base_r8),
    .haz_dec_loop_r8  (haz_dec_loop_r8),
    .match_r1         (match_r[1])
);
