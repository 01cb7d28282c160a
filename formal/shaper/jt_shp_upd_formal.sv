// Proof harness for update forwarding: jt_shp_upd between one watched queue and node and a free op stream.
module jt_shp_upd_formal
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 32,
    parameter int LENGTH_FORMAL_W = 4,  // live low bits of the head length
    parameter int MANT_FORMAL_W = 4,  // live low bits of every mantissa
    parameter int EXPO_FORMAL_W = 2,  // live low bits of every exponent
    parameter int QUEUE_BITS = index_bits(NUM_QUEUES),
    parameter int NODE_BITS = index_bits(node_count(NUM_QUEUES)),
    parameter int NARROW_PROFILE_W = 1 + ADJUST_W + TOL_W + EXPO_FORMAL_W + MANT_FORMAL_W
) (
    input logic clk,

    // FREE INPUTS
    input op_kind_e next_kind,
    input target_e next_target,
    input logic next_refill,
    input logic [QUEUE_BITS-1:0] next_queue,
    input logic [NODE_BITS-1:0] next_node,
    input logic [TIME_W-1:0] first_time,
    input logic [LENGTH_FORMAL_W-1:0] length_r4,
    input logic [NARROW_PROFILE_W-1:0] queue_profile_bits_r4,
    input logic [NARROW_PROFILE_W-1:0] node_profile_bits_r4,
    input logic [NARROW_PROFILE_W-1:0] commit_profile_bits,
    input logic signed [TAT_W-1:0] other_queue_tat,  // read data of any other queue
    input logic signed [TAT_W-1:0] other_node_tat,  // and of any other node
    input logic [QUEUE_BITS-1:0] watched_queue,
    input logic [NODE_BITS-1:0] watched_node
);

  localparam int BASE_STAGE = 5;
  localparam int LOOP_STAGE = 6;
  localparam int RESULT_STAGE = 7;
  localparam int OLDEST_STAGE = BASE_STAGE + WRITEBACK_DELAY - 1;  // S11, the last forwarding source
  localparam int LAST_STAGE = LOOP_STAGE + WRITEBACK_DELAY - 1;  // S12, the oldest op an S6 op missed
  localparam int MISSED_OPS = WRITEBACK_DELAY - 1;  // write-backs an S1 read does not see
  localparam int QUEUE_BUCKET = 0;
  localparam int NODE_BUCKET = 1;
  localparam int PORT_BUCKET = 2;
  localparam int BUCKETS = 3;

  typedef struct packed {
    op_kind_e              kind;
    target_e               target;
    logic                  refill;
    logic [QUEUE_BITS-1:0] queue;
    logic [NODE_BITS-1:0]  node;
    logic [TIME_W-1:0]     stamp;
  } formal_op_t;

  // Profiles with only the low bits of the interval live. The enable, tolerance
  // and adjust are at full width.
  function automatic profile_t widen_profile(logic [NARROW_PROFILE_W-1:0] bits);
    logic [EXPO_FORMAL_W-1:0] expo;
    logic [MANT_FORMAL_W-1:0] mant;
    profile_t profile;
    {profile.enable, profile.adjust, profile.tolerance, expo, mant} = bits;
    profile.interval.expo = EXP_W'(expo);
    profile.interval.mant = MANT_W'(mant);
    return profile;
  endfunction

  // RESET, TIME AND THE WATCHED ENTITIES
  // Reset is applied in the first cycle only. A later reset is followed by
  // init, which rewrites every TAT, so the sequential record would restart.
  logic                  started_r = 1'b0;
  logic                  rst_n;
  logic [QUEUE_BITS-1:0] watched_queue_r;
  logic [ NODE_BITS-1:0] watched_node_r;
  logic [    TIME_W-1:0] time_r;

  always_ff @(posedge clk) begin
    started_r       <= 1'b1;
    watched_queue_r <= watched_queue;
    watched_node_r  <= watched_node;
    time_r          <= started_r ? time_r + TIME_W'(1) : first_time;
  end

  assign rst_n = started_r;

  // The command decode of jt_shp_csr refuses any target beyond the port.
  always_comb begin
    if (started_r) begin
      assume (watched_queue == watched_queue_r);
      assume (watched_node == watched_node_r);
    end
    assume (next_target inside {TARGET_QUEUE, TARGET_NODE, TARGET_PORT});
  end

  // OP CLASSES
  function automatic logic host_op(formal_op_t op);
    return op.kind == OP_COMMIT || op.kind == OP_READ;
  endfunction

  function automatic logic queue_op(formal_op_t op);
    return op.queue == watched_queue &&
        (op.kind == OP_DEQUEUE || (host_op(op) && op.target == TARGET_QUEUE));
  endfunction

  function automatic logic node_op(formal_op_t op);
    return op.node == watched_node &&
        (op.kind == OP_DEQUEUE || (host_op(op) && op.target == TARGET_NODE));
  endfunction

  function automatic logic port_op(formal_op_t op);
    return op.kind == OP_DEQUEUE || (host_op(op) && op.target == TARGET_PORT);
  endfunction

  function automatic logic [BUCKETS-1:0] writes(formal_op_t op);
    logic [BUCKETS-1:0] result;
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      result[bucket] = op.kind == OP_DEQUEUE ||
          (op.kind == OP_COMMIT && op.target == target_e'(bucket));
    end
    return result;
  endfunction

  function automatic logic queue_write(formal_op_t op);
    return queue_op(op) && op.kind != OP_READ;
  endfunction

  function automatic logic node_write(formal_op_t op);
    return node_op(op) && op.kind != OP_READ;
  endfunction

  function automatic logic port_write(formal_op_t op);
    return port_op(op) && op.kind != OP_READ;
  endfunction

  // S1 AND THE OP CARRIER
  formal_op_t op_s1;
  formal_op_t op_q      [2:LAST_STAGE];
  op_t        upd_op_s1;

  assign op_s1 = '{
          kind: next_kind,
          target: next_target,
          refill: next_refill,
          queue: next_queue,
          node: next_node,
          stamp: time_r - TIME_W'(1)
      };

  always_comb begin
    upd_op_s1        = '0;
    upd_op_s1.kind   = op_s1.kind;
    upd_op_s1.target = op_s1.target;
    upd_op_s1.refill = op_s1.refill;
    upd_op_s1.queue  = QUEUE_W'(op_s1.queue);
    upd_op_s1.node   = NODE_W'(op_s1.node);
    upd_op_s1.stamp  = op_s1.stamp;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 2; stage <= LAST_STAGE; stage++) op_q[stage] <= '0;
    end else begin
      op_q[2] <= op_s1;
      for (int stage = 3; stage <= LAST_STAGE; stage++) op_q[stage] <= op_q[stage-1];
    end
  end

  // TAT MEMORIES OF THE WATCHED QUEUE AND NODE
  // Read at the edge that ends S1 with the data in S4, written at the edge
  // that ends S7. A read and a write on one edge return the old word.
  writeback_t upd_queue_wb;
  writeback_t upd_node_wb;
  logic queue_writeback;
  logic node_writeback;
  logic signed [TAT_W-1:0] queue_word;
  logic signed [TAT_W-1:0] node_word;
  logic signed [TAT_W-1:0] queue_read_q[2:4];
  logic signed [TAT_W-1:0] node_read_q[2:4];
  logic signed [TAT_W-1:0] queue_tat_r4;
  logic signed [TAT_W-1:0] node_tat_r4;

  assign queue_writeback = upd_queue_wb.valid && upd_queue_wb.index == QUEUE_W'(watched_queue);
  assign node_writeback  = upd_node_wb.valid && upd_node_wb.index == QUEUE_W'(watched_node);

  always_ff @(posedge clk) begin
    if (queue_writeback) begin
      queue_word <= upd_queue_wb.tat;
    end
    if (node_writeback) begin
      node_word <= upd_node_wb.tat;
    end
    queue_read_q[2] <= queue_word;
    node_read_q[2]  <= node_word;
    for (int stage = 3; stage <= 4; stage++) begin
      queue_read_q[stage] <= queue_read_q[stage-1];
      node_read_q[stage]  <= node_read_q[stage-1];
    end
  end

  assign queue_tat_r4 = queue_op(op_q[4]) ? queue_read_q[4] : other_queue_tat;
  assign node_tat_r4  = node_op(op_q[4]) ? node_read_q[4] : other_node_tat;

  // PROFILES
  // The queue and node profiles and the head length are free in S4. The port
  // profile is loaded by a port commit at the end of its S4.
  profile_t queue_profile_r4;
  profile_t node_profile_r4;
  profile_t commit_profile;
  logic [NARROW_PROFILE_W-1:0] port_profile_bits_r;
  profile_t port_profile_r;
  logic [LENGTH_W-1:0] upd_length_r4;

  assign queue_profile_r4 = widen_profile(queue_profile_bits_r4);
  assign node_profile_r4  = widen_profile(node_profile_bits_r4);
  assign commit_profile   = widen_profile(commit_profile_bits);
  assign upd_length_r4    = LENGTH_W'(length_r4);


  // The port has no enable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_profile_bits_r <= '0;
    end else if (op_q[4].kind == OP_COMMIT && op_q[4].target == TARGET_PORT) begin
      port_profile_bits_r <= {1'b0, commit_profile_bits[NARROW_PROFILE_W-2:0]};
    end
  end

  assign port_profile_r = widen_profile(port_profile_bits_r);

  // DESIGN
  logic                     upd_qm_deq_valid;
  logic      [ QUEUE_W-1:0] upd_qm_deq_queue;
  logic      [LENGTH_W-1:0] upd_qm_deq_length;
  logic                     upd_sel_port_ok;
  logic                     upd_csr_done;
  readback_t                upd_csr_readback;

  jt_shp_upd #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_upd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_time                (time_r),
      .sel_upd_op_s1           (upd_op_s1),
      .mem_upd_length_r4       (upd_length_r4),
      .mem_upd_queue_profile_r4(queue_profile_r4),
      .mem_upd_queue_tat_r4    (queue_tat_r4),
      .mem_upd_node_profile_r4 (node_profile_r4),
      .mem_upd_node_tat_r4     (node_tat_r4),
      .csr_upd_commit_profile  (commit_profile),
      .upd_qm_deq_valid        (upd_qm_deq_valid),
      .upd_qm_deq_queue        (upd_qm_deq_queue),
      .upd_qm_deq_length       (upd_qm_deq_length),
      .upd_queue_wb            (upd_queue_wb),
      .upd_node_wb             (upd_node_wb),
      .upd_sel_port_ok         (upd_sel_port_ok),
      .upd_csr_done            (upd_csr_done),
      .upd_csr_readback        (upd_csr_readback)
  );

  // COST AND LIMIT OF EACH OP
  // Formed here from the op and its profiles in S4, independently of the
  // cost units, and carried to S6.
  function automatic logic [COST_W-1:0] cost_of(
      logic [LENGTH_W-1:0] length, logic signed [ADJUST_W-1:0] adjust, interval_t interval);
    logic signed [LENGTH_W+1:0] adjusted;
    logic [LENGTH_W+MANT_FORMAL_W:0] product;
    adjusted = $signed({2'b00, length}) + (LENGTH_W + 2)'(adjust);
    if (adjusted < 0) adjusted = '0;
    product = (LENGTH_W + MANT_FORMAL_W + 1)'(adjusted[LENGTH_W:0]) *
        (LENGTH_W + MANT_FORMAL_W + 1)'(interval.mant[MANT_FORMAL_W-1:0]);
    return COST_W'(product) << interval.expo[EXPO_FORMAL_W-1:0];
  endfunction

  logic [COST_W-1:0] cost_r4[BUCKETS];
  logic [TIME_W-1:0] limit_r4[BUCKETS];
  logic [COST_W-1:0] cost_q[5:6][BUCKETS];
  logic [TIME_W-1:0] limit_q[5:6][BUCKETS];

  always_comb begin
    logic refill;
    refill = op_q[4].kind == OP_COMMIT && op_q[4].refill;
    cost_r4[QUEUE_BUCKET] =
        cost_of(upd_length_r4, node_profile_r4.adjust, queue_profile_r4.interval);
    cost_r4[NODE_BUCKET] = cost_of(upd_length_r4, node_profile_r4.adjust, node_profile_r4.interval);
    cost_r4[PORT_BUCKET] = cost_of(upd_length_r4, port_profile_r.adjust, port_profile_r.interval);
    limit_r4[QUEUE_BUCKET] = op_q[4].stamp - TIME_W'(
        (refill && op_q[4].target == TARGET_QUEUE) ?
        commit_profile.tolerance : queue_profile_r4.tolerance);
    limit_r4[NODE_BUCKET] = op_q[4].stamp - TIME_W'(
        (refill && op_q[4].target == TARGET_NODE) ?
        commit_profile.tolerance : node_profile_r4.tolerance);
    limit_r4[PORT_BUCKET] = op_q[4].stamp - TIME_W'(
        (refill && op_q[4].target == TARGET_PORT) ?
        commit_profile.tolerance : port_profile_r.tolerance);
  end

  always_ff @(posedge clk) begin
    cost_q[5]  <= cost_r4;
    cost_q[6]  <= cost_q[5];
    limit_q[5] <= limit_r4;
    limit_q[6] <= limit_q[5];
  end

  // SEQUENTIAL RECORD
  // Each op of a watched entity is applied alone, in selection order, as it
  // leaves S6: a dequeue takes max(TAT, t - tau) + cost, a commit with refill
  // t - tau, a commit without refill and a read keep the TAT.
  function automatic logic signed [TAT_W-1:0] apply(formal_op_t op, logic signed [TAT_W-1:0] tat,
                                                    logic [COST_W-1:0] cost,
                                                    logic [TIME_W-1:0] limit);
    logic signed [TAT_W-1:0] clamp;
    clamp = $signed({limit, FRAC_W'(0)});
    if (op.kind == OP_DEQUEUE) return ((tat >= clamp) ? tat : clamp) + $signed(TAT_W'(cost));
    if (op.kind == OP_COMMIT && op.refill) return clamp;
    return tat;
  endfunction

  logic signed [TAT_W-1:0] queue_record;
  logic signed [TAT_W-1:0] node_record;
  logic signed [TAT_W-1:0] port_record;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      queue_record <= queue_word;
      node_record  <= node_word;
      port_record  <= '0;  // the port TAT after reset
    end else begin
      if (queue_write(op_q[LOOP_STAGE])) begin
        queue_record <= apply(op_q[LOOP_STAGE], queue_record, cost_q[6][QUEUE_BUCKET],
                              limit_q[6][QUEUE_BUCKET]);
      end
      if (node_write(op_q[LOOP_STAGE])) begin
        node_record <=
            apply(op_q[LOOP_STAGE], node_record, cost_q[6][NODE_BUCKET], limit_q[6][NODE_BUCKET]);
      end
      if (port_write(op_q[LOOP_STAGE])) begin
        port_record <=
            apply(op_q[LOOP_STAGE], port_record, cost_q[6][PORT_BUCKET], limit_q[6][PORT_BUCKET]);
      end
    end
  end

  // WRITE-BACKS, LOOP BASES AND READ RESULTS EQUAL THE RECORD
  // The base in S6 is the value the node loop adds to. The record already
  // holds the S7 op, and not yet the S6 op.
  always_comb begin
    if (started_r) begin
      a_queue_writeback_valid : assert (queue_writeback == queue_write(op_q[RESULT_STAGE]));
      a_node_writeback_valid : assert (node_writeback == node_write(op_q[RESULT_STAGE]));
      if (queue_write(op_q[RESULT_STAGE])) begin
        a_queue_writeback : assert (upd_queue_wb.tat == queue_record);
      end
      if (node_write(op_q[RESULT_STAGE])) begin
        a_node_writeback : assert (upd_node_wb.tat == node_record);
      end
      a_port_tat : assert (u_upd.port_tat_r == port_record);

      if (queue_op(op_q[LOOP_STAGE])) begin
        a_queue_base : assert (u_upd.base_s6[QUEUE_BUCKET] == queue_record);
      end
      if (node_op(op_q[LOOP_STAGE])) begin
        a_node_base : assert (u_upd.base_s6[NODE_BUCKET] == node_record);
      end
      if (port_op(op_q[LOOP_STAGE])) begin
        a_port_base : assert (u_upd.base_s6[PORT_BUCKET] == port_record);
      end

      if (host_op(op_q[RESULT_STAGE])) begin
        if (op_q[RESULT_STAGE].target == TARGET_QUEUE && queue_op(op_q[RESULT_STAGE])) begin
          a_queue_result : assert (upd_csr_readback.tat == queue_record);
        end
        if (op_q[RESULT_STAGE].target == TARGET_NODE && node_op(op_q[RESULT_STAGE])) begin
          a_node_result : assert (upd_csr_readback.tat == node_record);
        end
        if (op_q[RESULT_STAGE].target == TARGET_PORT) begin
          a_port_result : assert (upd_csr_readback.tat == port_record);
        end
      end
    end
  end

  // INVARIANTS FOR THE INDUCTION
  // The pipeline registers hold the carried ops. The read word of a watched
  // op equals the memory word while no write of the entity lies within the
  // six ops ahead of it, and the newest write from S7 on holds the record,
  // which the memory word holds once that write has landed.
  logic queue_newer[2:OLDEST_STAGE];
  logic node_newer[2:OLDEST_STAGE];
  logic queue_newest_found;
  logic node_newest_found;
  int queue_newest;
  int node_newest;
  logic [BUCKETS-1:0] writes_s7;
  logic same_queue_s7;
  logic same_node_s7;

  assign writes_s7     = writes(op_q[RESULT_STAGE]);
  assign same_queue_s7 = op_q[RESULT_STAGE].queue == op_q[LOOP_STAGE].queue;
  assign same_node_s7  = op_q[RESULT_STAGE].node == op_q[LOOP_STAGE].node;

  always_comb begin
    for (int stage = 2; stage <= OLDEST_STAGE; stage++) begin
      queue_newer[stage] = 1'b0;
      node_newer[stage]  = 1'b0;
      for (int distance = 1; distance <= MISSED_OPS; distance++) begin
        if (stage + distance <= OLDEST_STAGE) begin
          if (queue_write(op_q[stage+distance])) queue_newer[stage] = 1'b1;
          if (node_write(op_q[stage+distance])) node_newer[stage] = 1'b1;
        end
      end
    end
    queue_newest_found = 1'b0;
    node_newest_found  = 1'b0;
    queue_newest       = RESULT_STAGE;
    node_newest        = RESULT_STAGE;
    for (int stage = OLDEST_STAGE; stage >= RESULT_STAGE; stage--) begin
      if (queue_write(op_q[stage])) begin
        queue_newest_found = 1'b1;
        queue_newest       = stage;
      end
      if (node_write(op_q[stage])) begin
        node_newest_found = 1'b1;
        node_newest       = stage;
      end
    end
  end

  always_comb begin
    if (started_r) begin
      // Carried ops
      assert (u_upd.op_s2.kind == op_q[2].kind && u_upd.op_s2.target == op_q[2].target &&
              u_upd.op_s2.refill == op_q[2].refill && u_upd.op_s2.queue_index == op_q[2].queue &&
              u_upd.op_s2.node_index == op_q[2].node);
      assert (u_upd.op_s3.kind == op_q[3].kind && u_upd.op_s3.target == op_q[3].target &&
              u_upd.op_s3.refill == op_q[3].refill && u_upd.op_s3.queue_index == op_q[3].queue &&
              u_upd.op_s3.node_index == op_q[3].node);
      assert (u_upd.op_s4.kind == op_q[4].kind && u_upd.op_s4.target == op_q[4].target &&
              u_upd.op_s4.refill == op_q[4].refill && u_upd.op_s4.queue_index == op_q[4].queue &&
              u_upd.op_s4.node_index == op_q[4].node);
      if (op_q[2].kind != OP_BUBBLE) assert (u_upd.stamp_s2 == op_q[2].stamp);
      if (op_q[3].kind != OP_BUBBLE) assert (u_upd.stamp_s3 == op_q[3].stamp);
      if (op_q[4].kind != OP_BUBBLE) assert (u_upd.stamp_s4 == op_q[4].stamp);
      assert (u_upd.kind_s5 == op_q[5].kind && u_upd.target_s5 == op_q[5].target);
      assert (u_upd.kind_s6 == op_q[6].kind && u_upd.target_s6 == op_q[6].target);
      assert (u_upd.kind_s7 == op_q[7].kind && u_upd.target_s7 == op_q[7].target);
      assert (u_upd.write_s5 == writes(op_q[5]));
      assert (u_upd.write_s6 == writes(op_q[6]));
      // Update kind 1 is a debit, 2 a refill
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        assert ((u_upd.update_s5[bucket] == 2'd1) == (op_q[5].kind == OP_DEQUEUE));
        assert ((u_upd.update_s6[bucket] == 2'd1) == (op_q[6].kind == OP_DEQUEUE));
        assert ((u_upd.update_s5[bucket] == 2'd2) ==
                (op_q[5].kind == OP_COMMIT && op_q[5].refill && op_q[5].target == target_e'(bucket)));
        assert ((u_upd.update_s6[bucket] == 2'd2) ==
                (op_q[6].kind == OP_COMMIT && op_q[6].refill && op_q[6].target == target_e'(bucket)));
      end
      for (int stage = BASE_STAGE; stage <= OLDEST_STAGE; stage++) begin
        if (op_q[stage].kind != OP_BUBBLE) begin
          assert (u_upd.index_r[stage][QUEUE_BUCKET] == op_q[stage].queue);
          assert (u_upd.index_r[stage][NODE_BUCKET] == QUEUE_BITS'(op_q[stage].node));
        end
      end
      for (int stage = RESULT_STAGE; stage <= OLDEST_STAGE; stage++) begin
        assert (u_upd.history_write_r[stage] == 2'(writes(op_q[stage])));
      end
      if (op_q[6].kind != OP_BUBBLE) begin
        assert (u_upd.loop_s6[QUEUE_BUCKET] == (writes_s7[QUEUE_BUCKET] && same_queue_s7));
        assert (u_upd.loop_s6[NODE_BUCKET] == (writes_s7[NODE_BUCKET] && same_node_s7));
      end
      assert (u_upd.port_profile_r == port_profile_r);

      // Read words
      for (int stage = 2; stage <= 4; stage++) begin
        if (queue_op(op_q[stage]) && !queue_newer[stage])
          assert (queue_read_q[stage] == queue_word);
        if (node_op(op_q[stage]) && !node_newer[stage]) assert (node_read_q[stage] == node_word);
      end
      if (queue_op(op_q[BASE_STAGE]) && !queue_newer[BASE_STAGE]) begin
        assert (u_upd.memory_tat_s5[QUEUE_BUCKET] == queue_word);
      end
      if (node_op(op_q[BASE_STAGE]) && !node_newer[BASE_STAGE]) begin
        assert (u_upd.memory_tat_s5[NODE_BUCKET] == node_word);
      end

      // Record, history and memory word
      if (!queue_newest_found || queue_newest != RESULT_STAGE) assert (queue_word == queue_record);
      if (!node_newest_found || node_newest != RESULT_STAGE) assert (node_word == node_record);
      for (int stage = RESULT_STAGE; stage <= OLDEST_STAGE; stage++) begin
        if (queue_newest_found && queue_newest == stage) begin
          assert (u_upd.tat_r[stage][QUEUE_BUCKET] == queue_record);
        end
        if (node_newest_found && node_newest == stage) begin
          assert (u_upd.tat_r[stage][NODE_BUCKET] == node_record);
        end
      end
    end
  end

  // REACHED CASES
  // A watched op in S6 meets the newest write of its entity at every distance
  // from 1 to 6, or takes the memory word after an earlier write, for each
  // op kind that writes and for a read.
  logic queue_written_r;
  logic node_written_r;
  logic [1:MISSED_OPS] queue_distance;
  logic [1:MISSED_OPS] node_distance;
  logic [1:MISSED_OPS] queue_missed;
  logic [1:MISSED_OPS] node_missed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_written_r <= 1'b0;
      node_written_r  <= 1'b0;
    end else begin
      if (queue_writeback) queue_written_r <= 1'b1;
      if (node_writeback) node_written_r <= 1'b1;
    end
  end

  // Distance from the op in S6 to the newest older write of its entity
  always_comb begin
    for (int distance = MISSED_OPS; distance >= 1; distance--) begin
      queue_distance[distance] = queue_write(op_q[LOOP_STAGE+distance]);
      node_distance[distance]  = node_write(op_q[LOOP_STAGE+distance]);
      for (int nearer = 1; nearer < distance; nearer++) begin
        if (queue_write(op_q[LOOP_STAGE+nearer])) queue_distance[distance] = 1'b0;
        if (node_write(op_q[LOOP_STAGE+nearer])) node_distance[distance] = 1'b0;
      end
      queue_missed[distance] = queue_write(op_q[LOOP_STAGE+distance]);
      node_missed[distance]  = node_write(op_q[LOOP_STAGE+distance]);
    end
  end

  always_comb begin
    if (started_r && queue_op(op_q[LOOP_STAGE])) begin
      for (int distance = 1; distance <= MISSED_OPS; distance++) begin
        cover (queue_distance[distance] && op_q[LOOP_STAGE].kind == OP_DEQUEUE);
        cover (queue_distance[distance] && op_q[LOOP_STAGE].kind == OP_READ);
      end
      cover (queue_distance[1] && op_q[LOOP_STAGE].kind == OP_COMMIT && op_q[LOOP_STAGE].refill);
      cover (queue_distance[1] && op_q[LOOP_STAGE].kind == OP_COMMIT && !op_q[LOOP_STAGE].refill);
      cover (queue_distance[1] && op_q[LOOP_STAGE].kind == OP_DEQUEUE &&
             op_q[RESULT_STAGE].kind == OP_COMMIT);
      cover (queue_missed == '0 && queue_written_r && op_q[LOOP_STAGE].kind == OP_DEQUEUE);
    end
    if (started_r && node_op(op_q[LOOP_STAGE])) begin
      for (int distance = 1; distance <= MISSED_OPS; distance++) begin
        cover (node_distance[distance] && op_q[LOOP_STAGE].kind == OP_DEQUEUE);
      end
      cover (node_distance[1] && op_q[LOOP_STAGE].kind == OP_DEQUEUE &&
             op_q[RESULT_STAGE].kind == OP_DEQUEUE && op_q[RESULT_STAGE].queue != op_q[LOOP_STAGE].queue);
      cover (node_distance[1] && op_q[LOOP_STAGE].kind == OP_READ);
      cover (node_missed == '0 && node_written_r && op_q[LOOP_STAGE].kind == OP_DEQUEUE);
    end
    if (started_r && port_op(op_q[LOOP_STAGE]) && port_write(op_q[RESULT_STAGE])) begin
      cover (op_q[LOOP_STAGE].kind == OP_DEQUEUE && op_q[RESULT_STAGE].kind == OP_COMMIT &&
             op_q[RESULT_STAGE].refill);
    end
  end

endmodule
