module tb_jt_shp_upd;
  import jt_shp_pkg::*;

  localparam int NUM_QUEUES = 64;
  localparam int NUM_NODES = NUM_QUEUES >> NODE_SHIFT;
  localparam int READ_DELAY = 3;  // S1 read edge to S4 data
  localparam int HOST_GAP = 8;  // fewest cycles between host ops, as a command runs alone
  localparam int PORT_OK_DELAY = 8;
  localparam int TEST_NODE = 1;
  localparam int OTHER_NODE = 2;
  localparam int MAX_LENGTH = (1 << LENGTH_W) - 1;

  typedef logic signed [127:0] wide_t;

  localparam wide_t FRAC_SCALE = 128'sd1 <<< FRAC_W;
  localparam wide_t TAT_MAX = (128'sd1 <<< (TAT_W - 1)) - 1;
  localparam wide_t TAT_MIN = -(128'sd1 <<< (TAT_W - 1));

  // Memory words read at an S1 edge, presented in S4
  typedef struct packed {
    logic [LENGTH_W-1:0]     length;
    profile_t                queue_profile;
    logic signed [TAT_W-1:0] queue_tat;
    profile_t                node_profile;
    logic signed [TAT_W-1:0] node_tat;
  } read_t;

  // One planned op, with the head length to store before a dequeue (or -1)
  typedef struct {
    op_kind_e kind;
    target_e  target;
    int       index;
    logic     refill;
    profile_t profile;
    int       length;
  } plan_t;

  typedef struct {
    logic [QUEUE_W-1:0] index;
    logic               dequeue;
    wide_t              tat;
  } writeback_expect_t;

  typedef struct {
    profile_t profile;
    wide_t    tat;
  } readback_expect_t;

  typedef struct {
    logic [QUEUE_W-1:0]  queue;
    logic [LENGTH_W-1:0] length;
  } dequeue_expect_t;

  // Ops in the last few cycles, for the distance bins
  typedef struct {
    longint   cycle;
    op_kind_e kind;
    target_e  target;
    int       queue;
    int       node;
    logic     refill;
  } recent_t;

  // DUT PORTS
  logic                             clk;
  logic                             rst_n;
  logic              [  TIME_W-1:0] csr_time;
  op_t                              sel_upd_op_s1;
  logic              [LENGTH_W-1:0] mem_upd_length_r4;
  profile_t                         mem_upd_queue_profile_r4;
  logic signed       [   TAT_W-1:0] mem_upd_queue_tat_r4;
  profile_t                         mem_upd_node_profile_r4;
  logic signed       [   TAT_W-1:0] mem_upd_node_tat_r4;
  profile_t                         csr_upd_commit_profile;
  logic                             upd_qm_deq_valid;
  logic              [ QUEUE_W-1:0] upd_qm_deq_queue;
  logic              [LENGTH_W-1:0] upd_qm_deq_length;
  writeback_t                       upd_queue_wb;
  writeback_t                       upd_node_wb;
  logic                             upd_sel_port_ok;
  logic                             upd_csr_done;
  readback_t                        upd_csr_readback;

  // BEHAVIOURAL MEMORY
  logic              [LENGTH_W-1:0] length_memory            [  NUM_QUEUES];
  profile_t                         queue_profile_memory     [  NUM_QUEUES];
  logic signed       [   TAT_W-1:0] queue_tat_memory         [  NUM_QUEUES];
  profile_t                         node_profile_memory      [   NUM_NODES];
  logic signed       [   TAT_W-1:0] node_tat_memory          [   NUM_NODES];
  read_t                            read_line                [1:READ_DELAY];

  // MODEL STATE
  profile_t                         model_queue_profile      [  NUM_QUEUES];
  wide_t                            model_queue_tat          [  NUM_QUEUES];
  profile_t                         model_node_profile       [   NUM_NODES];
  wide_t                            model_node_tat           [   NUM_NODES];
  profile_t                         model_port_profile;
  wide_t                            model_port_tat;

  // EXPECTATIONS BY CYCLE
  dequeue_expect_t                  dequeue_expect           [longint];
  writeback_expect_t                queue_expect             [longint];
  writeback_expect_t                node_expect              [longint];
  readback_expect_t                 readback_expect          [longint];
  wide_t                            port_after               [longint];  // by selection cycle

  // TESTBENCH STATE
  plan_t                            plan                     [           $];
  recent_t                          recent                   [           $];
  int                               coverage                 [string];
  profile_t                         commit_profile;
  longint                           commit_profile_until;
  longint                           cycle;
  longint                           last_host_cycle;
  logic              [  TIME_W-1:0] time_now;
  int                               reset_left;
  logic                             release_next;
  logic                             first_after_reset;
  int                               errors;
  int                               ops_issued;
  int                               dequeues_checked;
  int                               writebacks_checked;
  int                               readbacks_checked;
  int                               port_ok_checked;

  jt_shp_upd #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_upd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_time                (csr_time),
      .sel_upd_op_s1           (sel_upd_op_s1),
      .mem_upd_length_r4       (mem_upd_length_r4),
      .mem_upd_queue_profile_r4(mem_upd_queue_profile_r4),
      .mem_upd_queue_tat_r4    (mem_upd_queue_tat_r4),
      .mem_upd_node_profile_r4 (mem_upd_node_profile_r4),
      .mem_upd_node_tat_r4     (mem_upd_node_tat_r4),
      .csr_upd_commit_profile  (csr_upd_commit_profile),
      .upd_qm_deq_valid        (upd_qm_deq_valid),
      .upd_qm_deq_queue        (upd_qm_deq_queue),
      .upd_qm_deq_length       (upd_qm_deq_length),
      .upd_queue_wb            (upd_queue_wb),
      .upd_node_wb             (upd_node_wb),
      .upd_sel_port_ok         (upd_sel_port_ok),
      .upd_csr_done            (upd_csr_done),
      .upd_csr_readback        (upd_csr_readback)
  );

  initial clk = 1'b0;
  always #2 clk = !clk;

  function automatic void hit(string name);
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // RANDOM VALUES
  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // Log-uniform value of at most width bits
  function automatic logic [63:0] random_bits(int width);
    int bits;
    bits = $urandom_range(width, 0);
    return (bits == 0) ? '0 : (random64() & ((64'd1 << bits) - 1));
  endfunction

  function automatic profile_t random_profile();
    profile_t profile;
    profile.enable = 1'($urandom());
    case ($urandom_range(
        5, 0
    ))
      0: profile.adjust = -6'sd32;
      1: profile.adjust = 6'sd31;
      2: profile.adjust = '0;
      default: profile.adjust = ADJUST_W'($urandom());
    endcase
    case ($urandom_range(
        7, 0
    ))
      0: profile.tolerance = '0;
      1: profile.tolerance = '1;
      2: profile.tolerance = TOL_W'($urandom_range(1023, 0));
      default: profile.tolerance = TOL_W'(random_bits(TOL_W));
    endcase
    case ($urandom_range(
        7, 0
    ))
      0: profile.interval.mant = '0;
      1: profile.interval.mant = '1;
      2: profile.interval.mant = MANT_W'(1);
      default: profile.interval.mant = MANT_W'(random_bits(MANT_W));
    endcase
    case ($urandom_range(
        5, 0
    ))
      0: profile.interval.expo = '0;
      1: profile.interval.expo = '1;
      default: profile.interval.expo = EXP_W'($urandom());
    endcase
    return profile;
  endfunction

  function automatic int random_length();
    case ($urandom_range(
        7, 0
    ))
      0: return 0;
      1: return MAX_LENGTH;
      2: return $urandom_range(63, 0);
      default: return int'(random_bits(LENGTH_W));
    endcase
  endfunction

  // A TAT near the time base, far behind or ahead of it, or negative
  function automatic logic signed [TAT_W-1:0] random_tat();
    wide_t offset;
    offset = wide_t'(random_bits(40)) * FRAC_SCALE + wide_t'($urandom_range((1 << FRAC_W) - 1, 0));
    case ($urandom_range(
        5, 0
    ))
      0: return '0;
      1: return TAT_W'(-offset);
      2: return TAT_W'(wide_t'(time_now) * FRAC_SCALE - offset);
      default: return TAT_W'(wide_t'(time_now) * FRAC_SCALE + offset);
    endcase
  endfunction

  function automatic read_t garbage_read();
    read_t word;
    word.length        = LENGTH_W'($urandom());
    word.queue_profile = random_profile();
    word.queue_tat     = TAT_W'({random64(), random64()});
    word.node_profile  = random_profile();
    word.node_tat      = TAT_W'({random64(), random64()});
    return word;
  endfunction

  // REFERENCE MODEL
  // Buckets in units of 2^-24 clock, exact in 128 bits.
  function automatic wide_t debit(wide_t tat, logic [TIME_W-1:0] stamp, profile_t profile,
                                  logic [LENGTH_W-1:0] length, logic signed [ADJUST_W-1:0] adjust,
                                  string bucket);
    wide_t clamp;
    wide_t adjusted;
    wide_t cost;
    wide_t start;
    wide_t result;
    clamp = (wide_t'(stamp) - wide_t'(profile.tolerance)) * FRAC_SCALE;
    adjusted = wide_t'(length) + wide_t'(adjust);
    if (adjusted < 0) begin
      adjusted = 0;
      hit("adjusted_length_clamped");
    end
    cost = adjusted * wide_t'(profile.interval.mant);
    for (int step = 0; step < int'(profile.interval.expo); step++) cost = cost * 2;
    start = (tat > clamp) ? tat : clamp;
    if (cost >= (128'sd1 <<< 63) && tat <= clamp) hit({bucket, "_top_cost_bit_clamped"});
    result = start + cost;
    hit((tat > clamp) ? {bucket, "_base_taken"} : {bucket, "_clamp_taken"});
    if (profile.interval.mant == '0) hit({bucket, "_unshaped"});
    hit($sformatf("expo_%0d", profile.interval.expo));
    if (profile.tolerance == '1) hit("tolerance_max");
    if (profile.tolerance == '0) hit("tolerance_zero");
    if (adjust == -6'sd32) hit("adjust_min");
    if (adjust == 6'sd31) hit("adjust_max");
    if (length == '0) hit("length_zero");
    if (length == LENGTH_W'(MAX_LENGTH)) hit("length_max");
    if (result < 0) hit("negative_tat");
    return result;
  endfunction

  function automatic wide_t refill_of(logic [TIME_W-1:0] stamp, profile_t profile);
    wide_t result;
    result = (wide_t'(stamp) - wide_t'(profile.tolerance)) * FRAC_SCALE;
    if (result < 0) hit("negative_refill");
    return result;
  endfunction

  function automatic wide_t wake_of_model(wide_t tat);
    wide_t whole;
    whole = tat >>> FRAC_W;
    return (whole * FRAC_SCALE == tat) ? whole : whole + 1;
  endfunction

  function automatic void check_range(wide_t tat, string what);
    if (tat > TAT_MAX || tat < TAT_MIN)
      fail($sformatf("model %s TAT leaves the 88-bit range", what));
  endfunction

  function automatic void expect_writeback(logic node_bucket, longint when, int index,
                                           logic dequeue, wide_t tat);
    writeback_expect_t entry;
    entry.index = QUEUE_W'(index);
    entry.dequeue = dequeue;
    entry.tat = tat;
    if (node_bucket) node_expect[when] = entry;
    else queue_expect[when] = entry;
  endfunction

  function automatic void expect_readback(longint when, profile_t profile, wide_t tat);
    readback_expect_t entry;
    entry.profile = profile;
    entry.tat = tat;
    readback_expect[when] = entry;
  endfunction

  // Apply one op in selection order and record what the pipeline must show
  function automatic void model_apply(op_t op, longint selection, logic [LENGTH_W-1:0] length);
    int queue;
    int node;
    queue = int'(op.queue);
    node  = int'(op.node);
    case (op.kind)
      OP_DEQUEUE: begin
        dequeue_expect_t entry;
        model_queue_tat[queue] = debit(
            model_queue_tat[queue],
            op.stamp,
            model_queue_profile[queue],
            length,
            model_node_profile[node].adjust,
            "queue"
        );
        model_node_tat[node] = debit(
            model_node_tat[node],
            op.stamp,
            model_node_profile[node],
            length,
            model_node_profile[node].adjust,
            "node"
        );
        model_port_tat = debit(model_port_tat, op.stamp, model_port_profile, length,
                               model_port_profile.adjust, "port");
        check_range(model_queue_tat[queue], "queue");
        check_range(model_node_tat[node], "node");
        check_range(model_port_tat, "port");
        entry.queue = QUEUE_W'(queue);
        entry.length = length;
        dequeue_expect[selection+DEQUEUE_DELAY] = entry;
        expect_writeback(1'b0, selection + WRITEBACK_DELAY, queue, 1'b1, model_queue_tat[queue]);
        expect_writeback(1'b1, selection + WRITEBACK_DELAY, node, 1'b1, model_node_tat[node]);
      end
      OP_COMMIT: begin
        hit(op.refill ? "commit_refill" : "commit_keep");
        case (op.target)
          TARGET_QUEUE: begin
            model_queue_profile[queue] = commit_profile;
            if (op.refill) model_queue_tat[queue] = refill_of(op.stamp, commit_profile);
            expect_writeback(1'b0, selection + WRITEBACK_DELAY, queue, 1'b0,
                             model_queue_tat[queue]);
            expect_readback(selection + WRITEBACK_DELAY, commit_profile, model_queue_tat[queue]);
          end
          TARGET_NODE: begin
            model_node_profile[node] = commit_profile;
            if (op.refill) model_node_tat[node] = refill_of(op.stamp, commit_profile);
            expect_writeback(1'b1, selection + WRITEBACK_DELAY, node, 1'b0, model_node_tat[node]);
            expect_readback(selection + WRITEBACK_DELAY, commit_profile, model_node_tat[node]);
          end
          default: begin
            model_port_profile = commit_profile;
            model_port_profile.enable = 1'b0;
            if (op.refill) model_port_tat = refill_of(op.stamp, commit_profile);
            expect_readback(selection + WRITEBACK_DELAY, model_port_profile, model_port_tat);
          end
        endcase
      end
      OP_READ: begin
        if (op.target == TARGET_PORT && first_after_reset) hit("port_read_after_reset");
        case (op.target)
          TARGET_QUEUE:
          expect_readback(selection + WRITEBACK_DELAY, model_queue_profile[queue],
                          model_queue_tat[queue]);
          TARGET_NODE:
          expect_readback(selection + WRITEBACK_DELAY, model_node_profile[node],
                          model_node_tat[node]);
          default: expect_readback(selection + WRITEBACK_DELAY, model_port_profile, model_port_tat);
        endcase
      end
      default: ;
    endcase
    port_after[selection] = model_port_tat;
    if (op.kind != OP_BUBBLE) first_after_reset = 1'b0;
  endfunction

  // After a reset the model restarts from what the memory holds.
  function automatic void model_resync();
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      model_queue_profile[queue] = queue_profile_memory[queue];
      model_queue_tat[queue] = wide_t'(queue_tat_memory[queue]);
    end
    for (int node = 0; node < NUM_NODES; node++) begin
      model_node_profile[node] = node_profile_memory[node];
      model_node_tat[node] = wide_t'(node_tat_memory[node]);
    end
    model_port_profile = '0;
    model_port_tat = 0;
    dequeue_expect.delete();
    queue_expect.delete();
    node_expect.delete();
    readback_expect.delete();
    port_after.delete();
    recent.delete();
    first_after_reset = 1'b1;
  endfunction

  // DISTANCE BINS
  function automatic string kind_name(op_kind_e kind, logic refill);
    case (kind)
      OP_DEQUEUE: return "dequeue";
      OP_COMMIT: return refill ? "refill" : "commit";
      default: return "read";
    endcase
  endfunction

  function automatic logic touches(recent_t op, string bucket, int queue, int node);
    if (bucket == "queue") begin
      return (op.kind == OP_DEQUEUE || op.target == TARGET_QUEUE) && op.queue == queue;
    end
    if (bucket == "node") begin
      return (op.kind == OP_DEQUEUE || op.target == TARGET_NODE) && op.node == node;
    end
    return op.kind == OP_DEQUEUE || op.target == TARGET_PORT;
  endfunction

  function automatic void note_distances(recent_t op);
    string buckets[3] = '{"queue", "node", "port"};
    if (op.kind == OP_BUBBLE) return;
    foreach (buckets[i]) begin
      if (!touches(op, buckets[i], op.queue, op.node)) continue;
      for (int back = recent.size() - 1; back >= 0; back--) begin
        longint distance;
        distance = op.cycle - recent[back].cycle;
        if (distance > 8) break;
        if (touches(recent[back], buckets[i], op.queue, op.node)) begin
          hit($sformatf(
              "%s_%s_after_%s_d%0d",
              buckets[i],
              kind_name(
                  op.kind, op.refill
              ),
              kind_name(
                  recent[back].kind, recent[back].refill
              ),
              distance
              ));
          break;
        end
      end
    end
    recent.push_back(op);
    while (recent.size() > 0 && op.cycle - recent[0].cycle > 8) void'(recent.pop_front());
  endfunction

  // PLANS
  function automatic void plan_op(op_kind_e kind, target_e target, int index, logic refill,
                                  int length);
    plan_t item;
    item.kind = kind;
    item.target = target;
    item.index = index;
    item.refill = refill;
    item.profile = random_profile();
    item.length = length;
    plan.push_back(item);
  endfunction

  function automatic void plan_bubble();
    plan_op(OP_BUBBLE, TARGET_QUEUE, 0, 1'b0, -1);
  endfunction

  function automatic void plan_dequeue(int queue);
    plan_op(OP_DEQUEUE, TARGET_QUEUE, queue, 1'b0, random_length());
  endfunction

  // Traffic that meets neither the test queue nor the test node
  function automatic void plan_filler(logic quiet);
    if (quiet || $urandom_range(1, 0) == 0) plan_bubble();
    else plan_dequeue(OTHER_NODE * QUEUES_PER_NODE + $urandom_range(QUEUES_PER_NODE - 1, 0));
  endfunction

  // One op of a pair: 0 dequeue, 1 commit, 2 commit with refill, 3 read
  function automatic void plan_pair_op(int choice, target_e target, int index);
    case (choice)
      0: begin
        case (target)
          TARGET_QUEUE: plan_dequeue(index);
          TARGET_NODE:
          plan_dequeue(index * QUEUES_PER_NODE + $urandom_range(QUEUES_PER_NODE - 1, 0));
          default: plan_dequeue($urandom_range(NUM_QUEUES - 1, 0));
        endcase
      end
      1: plan_op(OP_COMMIT, target, index, 1'b0, -1);
      2: plan_op(OP_COMMIT, target, index, 1'b1, -1);
      default: plan_op(OP_READ, target, index, 1'b0, -1);
    endcase
  endfunction

  // The port's reset profile and TAT, read before anything can change them
  function automatic void plan_reset_read();
    plan_op(OP_READ, TARGET_PORT, 0, 1'b0, -1);
    repeat (HOST_GAP) plan_filler(1'b0);
  endfunction

  // Two ops on one bucket at every distance, with traffic elsewhere between them
  function automatic void plan_pairs();
    target_e targets[3] = '{TARGET_QUEUE, TARGET_NODE, TARGET_PORT};
    foreach (targets[t]) begin
      for (int distance = 1; distance <= 8; distance++) begin
        for (int first = 0; first < 4; first++) begin
          for (int second = 0; second < 4; second++) begin
            int index;
            if (first != 0 && second != 0 && distance < HOST_GAP) continue;
            index = (targets[t] == TARGET_QUEUE) ?
                TEST_NODE * QUEUES_PER_NODE + $urandom_range(QUEUES_PER_NODE - 1, 0) : TEST_NODE;
            plan_pair_op(first, targets[t], index);
            for (int gap = 1; gap < distance; gap++) plan_filler(targets[t] == TARGET_PORT);
            plan_pair_op(second, targets[t], index);
            for (int gap = 0; gap < HOST_GAP; gap++) plan_filler(targets[t] == TARGET_PORT);
          end
        end
      end
    end
  endfunction

  // Back-to-back dequeues of one node and one queue, then reads of both
  function automatic void plan_bursts();
    for (int round = 0; round < 16; round++) begin
      int queue;
      queue = TEST_NODE * QUEUES_PER_NODE + $urandom_range(QUEUES_PER_NODE - 1, 0);
      plan_op(OP_COMMIT, TARGET_NODE, TEST_NODE, 1'($urandom()), -1);
      repeat (HOST_GAP) plan_filler(1'b0);
      plan_op(OP_COMMIT, TARGET_QUEUE, queue, 1'($urandom()), -1);
      for (int step = 0; step < 20; step++) begin
        if (round % 2 == 0) plan_dequeue(queue);
        else plan_dequeue(TEST_NODE * QUEUES_PER_NODE + $urandom_range(QUEUES_PER_NODE - 1, 0));
      end
      plan_op(OP_READ, TARGET_NODE, TEST_NODE, 1'b0, -1);
      repeat (HOST_GAP) plan_filler(1'b0);
      plan_op(OP_READ, TARGET_QUEUE, queue, 1'b0, -1);
      repeat (HOST_GAP) plan_filler(1'b0);
      plan_op(OP_READ, TARGET_PORT, 0, 1'b0, -1);
      repeat (HOST_GAP) plan_filler(1'b0);
    end
  endfunction

  // Every exponent and the adjust extremes on all three buckets
  function automatic void plan_corners();
    for (int expo = 0; expo < (1 << EXP_W); expo++) begin
      target_e targets[3] = '{TARGET_QUEUE, TARGET_NODE, TARGET_PORT};
      int queue;
      queue = TEST_NODE * QUEUES_PER_NODE + expo % QUEUES_PER_NODE;
      foreach (targets[t]) begin
        plan_op(OP_COMMIT, targets[t], (targets[t] == TARGET_QUEUE) ? queue : TEST_NODE,
                1'($urandom()), -1);
        plan[$].profile.interval.expo = EXP_W'(expo);
        if (expo % 4 == 0) plan[$].profile.interval.mant = '1;
        if (expo % 8 == 1) plan[$].profile.adjust = -6'sd32;
        if (expo % 8 == 5) plan[$].profile.adjust = 6'sd31;
        repeat (HOST_GAP) plan_filler(1'b1);
      end
      plan_op(OP_DEQUEUE, TARGET_QUEUE, queue, 1'b0, 0);
      plan_op(OP_DEQUEUE, TARGET_QUEUE, queue, 1'b0, MAX_LENGTH);
      plan_op(OP_DEQUEUE, TARGET_QUEUE, queue, 1'b0, $urandom_range(40, 0));
      repeat (HOST_GAP) plan_filler(1'b1);
    end
  endfunction

  // The largest cost, L + A = 16,414 at the largest interval, debited from the clamp
  function automatic void plan_largest_cost();
    profile_t largest;
    target_e targets[3] = '{TARGET_QUEUE, TARGET_NODE, TARGET_PORT};
    int queue;
    queue = TEST_NODE * QUEUES_PER_NODE + 5;
    largest = '0;
    largest.adjust = 6'sd31;
    largest.interval.mant = '1;
    largest.interval.expo = '1;
    for (int round = 0; round < 3; round++) begin
      foreach (targets[t]) begin
        plan_op(OP_COMMIT, targets[t], (targets[t] == TARGET_QUEUE) ? queue : TEST_NODE, 1'b1, -1);
        plan[$].profile = largest;
        plan[$].profile.tolerance = (round == 2) ? '1 : '0;
        repeat (HOST_GAP) plan_filler(1'b1);
      end
      plan_op(OP_DEQUEUE, TARGET_QUEUE, queue, 1'b0, MAX_LENGTH);
      plan_dequeue(queue);
      repeat (HOST_GAP) plan_filler(1'b1);
    end
  endfunction

  // Write-backs with the TAT on, or half a clock past, the time of the write-back cycle
  function automatic void plan_due_edges();
    profile_t edge_profile;
    int queue;
    queue = TEST_NODE * QUEUES_PER_NODE + 3;
    edge_profile = '0;
    edge_profile.enable = 1'b1;
    edge_profile.interval.mant = MANT_W'(1);
    edge_profile.interval.expo = EXP_W'(FRAC_W - 1);
    for (int round = 0; round < 4; round++) begin
      plan_op(OP_COMMIT, TARGET_NODE, TEST_NODE, 1'b1, -1);
      plan[$].profile = edge_profile;
      repeat (HOST_GAP) plan_filler(1'b1);
      plan_op(OP_COMMIT, TARGET_QUEUE, queue, 1'b1, -1);
      plan[$].profile = edge_profile;
      repeat (HOST_GAP) plan_filler(1'b1);
      plan_op(OP_COMMIT, TARGET_PORT, 0, 1'b1, -1);
      plan[$].profile = edge_profile;
      repeat (HOST_GAP) plan_filler(1'b1);
      for (int length = 2 * WRITEBACK_DELAY - 1; length <= 2 * PORT_OK_DELAY + 2; length++) begin
        plan_op(OP_DEQUEUE, TARGET_QUEUE, queue, 1'b0, length);
        repeat (PORT_OK_DELAY + 2) plan_filler(1'b1);
      end
    end
  endfunction

  // Random traffic, biased toward a few hot queues on two nodes
  function automatic int hot_queue();
    if ($urandom_range(9, 0) < 7) begin
      return ((($urandom_range(1, 0) == 0) ? TEST_NODE : OTHER_NODE) * QUEUES_PER_NODE) +
          $urandom_range(3, 0);
    end
    return $urandom_range(NUM_QUEUES - 1, 0);
  endfunction

  function automatic void plan_random(int count);
    int last_host;
    last_host = -HOST_GAP;
    for (int step = 0; step < count; step++) begin
      int choice;
      choice = $urandom_range(99, 0);
      if (choice < 8) begin
        plan_bubble();
      end else if (choice < 90 || step - last_host < HOST_GAP) begin
        plan_dequeue(hot_queue());
      end else begin
        target_e target;
        int index;
        target = target_e'($urandom_range(2, 0));
        index  = (target == TARGET_QUEUE) ? hot_queue() : hot_queue() / QUEUES_PER_NODE;
        plan_op(($urandom_range(2, 0) == 0) ? OP_READ : OP_COMMIT, target, index, 1'($urandom()),
                -1);
        last_host = step;
      end
    end
  endfunction

  // OP BUILD
  // Fields an op does not use carry random values, so a unit that reads them fails.
  function automatic op_t op_of(plan_t item, logic [TIME_W-1:0] stamp);
    op_t op;
    op.kind   = item.kind;
    op.target = target_e'($urandom_range(2, 0));
    op.refill = 1'($urandom());
    op.queue  = QUEUE_W'($urandom_range(NUM_QUEUES - 1, 0));
    op.node   = NODE_W'($urandom_range(NUM_NODES - 1, 0));
    op.stamp  = stamp;
    case (item.kind)
      OP_DEQUEUE: begin
        op.queue = QUEUE_W'(item.index);
        op.node  = NODE_W'(item.index / QUEUES_PER_NODE);
      end
      OP_COMMIT, OP_READ: begin
        op.target = item.target;
        op.refill = (item.kind == OP_COMMIT) && item.refill;
        if (item.target == TARGET_QUEUE) op.queue = QUEUE_W'(item.index);
        if (item.target == TARGET_NODE) op.node = NODE_W'(item.index);
      end
      default: ;
    endcase
    return op;
  endfunction

  // Memory read at the S1 edge, before the write-backs of the same edge
  function automatic read_t memory_read(op_t op);
    read_t word;
    word = garbage_read();
    if (op.kind == OP_DEQUEUE) begin
      word.length = length_memory[op.queue];
    end
    if (op.kind == OP_DEQUEUE || (op.kind != OP_BUBBLE && op.target == TARGET_QUEUE)) begin
      word.queue_profile = queue_profile_memory[op.queue];
      word.queue_tat     = queue_tat_memory[op.queue];
    end
    if (op.kind == OP_DEQUEUE || (op.kind != OP_BUBBLE && op.target == TARGET_NODE)) begin
      word.node_profile = node_profile_memory[op.node];
      word.node_tat     = node_tat_memory[op.node];
    end
    return word;
  endfunction

  // CHECKS
  function automatic void check_writeback(logic node_bucket, writeback_t actual);
    string name;
    logic  expected;
    name = node_bucket ? "node" : "queue";
    expected = node_bucket ? node_expect.exists(cycle) : queue_expect.exists(cycle);
    if (expected) begin
      writeback_expect_t entry;
      wide_t tat;
      logic due;
      if (node_bucket) entry = node_expect[cycle];
      else entry = queue_expect[cycle];
      tat = wide_t'(actual.tat);
      due = entry.tat <= wide_t'(time_now) * FRAC_SCALE;
      writebacks_checked++;
      hit(due ? {name, "_due"} : {name, "_in_debt"});
      if (entry.tat == wide_t'(time_now) * FRAC_SCALE) hit({name, "_due_on_the_clock"});
      if (!due && entry.tat <= (wide_t'(time_now) + 1) * FRAC_SCALE)
        hit({name, "_debt_below_one_clock"});
      if (actual.valid !== 1'b1) fail($sformatf("%s write-back missing", name));
      else if (actual.index !== entry.index || actual.dequeue !== entry.dequeue)
        fail($sformatf(
             "%s write-back index %0d dequeue %0d, expected %0d %0d",
             name,
             actual.index,
             actual.dequeue,
             entry.index,
             entry.dequeue
             ));
      else if (tat !== entry.tat)
        fail($sformatf("%s %0d TAT %0d, expected %0d", name, entry.index, tat, entry.tat));
      else if (actual.due !== due || wide_t'(actual.wake) !== wake_of_model(entry.tat))
        fail($sformatf(
             "%s %0d due %0d wake %0d, expected %0d %0d",
             name,
             entry.index,
             actual.due,
             actual.wake,
             due,
             wake_of_model(
                 entry.tat
             )
             ));
      if (node_bucket) node_expect.delete(cycle);
      else queue_expect.delete(cycle);
    end else if (actual.valid !== 1'b0) begin
      fail($sformatf("%s write-back of %0d not expected", name, actual.index));
    end
  endfunction

  function automatic void check_outputs();
    wide_t port_tat;
    logic  port_ok;

    // Dequeue port
    if (dequeue_expect.exists(cycle)) begin
      dequeue_expect_t entry;
      entry = dequeue_expect[cycle];
      dequeues_checked++;
      if (upd_qm_deq_valid !== 1'b1 || upd_qm_deq_queue !== entry.queue ||
          upd_qm_deq_length !== entry.length)
        fail($sformatf(
             "dequeue port %0d %0d %0d, expected queue %0d length %0d",
             upd_qm_deq_valid,
             upd_qm_deq_queue,
             upd_qm_deq_length,
             entry.queue,
             entry.length
             ));
      dequeue_expect.delete(cycle);
    end else if (upd_qm_deq_valid !== 1'b0 || upd_qm_deq_queue !== '0 ||
                 upd_qm_deq_length !== '0) begin
      fail("dequeue port not idle");
    end

    check_writeback(1'b0, upd_queue_wb);
    check_writeback(1'b1, upd_node_wb);

    // Host result
    if (readback_expect.exists(cycle)) begin
      readback_expect_t entry;
      entry = readback_expect[cycle];
      readbacks_checked++;
      if (upd_csr_done !== 1'b1) fail("host op result missing");
      else if (upd_csr_readback.profile !== entry.profile)
        fail($sformatf("readback profile %h, expected %h", upd_csr_readback.profile, entry.profile
             ));
      else if (wide_t'(upd_csr_readback.tat) !== entry.tat)
        fail($sformatf("readback TAT %0d, expected %0d", wide_t'(upd_csr_readback.tat), entry.tat));
      readback_expect.delete(cycle);
    end else if (upd_csr_done !== 1'b0) begin
      fail("host op result not expected");
    end

    // Port ok, after the ops of eight cycles back
    port_tat = 0;
    if (port_after.exists(cycle - PORT_OK_DELAY)) port_tat = port_after[cycle-PORT_OK_DELAY];
    port_ok = port_tat <= wide_t'(time_now) * FRAC_SCALE;
    port_ok_checked++;
    hit(port_ok ? "port_ok_set" : "port_ok_clear");
    if (port_tat == wide_t'(time_now) * FRAC_SCALE) hit("port_ok_on_the_clock");
    if (!port_ok && port_tat <= (wide_t'(time_now) + 1) * FRAC_SCALE)
      hit("port_debt_below_one_clock");
    if (upd_sel_port_ok !== port_ok)
      fail($sformatf("port ok %0d, expected %0d (port TAT %0d)", upd_sel_port_ok, port_ok, port_tat
           ));
  endfunction

  // ONE CLOCK
  task automatic step();
    plan_t   item;
    op_t     op;
    read_t   word;
    recent_t note;

    @(posedge clk);
    #1;
    cycle++;
    time_now  = time_now + 1;

    // Reset and its release
    item.kind = OP_BUBBLE;
    if (reset_left > 0) begin
      if (rst_n) begin
        rst_n = 1'b0;
        model_resync();
        last_host_cycle = -HOST_GAP;
        hit("reset");
      end
      reset_left--;
      release_next = reset_left == 0;
    end else if (release_next) begin
      rst_n = 1'b1;
      time_now = '0;
      release_next = 1'b0;
    end else if (plan.size() != 0) begin
      item = plan.pop_front();
    end

    // S1 op, stamped with the time of its selection cycle
    if (item.kind == OP_DEQUEUE && item.length >= 0)
      length_memory[item.index] = LENGTH_W'(item.length);
    op = op_of(item, time_now - 1);
    if (op.kind inside {OP_COMMIT, OP_READ}) begin
      if (cycle - last_host_cycle < HOST_GAP) fail("plan breaks the host gap");
      last_host_cycle = cycle;
    end

    // The commit profile is held from the slot to the write-back, random elsewhere
    if (op.kind == OP_COMMIT) begin
      commit_profile = item.profile;
      commit_profile_until = cycle + WRITEBACK_DELAY - 1;
    end
    if (cycle <= commit_profile_until) csr_upd_commit_profile = commit_profile;
    else csr_upd_commit_profile = random_profile();

    csr_time = time_now;
    sel_upd_op_s1 = op;
    mem_upd_length_r4 = read_line[READ_DELAY].length;
    mem_upd_queue_profile_r4 = read_line[READ_DELAY].queue_profile;
    mem_upd_queue_tat_r4 = read_line[READ_DELAY].queue_tat;
    mem_upd_node_profile_r4 = read_line[READ_DELAY].node_profile;
    mem_upd_node_tat_r4 = read_line[READ_DELAY].node_tat;

    #1;
    check_outputs();

    // Memory edge: read for S1, then the write-backs and the commit's profile
    word = memory_read(op);
    for (int stage = READ_DELAY; stage > 1; stage--) read_line[stage] = read_line[stage-1];
    read_line[1] = word;
    if (upd_queue_wb.valid) begin
      if (upd_queue_wb.index >= NUM_QUEUES) fail("queue write-back index out of range");
      else queue_tat_memory[upd_queue_wb.index] = upd_queue_wb.tat;
    end
    if (upd_node_wb.valid) begin
      if (upd_node_wb.index >= NUM_NODES) fail("node write-back index out of range");
      else node_tat_memory[upd_node_wb.index] = upd_node_wb.tat;
    end
    if (op.kind == OP_COMMIT && op.target == TARGET_QUEUE)
      queue_profile_memory[op.queue] = commit_profile;
    if (op.kind == OP_COMMIT && op.target == TARGET_NODE)
      node_profile_memory[op.node] = commit_profile;

    // Model, in selection order
    if (rst_n) begin
      if (op.kind != OP_BUBBLE) ops_issued++;
      model_apply(op, cycle - 1, word.length);
      note.cycle  = cycle - 1;
      note.kind   = op.kind;
      note.target = op.target;
      note.queue  = int'(op.queue);
      note.node   = int'(op.node);
      note.refill = op.refill;
      note_distances(note);
    end
  endtask

  task automatic run_plan(longint watchdog);
    while (plan.size() != 0 && cycle < watchdog) step();
    repeat (WRITEBACK_DELAY + PORT_OK_DELAY) step();
  endtask

  // REQUIRED BINS
  task automatic check_coverage();
    string required[$];
    string buckets [3] = '{"queue", "node", "port"};
    required = '{
        "reset",
        "commit_keep",
        "commit_refill",
        "negative_refill",
        "negative_tat",
        "adjusted_length_clamped",
        "tolerance_max",
        "tolerance_zero",
        "adjust_min",
        "adjust_max",
        "length_zero",
        "length_max",
        "port_ok_set",
        "port_ok_clear",
        "queue_due",
        "queue_in_debt",
        "node_due",
        "node_in_debt",
        "queue_due_on_the_clock",
        "queue_debt_below_one_clock",
        "node_due_on_the_clock",
        "node_debt_below_one_clock",
        "port_read_after_reset",
        "port_ok_on_the_clock",
        "port_debt_below_one_clock"
    };
    foreach (buckets[i]) begin
      required.push_back({buckets[i], "_base_taken"});
      required.push_back({buckets[i], "_clamp_taken"});
      required.push_back({buckets[i], "_unshaped"});
      required.push_back({buckets[i], "_top_cost_bit_clamped"});
      for (int distance = 1; distance <= 8; distance++) begin
        string pairs[5] = '{
            "dequeue_after_dequeue",
            "dequeue_after_commit",
            "dequeue_after_refill",
            "refill_after_dequeue",
            "read_after_dequeue"
        };
        foreach (pairs[p])
        required.push_back($sformatf("%s_%s_d%0d", buckets[i], pairs[p], distance));
      end
      required.push_back({buckets[i], "_commit_after_dequeue_d1"});
      required.push_back({buckets[i], "_dequeue_after_read_d1"});
      required.push_back({buckets[i], "_read_after_refill_d8"});
    end
    for (int expo = 0; expo < (1 << EXP_W); expo++) required.push_back($sformatf("expo_%0d", expo));
    foreach (required[i]) begin
      if (!coverage.exists(required[i])) begin
        errors++;
        $error("case never exercised: %s", required[i]);
      end
    end
  endtask

  // MAIN
  initial begin
    int random_ops;
    longint watchdog;

    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 100000;
    errors = 0;
    cycle = 0;
    ops_issued = 0;
    dequeues_checked = 0;
    writebacks_checked = 0;
    readbacks_checked = 0;
    port_ok_checked = 0;
    last_host_cycle = -HOST_GAP;
    commit_profile_until = -1;
    commit_profile = '0;
    release_next = 1'b0;
    case ($urandom_range(
        2, 0
    ))
      0: time_now = TIME_W'($urandom());
      1: time_now = TIME_W'(random_bits(44)) + (TIME_W'(1) << 40);
      default: time_now = (TIME_W'(1) << 61) + TIME_W'(random_bits(48));
    endcase
    watchdog = 4 * longint'(random_ops) + 100000;

    // Random memory contents
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      length_memory[queue] = LENGTH_W'(random_length());
      queue_profile_memory[queue] = random_profile();
      queue_tat_memory[queue] = random_tat();
    end
    for (int node = 0; node < NUM_NODES; node++) begin
      node_profile_memory[node] = random_profile();
      node_tat_memory[node] = random_tat();
    end
    for (int stage = 1; stage <= READ_DELAY; stage++) read_line[stage] = garbage_read();

    // Reset from the first cycle, held for a few clocks
    rst_n = 1'b0;
    csr_time = time_now;
    sel_upd_op_s1 = '0;
    csr_upd_commit_profile = '0;
    {mem_upd_length_r4, mem_upd_queue_profile_r4, mem_upd_queue_tat_r4, mem_upd_node_profile_r4,
     mem_upd_node_tat_r4} = garbage_read();
    model_resync();
    reset_left = 3;

    // Directed cases, after the port's reset state is read
    plan_reset_read();
    plan_pairs();
    run_plan(watchdog);
    plan_bursts();
    run_plan(watchdog);
    plan_corners();
    run_plan(watchdog);
    plan_due_edges();
    run_plan(watchdog);
    plan_largest_cost();
    run_plan(watchdog);

    // Random traffic with a reset in the middle
    plan_random(random_ops / 2);
    run_plan(watchdog);
    reset_left = 2 + $urandom_range(3, 0);
    plan_reset_read();
    plan_random(random_ops / 2);
    run_plan(watchdog);

    if (cycle >= watchdog) begin
      errors++;
      $error("cycle watchdog expired after %0d cycles", cycle);
    end
    if (dequeue_expect.size() != 0 || queue_expect.size() != 0 || node_expect.size() != 0 ||
        readback_expect.size() != 0) begin
      errors++;
      $error("results still expected at the end of the test");
    end
    check_coverage();
    $display("%s%s", $sformatf("jt_shp_upd unit test: %0d ops, %0d cycles, %0d dequeues, ",
                               ops_issued, cycle, dequeues_checked),
             $sformatf("%0d write-backs, %0d host results, %0d port ok checks, %0d errors",
                       writebacks_checked, readbacks_checked, port_ok_checked, errors));
    foreach (coverage[name]) $display("  %s: %0d", name, coverage[name]);
    if (errors != 0) $fatal(1, "jt_shp_upd unit test failed");
    $finish;
  end

endmodule
