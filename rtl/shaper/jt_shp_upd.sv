// Update pipeline: debit costs, capped adds with forwarding, the port bucket and write-back.
module jt_shp_upd
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] csr_time,

    // S1
    // Index bits above the build's queue count are zero, and a host op leaves
    // the index of the other target unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t sel_upd_op_s1,
    /* verilator lint_on UNUSEDSIGNAL */

    // S4
    input logic        [LENGTH_W-1:0] mem_upd_length_r4,
    input profile_t                   mem_upd_queue_profile_r4,
    input logic signed [   TAT_W-1:0] mem_upd_queue_tat_r4,
    input profile_t                   mem_upd_node_profile_r4,
    input logic signed [   TAT_W-1:0] mem_upd_node_tat_r4,
    input profile_t                   csr_upd_commit_profile,

    // S5
    output logic                upd_qm_deq_valid,
    output logic [ QUEUE_W-1:0] upd_qm_deq_queue,
    output logic [LENGTH_W-1:0] upd_qm_deq_length,

    // S7
    output writeback_t upd_queue_wb,
    output writeback_t upd_node_wb,
    output logic       upd_sel_port_ok,
    output logic       upd_csr_done,
    output readback_t  upd_csr_readback
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);
  localparam int QUEUE_BITS = index_bits(NUM_QUEUES);
  localparam int NODE_BITS = index_bits(NUM_NODES);

  // BUCKETS
  // Queues and nodes are forwarded, the port TAT is a register.
  localparam int QUEUE_BUCKET = 0;
  localparam int NODE_BUCKET = 1;
  localparam int PORT_BUCKET = 2;
  localparam int FORWARDED = 2;
  localparam int BUCKETS = 3;

  // FORWARDING WINDOW
  // The S1 read misses the write-backs of the six ops ahead. While an op picks
  // its base in S5, the op at distance d sits in stage 5 + d, and distance 1
  // closes in S6 from the result register.
  localparam int MISSED_OPS = WRITEBACK_DELAY - 1;
  localparam int BASE_STAGE = 5;
  localparam int LOOP_STAGE = BASE_STAGE + 1;
  localparam int RESULT_STAGE = LOOP_STAGE + 1;
  localparam int OLDEST_STAGE = BASE_STAGE + MISSED_OPS;

  typedef enum logic [1:0] {
    UPDATE_KEEP   = 2'd0,
    UPDATE_DEBIT  = 2'd1,
    UPDATE_REFILL = 2'd2
  } update_e;

  typedef struct packed {
    op_kind_e              kind;
    target_e               target;
    logic                  refill;
    logic [QUEUE_BITS-1:0] queue_index;
    logic [NODE_BITS-1:0]  node_index;
  } stage_op_t;

  function automatic logic [ADJ_LENGTH_W-1:0] adjusted_length(logic [LENGTH_W-1:0] length,
                                                              logic signed [ADJUST_W-1:0] adjust);
    logic signed [ADJ_LENGTH_W:0] sum;
    sum = $signed({2'b00, length}) + (ADJ_LENGTH_W + 1)'(adjust);
    return sum[ADJ_LENGTH_W] ? '0 : sum[ADJ_LENGTH_W-1:0];
  endfunction

  // The time base stays below 2^63 in service, so a zero top bit is exact.
  function automatic logic due_at(logic signed [TAT_W-1:0] tat, logic [TIME_W-1:0] now);
    return $signed({tat[TAT_W-1], tat}) <= $signed({1'b0, now, FRAC_W'(0)});
  endfunction

  // S1 TO S4
  stage_op_t op_s1;
  stage_op_t op_s2;
  stage_op_t op_s3;
  stage_op_t op_s4;
  logic [TIME_W-1:0] stamp_s2;
  logic [TIME_W-1:0] stamp_s3;
  logic [TIME_W-1:0] stamp_s4;

  // S4
  logic dequeue_s4;
  logic host_s4;
  logic [BUCKETS-1:0] commit_s4;
  logic [BUCKETS-1:0] write_s4;
  update_e [BUCKETS-1:0] update_s4;
  logic [FORWARDED-1:0][QUEUE_BITS-1:0] index_s4;
  logic [ADJ_LENGTH_W-1:0] node_length_s4;
  logic [ADJ_LENGTH_W-1:0] port_length_s4;
  logic [ADJ_LENGTH_W-1:0] length_s4[BUCKETS];
  interval_t interval_s4[BUCKETS];
  logic [TOL_W-1:0] tolerance_s4[BUCKETS];
  profile_t port_commit_profile;
  profile_t port_profile_r;
  profile_t host_profile_r;
  logic deq_valid_r;
  logic [QUEUE_W-1:0] deq_queue_r;
  logic [LENGTH_W-1:0] deq_length_r;

  // S5 AND S6
  op_kind_e kind_s5;
  op_kind_e kind_s6;
  op_kind_e kind_s7;
  target_e target_s5;
  target_e target_s6;
  target_e target_s7;
  logic [BUCKETS-1:0] write_s5;
  logic [BUCKETS-1:0] write_s6;
  update_e [BUCKETS-1:0] update_s5;
  update_e [BUCKETS-1:0] update_s6;
  logic signed [TAT_W-1:0] memory_tat_s5[FORWARDED];
  logic signed [TAT_W-1:0] base_s5[FORWARDED];
  logic [FORWARDED-1:0] loop_s5;
  logic signed [TAT_W-1:0] base_r6[FORWARDED];
  logic [FORWARDED-1:0] loop_s6;

  // FORWARDING HISTORY
  logic [FORWARDED-1:0][QUEUE_BITS-1:0] index_r[BASE_STAGE:OLDEST_STAGE];
  logic [FORWARDED-1:0] history_write_r[RESULT_STAGE:OLDEST_STAGE];
  logic signed [TAT_W-1:0] tat_r[RESULT_STAGE:OLDEST_STAGE][FORWARDED];

  // CAPPED ADDS
  logic [COST_W-1:0] cost_s6[BUCKETS];
  logic signed [TIME_W-1:0] limit_s6[BUCKETS];
  logic signed [TAT_W-1:0] clamp_cost_s6[BUCKETS];
  logic signed [TAT_W-1:0] base_s6[BUCKETS];
  logic signed [TAT_W-1:0] tat_next_s6[BUCKETS];
  logic signed [TAT_W-1:0] port_tat_r;
  logic [TIME_W-1:0] next_time;
  logic port_ok_r;

  // S1 TO S4
  assign op_s1 = '{
          kind: sel_upd_op_s1.kind,
          target: sel_upd_op_s1.target,
          refill: sel_upd_op_s1.refill,
          queue_index: sel_upd_op_s1.queue[QUEUE_BITS-1:0],
          node_index: sel_upd_op_s1.node[NODE_BITS-1:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2 <= '0;
      op_s3 <= '0;
      op_s4 <= '0;
    end else begin
      op_s2 <= op_s1;
      op_s3 <= op_s2;
      op_s4 <= op_s3;
    end
  end

  always_ff @(posedge clk) begin
    stamp_s2 <= sel_upd_op_s1.stamp;
    stamp_s3 <= stamp_s2;
    stamp_s4 <= stamp_s3;
  end

  // S4 DECODE
  assign dequeue_s4 = op_s4.kind == OP_DEQUEUE;
  assign host_s4 = op_s4.kind == OP_COMMIT || op_s4.kind == OP_READ;

  always_comb begin
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      commit_s4[bucket] = op_s4.kind == OP_COMMIT && op_s4.target == target_e'(bucket);
      write_s4[bucket]  = dequeue_s4 || commit_s4[bucket];
      if (dequeue_s4) begin
        update_s4[bucket] = UPDATE_DEBIT;
      end else if (commit_s4[bucket] && op_s4.refill) begin
        update_s4[bucket] = UPDATE_REFILL;
      end else begin
        update_s4[bucket] = UPDATE_KEEP;
      end
    end
  end

  assign index_s4[QUEUE_BUCKET] = op_s4.queue_index;
  assign index_s4[NODE_BUCKET]  = QUEUE_BITS'(op_s4.node_index);

  // DEQUEUE PORT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_valid_r  <= 1'b0;
      deq_queue_r  <= '0;
      deq_length_r <= '0;
    end else begin
      deq_valid_r  <= dequeue_s4;
      deq_queue_r  <= dequeue_s4 ? QUEUE_W'(op_s4.queue_index) : '0;
      deq_length_r <= dequeue_s4 ? mem_upd_length_r4 : '0;
    end
  end

  assign upd_qm_deq_valid = deq_valid_r;
  assign upd_qm_deq_queue = deq_queue_r;
  assign upd_qm_deq_length = deq_length_r;

  // COST OPERANDS
  // Queue debits take their node's adjust. A refill takes the new tolerance.
  assign node_length_s4 = adjusted_length(mem_upd_length_r4, mem_upd_node_profile_r4.adjust);
  assign port_length_s4 = adjusted_length(mem_upd_length_r4, port_profile_r.adjust);

  assign length_s4[QUEUE_BUCKET] = node_length_s4;
  assign length_s4[NODE_BUCKET] = node_length_s4;
  assign length_s4[PORT_BUCKET] = port_length_s4;
  assign interval_s4[QUEUE_BUCKET] = mem_upd_queue_profile_r4.interval;
  assign interval_s4[NODE_BUCKET] = mem_upd_node_profile_r4.interval;
  assign interval_s4[PORT_BUCKET] = port_profile_r.interval;

  assign tolerance_s4[QUEUE_BUCKET] = (update_s4[QUEUE_BUCKET] == UPDATE_REFILL) ?
      csr_upd_commit_profile.tolerance : mem_upd_queue_profile_r4.tolerance;
  assign tolerance_s4[NODE_BUCKET] = (update_s4[NODE_BUCKET] == UPDATE_REFILL) ?
      csr_upd_commit_profile.tolerance : mem_upd_node_profile_r4.tolerance;
  assign tolerance_s4[PORT_BUCKET] = (update_s4[PORT_BUCKET] == UPDATE_REFILL) ?
      csr_upd_commit_profile.tolerance : port_profile_r.tolerance;

  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_cost
    jt_shp_upd_cost u_cost (
        .clk          (clk),
        .length_s4    (length_s4[bucket]),
        .interval_s4  (interval_s4[bucket]),
        .tolerance_s4 (tolerance_s4[bucket]),
        .stamp_s4     (stamp_s4),
        .cost_s6      (cost_s6[bucket]),
        .limit_s6     (limit_s6[bucket]),
        .clamp_cost_s6(clamp_cost_s6[bucket])
    );
  end

  // PORT PROFILE
  // A port commit takes effect at the end of its S4, which is where every op
  // reads the port profile, so each op sees exactly the commits of earlier cycles.
  always_comb begin
    port_commit_profile = csr_upd_commit_profile;
    port_commit_profile.enable = 1'b0;  // the port has no enable
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_profile_r <= '0;
    end else if (commit_s4[PORT_BUCKET]) begin
      port_profile_r <= port_commit_profile;
    end
  end

  // HOST PROFILE
  // A command runs alone, so one register carries its profile from S4 to S7.
  always_ff @(posedge clk) begin
    if (host_s4) begin
      if (op_s4.kind == OP_COMMIT) begin
        host_profile_r <= (op_s4.target == TARGET_PORT) ? port_commit_profile :
            csr_upd_commit_profile;
      end else begin
        case (op_s4.target)
          TARGET_QUEUE: host_profile_r <= mem_upd_queue_profile_r4;
          TARGET_NODE: host_profile_r <= mem_upd_node_profile_r4;
          default: host_profile_r <= port_profile_r;
        endcase
      end
    end
  end

  // S5 TO S7 CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s5   <= OP_BUBBLE;
      kind_s6   <= OP_BUBBLE;
      kind_s7   <= OP_BUBBLE;
      target_s5 <= TARGET_QUEUE;
      target_s6 <= TARGET_QUEUE;
      target_s7 <= TARGET_QUEUE;
      write_s5  <= '0;
      write_s6  <= '0;
      update_s5 <= {BUCKETS{UPDATE_KEEP}};
      update_s6 <= {BUCKETS{UPDATE_KEEP}};
      loop_s6   <= '0;
    end else begin
      kind_s5   <= op_s4.kind;
      kind_s6   <= kind_s5;
      kind_s7   <= kind_s6;
      target_s5 <= op_s4.target;
      target_s6 <= target_s5;
      target_s7 <= target_s6;
      write_s5  <= write_s4;
      write_s6  <= write_s5;
      update_s5 <= update_s4;
      update_s6 <= update_s5;
      loop_s6   <= loop_s5;
    end
  end

  // FORWARDING HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = RESULT_STAGE; stage <= OLDEST_STAGE; stage++) begin
        history_write_r[stage] <= '0;
      end
    end else begin
      history_write_r[RESULT_STAGE] <= write_s6[FORWARDED-1:0];
      for (int stage = RESULT_STAGE + 1; stage <= OLDEST_STAGE; stage++) begin
        history_write_r[stage] <= history_write_r[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    index_r[BASE_STAGE] <= index_s4;
    for (int stage = BASE_STAGE + 1; stage <= OLDEST_STAGE; stage++) begin
      index_r[stage] <= index_r[stage-1];
    end
    for (int bucket = 0; bucket < FORWARDED; bucket++) begin
      tat_r[RESULT_STAGE][bucket] <= tat_next_s6[bucket];
      for (int stage = RESULT_STAGE + 1; stage <= OLDEST_STAGE; stage++) begin
        tat_r[stage][bucket] <= tat_r[stage-1][bucket];
      end
    end
  end

  // S5 BASE SELECT
  // Scan from the oldest stage so that the newest write wins.
  always_ff @(posedge clk) begin
    memory_tat_s5[QUEUE_BUCKET] <= mem_upd_queue_tat_r4;
    memory_tat_s5[NODE_BUCKET]  <= mem_upd_node_tat_r4;
  end

  always_comb begin
    for (int bucket = 0; bucket < FORWARDED; bucket++) begin
      base_s5[bucket] = memory_tat_s5[bucket];
      for (int stage = OLDEST_STAGE; stage >= RESULT_STAGE; stage--) begin
        if (history_write_r[stage][bucket] &&
            index_r[stage][bucket] == index_r[BASE_STAGE][bucket]) begin
          base_s5[bucket] = tat_r[stage][bucket];
        end
      end
      loop_s5[bucket] = write_s6[bucket] &&
          index_r[LOOP_STAGE][bucket] == index_r[BASE_STAGE][bucket];
    end
  end

  always_ff @(posedge clk) begin
    base_r6 <= base_s5;
  end

  // S6 LOOP
  // The clamp sum is formed in S5, so the loop is a compare, one add and a select.
  for (genvar bucket = 0; bucket < FORWARDED; bucket++) begin : g_base
    assign base_s6[bucket] = loop_s6[bucket] ? tat_r[RESULT_STAGE][bucket] : base_r6[bucket];
  end
  assign base_s6[PORT_BUCKET] = port_tat_r;

  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_add
    logic                    above_clamp;
    logic signed [TAT_W-1:0] base_sum;

    assign above_clamp = $signed(base_s6[bucket][TAT_W-1:FRAC_W]) >= limit_s6[bucket];
    assign base_sum = base_s6[bucket] + $signed(TAT_W'(cost_s6[bucket]));

    always_comb begin
      case (update_s6[bucket])
        UPDATE_DEBIT: tat_next_s6[bucket] = above_clamp ? base_sum : clamp_cost_s6[bucket];
        UPDATE_REFILL: tat_next_s6[bucket] = $signed({limit_s6[bucket], FRAC_W'(0)});
        default: tat_next_s6[bucket] = base_s6[bucket];
      endcase
    end
  end

  // PORT BUCKET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_tat_r <= '0;
    end else if (write_s6[PORT_BUCKET]) begin
      port_tat_r <= tat_next_s6[PORT_BUCKET];
    end
  end

  // The compare is registered, so it is made against the time of the next cycle.
  assign next_time = csr_time + TIME_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ok_r <= 1'b1;
    end else begin
      port_ok_r <= due_at(port_tat_r, next_time);
    end
  end

  assign upd_sel_port_ok = port_ok_r;

  // S7 WRITE-BACK
  always_comb begin
    upd_queue_wb.valid   = history_write_r[RESULT_STAGE][QUEUE_BUCKET];
    upd_queue_wb.index   = QUEUE_W'(index_r[RESULT_STAGE][QUEUE_BUCKET]);
    upd_queue_wb.dequeue = kind_s7 == OP_DEQUEUE;
    upd_queue_wb.tat     = tat_r[RESULT_STAGE][QUEUE_BUCKET];
    upd_queue_wb.due     = due_at(tat_r[RESULT_STAGE][QUEUE_BUCKET], csr_time);
    upd_queue_wb.wake    = wake_of(tat_r[RESULT_STAGE][QUEUE_BUCKET]);

    upd_node_wb.valid    = history_write_r[RESULT_STAGE][NODE_BUCKET];
    upd_node_wb.index    = QUEUE_W'(index_r[RESULT_STAGE][NODE_BUCKET]);
    upd_node_wb.dequeue  = kind_s7 == OP_DEQUEUE;
    upd_node_wb.tat      = tat_r[RESULT_STAGE][NODE_BUCKET];
    upd_node_wb.due      = due_at(tat_r[RESULT_STAGE][NODE_BUCKET], csr_time);
    upd_node_wb.wake     = wake_of(tat_r[RESULT_STAGE][NODE_BUCKET]);
  end

  // S7 HOST RESULT
  assign upd_csr_done = kind_s7 == OP_COMMIT || kind_s7 == OP_READ;
  assign upd_csr_readback.profile = host_profile_r;

  always_comb begin
    case (target_s7)
      TARGET_QUEUE: upd_csr_readback.tat = tat_r[RESULT_STAGE][QUEUE_BUCKET];
      TARGET_NODE: upd_csr_readback.tat = tat_r[RESULT_STAGE][NODE_BUCKET];
      default: upd_csr_readback.tat = port_tat_r;
    endcase
  end

endmodule
