// Assertions for the update pipeline timing, the debit arithmetic and the write-backs.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_shp_upd_checker
  import jt_shp_pkg::*;
(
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

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_shp_upd jt_shp_upd_checker u_upd_checker (.*);
