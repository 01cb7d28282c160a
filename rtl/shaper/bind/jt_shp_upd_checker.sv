// Assertions for the update pipeline timing, the debit arithmetic and the write-backs.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_shp_upd_checker
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic       [  TIME_W-1:0] csr_time,
    input op_t                       sel_upd_op_s1,
    input logic       [LENGTH_W-1:0] mem_upd_length_r4,
    input profile_t                  mem_upd_queue_profile_r4,
    input profile_t                  mem_upd_node_profile_r4,
    input profile_t                  csr_upd_commit_profile,
    input logic                      upd_qm_deq_valid,
    input logic       [ QUEUE_W-1:0] upd_qm_deq_queue,
    input logic       [LENGTH_W-1:0] upd_qm_deq_length,
    input writeback_t                upd_queue_wb,
    input writeback_t                upd_node_wb,
    input logic                      upd_sel_port_ok,
    input logic                      upd_csr_done,
    input readback_t                 upd_csr_readback,

    // S6 capped adds, queue, node and port
    input logic        [       2:0][1:0] update_s6,
    input logic        [COST_W-1:0]      cost_s6      [3],
    input logic signed [TIME_W-1:0]      limit_s6     [3],
    input logic signed [ TAT_W-1:0]      clamp_cost_s6[3],
    input logic signed [ TAT_W-1:0]      base_s6      [3],
    input logic signed [ TAT_W-1:0]      tat_next_s6  [3],
    input logic signed [ TAT_W-1:0]      port_tat_r
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int BUCKETS = 3;
  localparam int PORT_BUCKET = 2;
  localparam int SHADOW_LAST = 6;  // stage S7
  localparam logic [1:0] UPDATE_KEEP = 2'd0;
  localparam logic [1:0] UPDATE_DEBIT = 2'd1;
  localparam logic [1:0] UPDATE_REFILL = 2'd2;

  typedef logic signed [127:0] wide_t;

  // OP SHADOW
  // Entry k holds the op that was in S1 k cycles ago.
  op_t      shadow_r       [1:SHADOW_LAST];
  profile_t port_profile_r;
  wide_t    cost_s4        [      BUCKETS];
  wide_t    cost_r         [          5:6] [BUCKETS];
  wide_t    limit_s4       [      BUCKETS];
  wide_t    limit_r        [          5:6] [BUCKETS];
  logic     host_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= SHADOW_LAST; stage++) begin
        shadow_r[stage] <= '0;
      end
    end else begin
      shadow_r[1] <= sel_upd_op_s1;
      for (int stage = 2; stage <= SHADOW_LAST; stage++) begin
        shadow_r[stage] <= shadow_r[stage-1];
      end
    end
  end

  // PORT PROFILE SHADOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_profile_r <= '0;
    end else if (shadow_r[3].kind == OP_COMMIT && shadow_r[3].target == TARGET_PORT) begin
      port_profile_r <= csr_upd_commit_profile;
    end
  end

  // INDEPENDENT COST AND LIMIT
  function automatic wide_t cost_of(logic [LENGTH_W-1:0] length, logic signed [ADJUST_W-1:0] adjust,
                                    interval_t interval);
    wide_t adjusted;
    adjusted = wide_t'(length) + wide_t'(adjust);
    if (adjusted < 0) adjusted = 0;
    return (adjusted * wide_t'(interval.mant)) <<< interval.expo;
  endfunction

  function automatic wide_t limit_of(logic [TIME_W-1:0] stamp, logic [TOL_W-1:0] tolerance);
    return wide_t'(stamp) - wide_t'(tolerance);
  endfunction

  always_comb begin
    logic refill;
    refill = shadow_r[3].kind == OP_COMMIT && shadow_r[3].refill;
    cost_s4[0] = cost_of(mem_upd_length_r4, mem_upd_node_profile_r4.adjust,
                         mem_upd_queue_profile_r4.interval);
    cost_s4[1] = cost_of(mem_upd_length_r4, mem_upd_node_profile_r4.adjust,
                         mem_upd_node_profile_r4.interval);
    cost_s4[2] = cost_of(mem_upd_length_r4, port_profile_r.adjust, port_profile_r.interval);
    limit_s4[0] = limit_of(
      shadow_r[3].stamp,
      (refill && shadow_r[3].target == TARGET_QUEUE) ?
                           csr_upd_commit_profile.tolerance : mem_upd_queue_profile_r4.tolerance
    );
    limit_s4[1] = limit_of(
      shadow_r[3].stamp,
      (refill && shadow_r[3].target == TARGET_NODE) ?
                           csr_upd_commit_profile.tolerance : mem_upd_node_profile_r4.tolerance
    );
    limit_s4[2] = limit_of(
      shadow_r[3].stamp,
      (refill && shadow_r[3].target == TARGET_PORT) ?
                           csr_upd_commit_profile.tolerance : port_profile_r.tolerance
    );
  end

  always_ff @(posedge clk) begin
    cost_r[5]  <= cost_s4;
    cost_r[6]  <= cost_r[5];
    limit_r[5] <= limit_s4;
    limit_r[6] <= limit_r[5];
  end

  // TIMING OF EVERY OP
  a_dequeue_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_qm_deq_valid == (shadow_r[4].kind == OP_DEQUEUE) &&
      (!upd_qm_deq_valid || upd_qm_deq_queue == shadow_r[4].queue));

  a_dequeue_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_qm_deq_valid |-> upd_qm_deq_length == $past(
      mem_upd_length_r4
  ));

  a_dequeue_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !upd_qm_deq_valid |-> upd_qm_deq_queue == '0 && upd_qm_deq_length == '0);

  a_queue_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_queue_wb.valid == (shadow_r[6].kind == OP_DEQUEUE ||
      (shadow_r[6].kind == OP_COMMIT && shadow_r[6].target == TARGET_QUEUE)));

  a_queue_writeback_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_queue_wb.valid |-> upd_queue_wb.index == shadow_r[6].queue &&
      upd_queue_wb.dequeue == (shadow_r[6].kind == OP_DEQUEUE));

  a_node_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_node_wb.valid == (shadow_r[6].kind == OP_DEQUEUE ||
      (shadow_r[6].kind == OP_COMMIT && shadow_r[6].target == TARGET_NODE)));

  a_node_writeback_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_node_wb.valid |-> upd_node_wb.index == QUEUE_W'(shadow_r[6].node) &&
      upd_node_wb.dequeue == (shadow_r[6].kind == OP_DEQUEUE));

  a_host_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_csr_done == (shadow_r[6].kind inside {OP_COMMIT, OP_READ}));

  // One register carries the host profile, so host ops must not overlap.
  always_comb begin
    host_ahead = 1'b0;
    for (int stage = 1; stage <= SHADOW_LAST; stage++) begin
      if (shadow_r[stage].kind inside {OP_COMMIT, OP_READ}) host_ahead = 1'b1;
    end
  end

  a_host_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_upd_op_s1.kind inside {OP_COMMIT, OP_READ} |-> !host_ahead);

  // WRITE-BACK RESULTS
  a_queue_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_queue_wb.valid |->
      upd_queue_wb.due == (wide_t'(upd_queue_wb.tat) <= (wide_t'(csr_time) <<< FRAC_W)));

  a_node_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_node_wb.valid |->
      upd_node_wb.due == (wide_t'(upd_node_wb.tat) <= (wide_t'(csr_time) <<< FRAC_W)));

  a_queue_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_queue_wb.valid |->
      (wide_t'(upd_queue_wb.wake) <<< FRAC_W) >= wide_t'(upd_queue_wb.tat) &&
      ((wide_t'(upd_queue_wb.wake) - 1) <<< FRAC_W) < wide_t'(upd_queue_wb.tat));

  a_node_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_node_wb.valid |->
      (wide_t'(upd_node_wb.wake) <<< FRAC_W) >= wide_t'(upd_node_wb.tat) &&
      ((wide_t'(upd_node_wb.wake) - 1) <<< FRAC_W) < wide_t'(upd_node_wb.tat));

  // CAPPED ADDS
  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_bucket
    wide_t base;
    wide_t clamp;
    wide_t next;
    wide_t cost;

    assign base  = wide_t'(base_s6[bucket]);
    assign clamp = wide_t'(limit_s6[bucket]) <<< FRAC_W;
    assign next  = wide_t'(tat_next_s6[bucket]);
    assign cost  = wide_t'(cost_s6[bucket]);

    a_cost :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] == UPDATE_DEBIT |-> cost == cost_r[6][bucket]);

    a_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] != UPDATE_KEEP |-> limit_s6[bucket] == TIME_W'(limit_r[6][bucket]));

    a_clamp_cost :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] == UPDATE_DEBIT |->
        clamp_cost_s6[bucket] == TAT_W'(clamp + cost));

    a_debit :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] == UPDATE_DEBIT |->
        next == ((base > clamp) ? base : clamp) + cost);

    a_debit_never_decreases :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] == UPDATE_DEBIT |-> next >= base && next >= clamp);

    a_refill :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] == UPDATE_REFILL |-> next == clamp);

    // Only a host op on this bucket uses a kept TAT. Bubbles and ops on other
    // targets carry read data that can be unknown before the first read.
    a_keep :
    assert property (@(posedge clk) disable iff (!rst_n)
        update_s6[bucket] == UPDATE_KEEP && shadow_r[5].kind inside {OP_COMMIT, OP_READ} &&
        shadow_r[5].target == target_e'(bucket) |-> next == base);
  end

  // PORT BUCKET
  a_port_tat_changes_on_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(shadow_r[6].kind == OP_DEQUEUE ||
        (shadow_r[6].kind == OP_COMMIT && shadow_r[6].target == TARGET_PORT)) |->
      port_tat_r == $past(
      port_tat_r
  ));

  a_port_base :
  assert property (@(posedge clk) disable iff (!rst_n) base_s6[PORT_BUCKET] == port_tat_r);

  a_port_ok :
  assert property (@(posedge clk) disable iff (!rst_n) upd_sel_port_ok == (wide_t'($past(
      port_tat_r
  )) <= (wide_t'(csr_time) <<< FRAC_W)));

  a_time_counts :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> csr_time == $past(
      csr_time
  ) + 1);

  // SEQUENTIAL TATS
  // Every op is applied alone in selection order to a record of the TATs,
  // with the cost and limit formed above. The base an op meets in S6 (after
  // forwarding and the node loop), every write-back and every host result
  // must equal that record. A queue or node enters the record at its first
  // write-back after reset, because init writes its TAT outside this unit.
  localparam int NUM_NODES = node_count(NUM_QUEUES);

  wide_t queue_record[NUM_QUEUES];
  wide_t node_record [ NUM_NODES];
  logic  queue_known [NUM_QUEUES];
  logic  node_known  [ NUM_NODES];
  wide_t port_record;

  function automatic wide_t apply(op_t op, wide_t tat, wide_t cost, wide_t limit);
    wide_t clamp;
    clamp = limit <<< FRAC_W;
    if (op.kind == OP_DEQUEUE) return ((tat > clamp) ? tat : clamp) + cost;
    if (op.kind == OP_COMMIT && op.refill) return clamp;
    return tat;
  endfunction

  // Op of S6 against the write-back of S7, which lands at the same edge
  logic  queue_use_s6;
  logic  node_use_s6;
  logic  port_use_s6;
  logic  port_write_s6;
  logic  queue_known_s6;
  logic  node_known_s6;
  wide_t queue_base_s6;
  wide_t node_base_s6;
  logic  queue_known_r7;
  logic  node_known_r7;
  wide_t queue_expected_r7;
  wide_t node_expected_r7;

  always_comb begin
    op_t op;
    op = shadow_r[5];
    queue_use_s6 = op.kind == OP_DEQUEUE ||
        (op.kind inside {OP_COMMIT, OP_READ} && op.target == TARGET_QUEUE);
    node_use_s6 = op.kind == OP_DEQUEUE ||
        (op.kind inside {OP_COMMIT, OP_READ} && op.target == TARGET_NODE);
    port_use_s6 = op.kind == OP_DEQUEUE ||
        (op.kind inside {OP_COMMIT, OP_READ} && op.target == TARGET_PORT);
    port_write_s6 = port_use_s6 && op.kind != OP_READ;

    if (upd_queue_wb.valid && upd_queue_wb.index == op.queue) begin
      queue_known_s6 = queue_use_s6;
      queue_base_s6  = wide_t'(upd_queue_wb.tat);
    end else begin
      queue_known_s6 = queue_use_s6 && queue_known[op.queue[index_bits(NUM_QUEUES)-1:0]];
      queue_base_s6  = queue_record[op.queue[index_bits(NUM_QUEUES)-1:0]];
    end
    if (upd_node_wb.valid && upd_node_wb.index == QUEUE_W'(op.node)) begin
      node_known_s6 = node_use_s6;
      node_base_s6  = wide_t'(upd_node_wb.tat);
    end else begin
      node_known_s6 = node_use_s6 && node_known[op.node[index_bits(NUM_NODES)-1:0]];
      node_base_s6  = node_record[op.node[index_bits(NUM_NODES)-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) queue_known[queue] <= 1'b0;
      for (int node = 0; node < NUM_NODES; node++) node_known[node] <= 1'b0;
      port_record       <= '0;
      queue_known_r7    <= 1'b0;
      node_known_r7     <= 1'b0;
      queue_expected_r7 <= '0;
      node_expected_r7  <= '0;
    end else begin
      if (upd_queue_wb.valid) begin
        queue_known[upd_queue_wb.index[index_bits(NUM_QUEUES)-1:0]]  <= 1'b1;
        queue_record[upd_queue_wb.index[index_bits(NUM_QUEUES)-1:0]] <= wide_t'(upd_queue_wb.tat);
      end
      if (upd_node_wb.valid) begin
        node_known[upd_node_wb.index[index_bits(NUM_NODES)-1:0]]  <= 1'b1;
        node_record[upd_node_wb.index[index_bits(NUM_NODES)-1:0]] <= wide_t'(upd_node_wb.tat);
      end
      if (port_write_s6) begin
        port_record <=
            apply(shadow_r[5], port_record, cost_r[6][PORT_BUCKET], limit_r[6][PORT_BUCKET]);
      end
      queue_known_r7 <= queue_known_s6;
      node_known_r7 <= node_known_s6;
      queue_expected_r7 <= apply(shadow_r[5], queue_base_s6, cost_r[6][0], limit_r[6][0]);
      node_expected_r7 <= apply(shadow_r[5], node_base_s6, cost_r[6][1], limit_r[6][1]);
    end
  end

  a_queue_base_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_known_s6 |-> wide_t'(base_s6[0]) == queue_base_s6);

  a_node_base_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_known_s6 |-> wide_t'(base_s6[1]) == node_base_s6);

  a_port_sequential :
  assert property (@(posedge clk) disable iff (!rst_n) wide_t'(port_tat_r) == port_record);

  a_queue_writeback_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_queue_wb.valid && queue_known_r7 |-> wide_t'(upd_queue_wb.tat) == queue_expected_r7);

  a_node_writeback_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_node_wb.valid && node_known_r7 |-> wide_t'(upd_node_wb.tat) == node_expected_r7);

  a_queue_result_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_csr_done && shadow_r[6].target == TARGET_QUEUE && queue_known_r7 |->
      wide_t'(upd_csr_readback.tat) == queue_expected_r7);

  a_node_result_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_csr_done && shadow_r[6].target == TARGET_NODE && node_known_r7 |->
      wide_t'(upd_csr_readback.tat) == node_expected_r7);

  a_port_result_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_csr_done && shadow_r[6].target == TARGET_PORT |->
      wide_t'(upd_csr_readback.tat) == port_record);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_shp_upd jt_shp_upd_checker #(.NUM_QUEUES(NUM_QUEUES)) u_upd_checker (.*);
