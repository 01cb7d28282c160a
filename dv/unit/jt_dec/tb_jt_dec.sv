module tb_jt_dec;
  import jt_pkg::*;
  import jt_dec_model_pkg::*;

  parameter int TIME_W = 32;

  localparam int METERS = 4;
  localparam int FIRST_STAGE = 3;  // the op driven into R3
  localparam int LAST_STAGE = 13;
  localparam int HISTORY = STATE_WINDOW;
  localparam logic [STAMP_W-1:0] TIME_MASK = STAMP_W'((64'd1 << TIME_W) - 1);

  // One op as the surrounding units present it, and what the model expects of it
  typedef struct packed {
    op_t                     op;
    profile_t                read_profile;
    logic [STAMP_W-1:0]      source;
    logic [COST_W-1:0]       cost;
    logic [ADJ_LENGTH_W-1:0] length;
    meter_state_t            base;
    logic                    loop;
    profile_t                old_profile;
    profile_t                new_profile;
    logic                    late;
    logic                    result_valid;
    meter_state_t            result_state;
    profile_t                result_profile;
    color_e                  meter_color;
    logic                    verdict_valid;
    color_e                  verdict_color;
    logic                    verdict_drop;
  } entry_t;

  // Directed op, with an optional new profile and state for its meter set up beforehand
  typedef struct packed {
    op_kind_e            kind;
    int                  meter;
    logic [LENGTH_W-1:0] length;
    color_e              precolor;
    logic                flag;
    logic [STAMP_W-1:0]  time_step;
    logic                setup;
    profile_t            profile;
    profile_t            new_profile;  // commit only
    wide_t               committed;
    wide_t               excess;
  } directive_t;

  // DUT PORTS
  logic                             clk;
  logic                             rst_n;
  logic                             hold;
  op_t                              haz_acc_op_r3;
  logic          [     STAMP_W-1:0] haz_acc_source_r3;
  profile_t                         mem_acc_profile_r3;
  profile_t                         csr_acc_old_profile;
  profile_t                         csr_acc_new_profile;
  logic          [      COST_W-1:0] ing_acc_cost_r4;
  logic          [ADJ_LENGTH_W-1:0] ing_acc_length_r4;
  op_t                              acc_dec_op_r8;
  profile_t                         acc_dec_profile_r8;
  loop_terms_t                      acc_dec_terms_r8;
  logic          [ADJ_LENGTH_W-1:0] acc_dec_length_r8;
  logic                             acc_csr_late;
  meter_state_t                     haz_dec_base_r8;
  logic                             haz_dec_loop_r8;
  result_t                          dec_haz_result_r9;
  result_t                          dec_mem_write_r9;
  result_t                          dec_csr_result_r9;
  profile_t                         dec_csr_profile_r9;
  count_op_t                        dec_cnt_op_r9;
  logic                             dec_down_valid;
  logic          [     COLOR_W-1:0] dec_down_color;
  logic                             dec_down_drop;
  logic          [       TAG_W-1:0] dec_down_tag;

  // TESTBENCH STATE
  entry_t                           pipe                [FIRST_STAGE:LAST_STAGE];
  profile_t                         profiles            [                METERS];
  bucket_state_t                    meters              [                METERS];
  op_t                              recent              [                     $];  // newest first
  directive_t                       directives          [                     $];
  int                               coverage                                             [string];
  logic          [     STAMP_W-1:0] now;
  logic                             hold_taken;
  int                               errors;
  int                               cycles;
  int                               ops_issued;
  int                               verdicts_issued;
  int                               verdicts_dropped;
  int                               verdicts_delivered;
  int                               previous_meter;
  int                               hold_run;
  bit                               reset_done;

  jt_acc #(
      .TIME_W(TIME_W)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (hold),
      .haz_acc_op_r3      (haz_acc_op_r3),
      .haz_acc_source_r3  (haz_acc_source_r3),
      .mem_acc_profile_r3 (mem_acc_profile_r3),
      .csr_acc_old_profile(csr_acc_old_profile),
      .csr_acc_new_profile(csr_acc_new_profile),
      .ing_acc_cost_r4    (ing_acc_cost_r4),
      .ing_acc_length_r4  (ing_acc_length_r4),
      .acc_dec_op_r8      (acc_dec_op_r8),
      .acc_dec_profile_r8 (acc_dec_profile_r8),
      .acc_dec_terms_r8   (acc_dec_terms_r8),
      .acc_dec_length_r8  (acc_dec_length_r8),
      .acc_csr_late       (acc_csr_late)
  );

  jt_dec u_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .hold              (hold),
      .acc_dec_op_r8     (acc_dec_op_r8),
      .acc_dec_profile_r8(acc_dec_profile_r8),
      .acc_dec_terms_r8  (acc_dec_terms_r8),
      .acc_dec_length_r8 (acc_dec_length_r8),
      .haz_dec_base_r8   (haz_dec_base_r8),
      .haz_dec_loop_r8   (haz_dec_loop_r8),
      .dec_haz_result_r9 (dec_haz_result_r9),
      .dec_mem_write_r9  (dec_mem_write_r9),
      .dec_csr_result_r9 (dec_csr_result_r9),
      .dec_csr_profile_r9(dec_csr_profile_r9),
      .dec_cnt_op_r9     (dec_cnt_op_r9),
      .dec_down_valid    (dec_down_valid),
      .dec_down_color    (dec_down_color),
      .dec_down_drop     (dec_down_drop),
      .dec_down_tag      (dec_down_tag)
  );

  initial clk = 1'b0;
  always #2 clk = !clk;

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

  function automatic rate_t random_rate();
    rate_t rate;
    rate.mant = MANT_W'(random_bits(MANT_W));
    rate.expo = EXP_W'($urandom_range(31, 0));
    if ($urandom_range(19, 0) == 0) rate.mant = '0;
    if ($urandom_range(19, 0) == 0) rate.mant = '1;
    return rate;
  endfunction

  function automatic logic [BURST_W-1:0] random_burst();
    case ($urandom_range(
        19, 0
    ))
      0: return '0;
      1: return '1;
      default: return BURST_W'(random_bits(BURST_W));
    endcase
  endfunction

  function automatic profile_t random_profile();
    profile_t profile;
    profile.mode          = mode_e'($urandom_range(2, 0));
    profile.couple        = 1'($urandom());
    profile.color_aware   = 1'($urandom());
    profile.packet_mode   = ($urandom_range(4, 0) == 0);
    profile.action_green  = action_e'($urandom_range(2, 0));
    profile.action_yellow = action_e'($urandom_range(2, 0));
    profile.action_red    = action_e'($urandom_range(2, 0));
    profile.length_adjust = ADJUST_W'($urandom());
    profile.cir           = random_rate();
    profile.eir           = random_rate();
    profile.cbs           = random_burst();
    profile.ebs           = random_burst();
    return profile;
  endfunction

  function automatic wide_t random_fill(logic [BURST_W-1:0] burst);
    case ($urandom_range(
        3, 0
    ))
      0: return '0;
      1: return cap_of(burst);
      default: return cap_of(burst) - (wide_t'(random64()) % (cap_of(burst) + 1));
    endcase
  endfunction

  function automatic logic [LENGTH_W-1:0] random_length();
    case ($urandom_range(
        19, 0
    ))
      0, 1: return LENGTH_W'($urandom_range(40, 0));
      2: return '1;
      3: return LENGTH_W'($urandom());
      4, 5: return LENGTH_W'($urandom_range(9216, 1519));
      default: return LENGTH_W'($urandom_range(1518, 64));
    endcase
  endfunction

  // Random garbage for every field a unit must not use
  function automatic profile_t garbage_profile();
    profile_t profile;
    profile = random_profile();
    profile.mode = mode_e'($urandom_range(3, 0));
    return profile;
  endfunction

  function automatic meter_state_t garbage_state();
    meter_state_t state;
    state.committed = BUCKET_W'(random64());
    state.excess = BUCKET_W'(random64());
    state.stamp = STAMP_W'($urandom());
    return state;
  endfunction

  // COVERAGE TALLY
  function automatic void hit(string name);
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  function automatic string mode_name(mode_e mode);
    case (mode)
      MODE_SRTCM: return "srtcm";
      MODE_TRTCM: return "trtcm";
      default: return "rfc4115";
    endcase
  endfunction

  function automatic string color_name(color_e color);
    case (color)
      COLOR_GREEN: return "green";
      COLOR_YELLOW: return "yellow";
      default: return "red";
    endcase
  endfunction

  function automatic void tally_accrual(profile_t profile, trace_t trace, string prefix);
    if (trace.committed_credit == CREDIT_LIMIT || trace.excess_credit == CREDIT_LIMIT)
      hit({prefix, "saturated_credit"});
    if (profile.mode == MODE_RFC4115 && trace.overflow != 0)
      hit(profile.couple ? "rfc4115_overflow_coupled" : "rfc4115_overflow_uncoupled");
    if (profile.mode == MODE_SRTCM && trace.overflow != 0) hit("srtcm_overflow");
  endfunction

  // MODEL STEP
  // Applies one op to the model, in the order taken, and fills in what the DUT must produce.
  function automatic entry_t make_entry(op_t op, directive_t directive, logic use_directive);
    entry_t entry;
    trace_t trace;
    int     meter;
    int     distance;

    meter = int'(op.meter) % METERS;
    entry.op = op;
    entry.read_profile = garbage_profile();
    entry.source = STAMP_W'($urandom()) & TIME_MASK;
    entry.cost = COST_W'(random64());
    entry.length = ADJ_LENGTH_W'($urandom());
    entry.base = garbage_state();
    entry.loop = 1'b0;
    entry.old_profile = garbage_profile();
    entry.new_profile = garbage_profile();
    entry.late = 1'b0;
    entry.result_valid = is_state_op(op.kind);
    entry.result_state = garbage_state();
    entry.result_profile = garbage_profile();
    entry.meter_color = COLOR_GREEN;
    entry.verdict_valid = 1'b0;
    entry.verdict_color = COLOR_GREEN;
    entry.verdict_drop = 1'b0;

    if (is_state_op(op.kind)) begin
      entry.source = meters[meter].stamp;
      entry.late   = elapsed_of(op.stamp, meters[meter].stamp, TIME_W) >= (64'd1 << (TIME_W - 1));
      if (entry.late) hit("late");

      // Base from the nearest older state op of the meter, or from memory
      distance = 0;
      foreach (recent[i]) begin
        if (distance == 0 && is_state_op(recent[i].kind) && recent[i].meter == op.meter) begin
          distance = i + 1;
        end
      end
      if (distance == 1) begin
        entry.loop = 1'b1;
        hit("base_loop");
      end else begin
        entry.base.committed = BUCKET_W'(meters[meter].committed);
        entry.base.excess = BUCKET_W'(meters[meter].excess);
        entry.base.stamp = meters[meter].stamp;
        hit((distance == 0) ? "base_memory" : "base_forwarded");
      end
    end

    case (op.kind)
      OP_PACKET: begin
        wide_t cost;
        color_e meter_color;
        profile_t profile;
        bucket_state_t accrued;

        profile = profiles[meter];
        entry.read_profile = profile;
        entry.result_profile = profile;
        entry.length = adjusted_length_of(op.length, profile);
        cost = cost_of(entry.length, profile);
        entry.cost = COST_W'(cost);

        accrue(meters[meter], profile, op.stamp, TIME_W, trace);
        accrued = meters[meter];
        meter_color = decide(meters[meter], profile, op.precolor, cost, trace);
        entry.meter_color = meter_color;
        entry.result_state.committed = BUCKET_W'(meters[meter].committed);
        entry.result_state.excess = BUCKET_W'(meters[meter].excess);
        entry.result_state.stamp = op.stamp;
        entry.verdict_valid = 1'b1;
        act(profile, meter_color, op.precolor, entry.verdict_color, entry.verdict_drop);

        tally_accrual(profile, trace, "packet_");
        hit({mode_name(profile.mode), "_", color_name(meter_color)});
        if (!profile.color_aware) hit("color_blind");
        else hit({"color_aware_pre_", color_name(op.precolor)});
        if (cost == 0) hit("zero_cost");
        if (cost > cap_of(profile.cbs) && cost > cap_of(profile.ebs)) begin
          hit("cost_above_caps");
          if (accrued.committed == cap_of(profile.cbs) && accrued.excess == cap_of(profile.ebs))
            hit("cost_above_full_caps");
        end
        hit({
            "committed_",
            trace.committed_capped ? "capped_" : "open_",
            trace.committed_holds ? "fits" : "short"
            });
        hit({
            "excess_",
            trace.excess_capped ? "capped_" : "open_",
            trace.excess_holds ? "fits" : "short"
            });
        case (meter_color)
          COLOR_GREEN: hit({"action_", profile.action_green.name()});
          COLOR_YELLOW: hit({"action_", profile.action_yellow.name()});
          default: hit({"action_", profile.action_red.name()});
        endcase
      end

      OP_SWEEP, OP_SNAPSHOT: begin
        entry.read_profile   = profiles[meter];
        entry.result_profile = profiles[meter];
        accrue(meters[meter], profiles[meter], op.stamp, TIME_W, trace);
        entry.result_state.committed = BUCKET_W'(meters[meter].committed);
        entry.result_state.excess = BUCKET_W'(meters[meter].excess);
        entry.result_state.stamp = op.stamp;
        tally_accrual(profiles[meter], trace, "sweep_");
        hit((op.kind == OP_SWEEP) ? "sweep" : "snapshot");
      end

      OP_COMMIT: begin
        bucket_state_t accrued;
        profile_t new_profile;

        new_profile = use_directive ? directive.new_profile : random_profile();
        entry.old_profile = profiles[meter];
        entry.new_profile = new_profile;
        entry.result_profile = new_profile;
        accrued = meters[meter];
        accrue(accrued, profiles[meter], op.stamp, TIME_W, trace);
        commit(meters[meter], profiles[meter], new_profile, op.flag, op.stamp, TIME_W, trace);
        profiles[meter] = new_profile;
        entry.result_state.committed = BUCKET_W'(meters[meter].committed);
        entry.result_state.excess = BUCKET_W'(meters[meter].excess);
        entry.result_state.stamp = op.stamp;
        tally_accrual(entry.old_profile, trace, "commit_");
        if (entry.old_profile.mode == MODE_RFC4115 && entry.old_profile.couple &&
            trace.overflow != 0 && trace.excess_accrued - trace.overflow < cap_of(
                new_profile.ebs
            ) && meters[meter].excess == cap_of(
                new_profile.ebs
            ))
          hit("commit_coupled_clamp");
        if (op.flag) hit("commit_init");
        else if (accrued.committed != meters[meter].committed ||
                 accrued.excess != meters[meter].excess)
          hit("commit_clamp");
        else hit("commit_keep");
      end

      OP_PASS: begin
        entry.verdict_valid = 1'b1;
        entry.verdict_color = op.flag ? COLOR_RED : delivered(op.precolor);
        hit(op.flag ? "pass_out_of_range" : "pass_disabled");
      end

      OP_COUNT: hit("count");
      default:  hit("bubble");
    endcase

    recent.push_front(op);
    if (recent.size() > HISTORY) recent.pop_back();
    return entry;
  endfunction

  // OP CHOICE
  function automatic logic commit_in_flight();
    for (int stage = FIRST_STAGE; stage <= LAST_STAGE; stage++) begin
      if (pipe[stage].op.kind == OP_COMMIT) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic entry_t next_entry();
    op_t op;
    directive_t directive;
    logic use_directive;
    int roll;

    op = '0;
    op.tag = TAG_W'($urandom());
    op.length = random_length();
    op.precolor = color_e'($urandom_range(2, 0));
    op.flag = 1'($urandom());
    use_directive = 1'b0;

    // A commit waits until the one ahead has left R9, as the host side guarantees.
    if (directives.size() != 0 && !(directives[0].kind == OP_COMMIT && commit_in_flight())) begin
      directive = directives.pop_front();
      use_directive = 1'b1;
      now = (now + directive.time_step) & TIME_MASK;
      if (directive.setup) begin
        profiles[directive.meter] = directive.profile;
        meters[directive.meter].committed = directive.committed;
        meters[directive.meter].excess = directive.excess;
        meters[directive.meter].stamp = now;
      end
      op.kind = directive.kind;
      op.meter = INDEX_W'(directive.meter);
      op.length = directive.length;
      op.precolor = directive.precolor;
      op.flag = directive.flag;
    end else if (directives.size() != 0) begin
      op.kind = OP_BUBBLE;
    end else begin
      roll = $urandom_range(99, 0);
      if (roll < 60) op.kind = OP_PACKET;
      else if (roll < 67) op.kind = OP_PASS;
      else if (roll < 75) op.kind = OP_SWEEP;
      else if (roll < 80) op.kind = OP_SNAPSHOT;
      else if (roll < 84) op.kind = commit_in_flight() ? OP_PACKET : OP_COMMIT;
      else if (roll < 89) op.kind = OP_COUNT;
      else op.kind = OP_BUBBLE;
      if ($urandom_range(1, 0) == 0) op.meter = INDEX_W'(previous_meter);
      else op.meter = INDEX_W'($urandom_range(METERS - 1, 0));
      if ($urandom_range(499, 0) == 0) now = (now + STAMP_W'(random_bits(TIME_W))) & TIME_MASK;
    end

    op.stamp = now;
    previous_meter = int'(op.meter) % METERS;
    ops_issued++;
    if (op.kind inside {OP_PACKET, OP_PASS}) verdicts_issued++;
    return make_entry(op, directive, use_directive);
  endfunction

  // DIRECTED CASES
  function automatic directive_t blank_directive(op_kind_e kind, int meter);
    directive_t directive;
    directive = '0;
    directive.kind = kind;
    directive.meter = meter;
    directive.length = 14'd100;
    directive.precolor = COLOR_GREEN;
    directive.flag = 1'b0;
    directive.time_step = 1;
    directive.setup = 1'b0;
    directive.profile = '0;
    directive.new_profile = '0;
    directive.committed = '0;
    directive.excess = '0;
    return directive;
  endfunction

  function automatic profile_t plain_profile(mode_e mode, logic [BURST_W-1:0] cbs,
                                             logic [BURST_W-1:0] ebs);
    profile_t profile;
    profile = '0;
    profile.mode = mode;
    profile.action_green = ACTION_REMARK;
    profile.action_yellow = ACTION_REMARK;
    profile.action_red = ACTION_DROP;
    profile.cbs = cbs;
    profile.ebs = ebs;
    return profile;
  endfunction

  task automatic add_setup(int meter, profile_t profile, wide_t committed, wide_t excess);
    directive_t directive;
    // A bubble first, so the next op of the meter never takes the loop with stale R9 buckets.
    directive = blank_directive(OP_BUBBLE, meter);
    directive.setup = 1'b1;
    directive.profile = profile;
    directive.committed = committed;
    directive.excess = excess;
    directives.push_back(directive);
  endtask

  task automatic add_op(op_kind_e kind, int meter, logic [LENGTH_W-1:0] length, color_e precolor,
                        logic flag, logic [STAMP_W-1:0] time_step);
    directive_t directive;
    directive = blank_directive(kind, meter);
    directive.length = length;
    directive.precolor = precolor;
    directive.flag = flag;
    directive.time_step = time_step;
    directives.push_back(directive);
  endtask

  task automatic add_commit(int meter, profile_t new_profile, logic init);
    directive_t directive;
    directive = blank_directive(OP_COMMIT, meter);
    directive.flag = init;
    directive.new_profile = new_profile;
    directives.push_back(directive);
  endtask

  task automatic plan_directed();
    profile_t profile;
    profile_t new_profile;

    // Zero cost is green from an empty bucket
    profile = plain_profile(MODE_SRTCM, 24'd0, 24'd0);
    profile.length_adjust = -6'sd32;
    add_setup(0, profile, 0, 0);
    add_op(OP_PACKET, 0, 14'd0, COLOR_GREEN, 1'b0, 1);
    add_op(OP_PACKET, 0, 14'd32, COLOR_GREEN, 1'b0, 1);
    add_op(OP_PACKET, 0, 14'd33, COLOR_GREEN, 1'b0, 1);

    // Cost above both caps stays red and leaves the buckets full, in every mode
    for (int mode = 0; mode < 3; mode++) begin
      profile = plain_profile(mode_e'(mode), 24'd64, 24'd64);
      profile.cir = '{mant: 18'h3ffff, expo: 5'd20};
      profile.eir = '{mant: 18'h3ffff, expo: 5'd20};
      add_setup(1, profile, cap_of(24'd64), cap_of(24'd64));
      add_op(OP_PACKET, 1, 14'h3fff, COLOR_GREEN, 1'b0, 1);
      add_op(OP_PACKET, 1, 14'h3fff, COLOR_GREEN, 1'b0, 1);
      add_op(OP_PACKET, 1, 14'd64, COLOR_GREEN, 1'b0, 1);
    end

    // Saturated credits after a long idle time
    profile = plain_profile(MODE_RFC4115, 24'hffffff, 24'hffffff);
    profile.couple = 1'b1;
    profile.cir = '{mant: 18'h3ffff, expo: 5'd31};
    profile.eir = '{mant: 18'h3ffff, expo: 5'd31};
    add_setup(2, profile, 0, 0);
    add_op(OP_PACKET, 2, 14'd1500, COLOR_GREEN, 1'b0, STAMP_W'((64'd1 << (TIME_W - 1)) - 1));
    add_op(OP_SWEEP, 2, 14'd0, COLOR_GREEN, 1'b0, STAMP_W'((64'd1 << (TIME_W - 2))));
    for (int i = 0; i < 16; i++) begin
      add_op(OP_SNAPSHOT, 2, 14'd0, COLOR_GREEN, 1'b0, STAMP_W'((64'd1 << (TIME_W - 1)) + i));
    end

    // Same meter every op, draining the committed bucket into yellow and red
    for (int mode = 0; mode < 3; mode++) begin
      profile = plain_profile(mode_e'(mode), 24'd3000, 24'd2000);
      profile.couple = 1'b1;
      profile.cir = '{mant: 18'd1000, expo: 5'd20};
      profile.eir = '{mant: 18'd1000, expo: 5'd18};
      add_setup(3, profile, cap_of(24'd3000), cap_of(24'd2000));
      for (int i = 0; i < 12; i++) add_op(OP_PACKET, 3, 14'd700, COLOR_GREEN, 1'b0, 1);
    end

    // Color-aware with every pre-color in every mode, buckets full
    for (int mode = 0; mode < 3; mode++) begin
      profile = plain_profile(mode_e'(mode), 24'd5000, 24'd5000);
      profile.color_aware = 1'b1;
      add_setup(0, profile, cap_of(24'd5000), cap_of(24'd5000));
      for (int pre = 0; pre < 3; pre++) add_op(OP_PACKET, 0, 14'd100, color_e'(pre), 1'b0, 1);
      add_setup(0, profile, 0, cap_of(24'd5000));
      for (int pre = 0; pre < 3; pre++) add_op(OP_PACKET, 0, 14'd100, color_e'(pre), 1'b0, 1);
    end

    // Coupling on and off with the committed bucket overflowing
    for (int couple = 0; couple < 2; couple++) begin
      profile = plain_profile(MODE_RFC4115, 24'd1000, 24'd100000);
      profile.couple = 1'(couple);
      profile.cir = '{mant: 18'd1 << 10, expo: 5'd30};
      profile.eir = '{mant: 18'd1, expo: 5'd0};
      add_setup(1, profile, cap_of(24'd900), 0);
      add_op(OP_SWEEP, 1, 14'd0, COLOR_GREEN, 1'b0, 1);
      add_op(OP_PACKET, 1, 14'd200, COLOR_YELLOW, 1'b0, 1);
    end

    // Commits: clamp below the accrual, keep under larger caps, init, with packets close behind
    profile = plain_profile(MODE_RFC4115, 24'd50000, 24'd40000);
    profile.couple = 1'b1;
    profile.cir = '{mant: 18'd5000, expo: 5'd24};
    profile.eir = '{mant: 18'd3000, expo: 5'd24};
    add_setup(2, profile, cap_of(24'd50000), cap_of(24'd10000));
    new_profile = plain_profile(MODE_TRTCM, 24'd20000, 24'd30000);
    new_profile.cir = '{mant: 18'd7, expo: 5'd30};
    new_profile.eir = '{mant: 18'd9, expo: 5'd30};
    add_op(OP_PACKET, 2, 14'd1000, COLOR_GREEN, 1'b0, 1);
    add_commit(2, new_profile, 1'b0);
    add_op(OP_PACKET, 2, 14'd1000, COLOR_GREEN, 1'b0, 1);
    add_op(OP_PACKET, 2, 14'd1000, COLOR_GREEN, 1'b0, 1);
    new_profile.cbs = 24'd900000;
    new_profile.ebs = 24'd800000;
    add_commit(2, new_profile, 1'b0);
    add_op(OP_PACKET, 2, 14'd1000, COLOR_GREEN, 1'b0, 1);
    new_profile.mode = MODE_SRTCM;
    add_commit(2, new_profile, 1'b1);
    add_op(OP_PACKET, 2, 14'd1000, COLOR_GREEN, 1'b0, 1);
    add_op(OP_BUBBLE, 2, 14'd0, COLOR_GREEN, 1'b0, 1);
    add_op(OP_PACKET, 2, 14'd1000, COLOR_GREEN, 1'b0, 1);

    // Commit whose coupled overflow carries the excess bucket past its new cap
    profile = plain_profile(MODE_RFC4115, 24'd1000, 24'd100000);
    profile.couple = 1'b1;
    profile.cir = '{mant: 18'd1 << 10, expo: 5'd30};
    add_setup(3, profile, cap_of(24'd1000), cap_of(24'd50000));
    new_profile = profile;
    new_profile.ebs = 24'd60000;
    add_op(OP_BUBBLE, 3, 14'd0, COLOR_GREEN, 1'b0, 1000);
    add_commit(3, new_profile, 1'b0);
    add_op(OP_PACKET, 3, 14'd1000, COLOR_GREEN, 1'b0, 1);

    // Pass ops with and without the out-of-range flag
    add_op(OP_PASS, 3, 14'd64, COLOR_YELLOW, 1'b0, 1);
    add_op(OP_PASS, 3, 14'd64, COLOR_GREEN, 1'b1, 1);
    add_op(OP_COUNT, 3, 14'd64, COLOR_GREEN, 1'b1, 1);
  endtask

  // CHECKS
  task automatic expect_equal(string what, logic [1023:0] actual, logic [1023:0] expected);
    if (actual !== expected) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s is %0h, expected %0h", cycles, what, actual, expected);
      end
    end
  endtask

  task automatic check_outputs();
    entry_t entry;
    logic   clear;

    // R9
    entry = pipe[9];
    expect_equal("result valid", 1024'(dec_haz_result_r9.valid), 1024'(entry.result_valid));
    expect_equal("result op", 1024'(dec_haz_result_r9.op), 1024'(entry.op));
    expect_equal("write copy valid", 1024'(dec_mem_write_r9.valid), 1024'(entry.result_valid));
    expect_equal("write copy op", 1024'(dec_mem_write_r9.op), 1024'(entry.op));
    expect_equal("host copy op", 1024'(dec_csr_result_r9.op), 1024'(entry.op));
    if (entry.result_valid) begin
      expect_equal($sformatf("committed bucket of %s", entry.op.kind.name()),
                   1024'(dec_haz_result_r9.state.committed), 1024'(entry.result_state.committed));
      expect_equal($sformatf("excess bucket of %s", entry.op.kind.name()),
                   1024'(dec_haz_result_r9.state.excess), 1024'(entry.result_state.excess));
      expect_equal("update time", 1024'(dec_haz_result_r9.state.stamp),
                   1024'(entry.result_state.stamp));
      expect_equal("write copy state", 1024'(dec_mem_write_r9.state), 1024'(entry.result_state));
      expect_equal("host copy state", 1024'(dec_csr_result_r9.state), 1024'(entry.result_state));
      expect_equal("profile in force", 1024'(dec_csr_profile_r9), 1024'(entry.result_profile));
    end
    clear = entry.op.kind == OP_COUNT && entry.op.flag;
    expect_equal("count kind", 1024'(dec_cnt_op_r9.kind), 1024'(entry.op.kind));
    expect_equal("count meter", 1024'(dec_cnt_op_r9.meter), 1024'(entry.op.meter));
    if (is_count_op(entry.op.kind)) begin
      expect_equal("count length", 1024'(dec_cnt_op_r9.adjusted_length), 1024'(entry.length));
    end
    expect_equal("count clear", 1024'(dec_cnt_op_r9.clear), 1024'(clear));
    if (entry.op.kind == OP_PACKET) begin
      expect_equal("meter color", 1024'(dec_cnt_op_r9.color), 1024'(entry.meter_color));
    end

    // R13
    entry = pipe[LAST_STAGE];
    expect_equal("verdict valid", 1024'(dec_down_valid), 1024'(entry.verdict_valid));
    if (entry.verdict_valid) begin
      expect_equal("verdict color", 1024'(dec_down_color), 1024'(entry.verdict_color));
      expect_equal("verdict drop", 1024'(dec_down_drop), 1024'(entry.verdict_drop));
      expect_equal("verdict tag", 1024'(dec_down_tag), 1024'(entry.op.tag));
    end else begin
      expect_equal("idle verdict", 1024'({dec_down_color, dec_down_drop, dec_down_tag}), '0);
    end
  endtask

  // DRIVE
  task automatic drive_inputs();
    entry_t commit_entry;
    logic   commit_found;

    haz_acc_op_r3 = pipe[FIRST_STAGE].op;
    haz_acc_source_r3 = pipe[FIRST_STAGE].source;
    mem_acc_profile_r3 = pipe[FIRST_STAGE].read_profile;
    ing_acc_cost_r4 = pipe[4].cost;
    ing_acc_length_r4 = pipe[4].length;
    haz_dec_loop_r8 = pipe[8].loop;
    haz_dec_base_r8 = pipe[8].base;

    // The host side holds both profiles while its commit is in flight, and changes them otherwise.
    commit_found = 1'b0;
    for (int stage = FIRST_STAGE; stage <= 9; stage++) begin
      if (pipe[stage].op.kind == OP_COMMIT) begin
        commit_entry = pipe[stage];
        commit_found = 1'b1;
      end
    end
    if (commit_found) begin
      csr_acc_old_profile = commit_entry.old_profile;
      csr_acc_new_profile = commit_entry.new_profile;
    end else if ($urandom_range(3, 0) == 0) begin
      csr_acc_old_profile = garbage_profile();
      csr_acc_new_profile = garbage_profile();
    end
  endtask

  function automatic entry_t bubble_entry();
    entry_t entry;
    entry = '0;
    return entry;
  endfunction

  task automatic clear_pipe();
    for (int stage = FIRST_STAGE; stage <= LAST_STAGE; stage++) pipe[stage] = bubble_entry();
    recent.delete();
  endtask

  function automatic logic choose_hold();
    if (hold_run > 0) begin
      hold_run--;
      return 1'b1;
    end
    case ($urandom_range(
        19, 0
    ))
      0: begin
        hold_run = $urandom_range(6, 1);
        return 1'b1;
      end
      1, 2, 3: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // One clock: shift the shadow pipeline, check, choose and drive the next cycle
  task automatic step(logic allow_new, logic allow_hold);
    @(posedge clk);
    #1;
    cycles++;
    if (!hold_taken) begin
      for (int stage = LAST_STAGE; stage > FIRST_STAGE; stage--) pipe[stage] = pipe[stage-1];
      pipe[FIRST_STAGE] = allow_new ? next_entry() : bubble_entry();
      if (!allow_new) pipe[FIRST_STAGE].op.stamp = now;
    end
    check_outputs();

    now  = (now + 1) & TIME_MASK;
    hold = allow_hold ? choose_hold() : 1'b0;
    if (hold) hit("hold");
    hold_taken = hold;
    drive_inputs();
    if (dec_down_valid && !hold) verdicts_delivered++;

    #1;
    expect_equal("late pulse", 1024'(acc_csr_late), 1024'(!hold && pipe[4].late));
    if (hold && pipe[4].late) hit("late_held");
  endtask

  // Ops in flight are dropped, and so is a verdict on the ports that the hold kept back.
  task automatic apply_reset();
    for (int stage = FIRST_STAGE; stage < LAST_STAGE; stage++) begin
      if (pipe[stage].verdict_valid) verdicts_dropped++;
    end
    if (hold && pipe[LAST_STAGE].verdict_valid) verdicts_dropped++;
    rst_n = 1'b0;
    hold  = 1'b0;
    clear_pipe();
    drive_inputs();
    repeat (3) @(posedge clk);
    #1;
    check_outputs();
    rst_n = 1'b1;
    hold_taken = 1'b0;
  endtask

  // REQUIRED BINS
  task automatic check_coverage();
    string required[$];
    required = '{
        "srtcm_green",
        "srtcm_yellow",
        "srtcm_red",
        "trtcm_green",
        "trtcm_yellow",
        "trtcm_red",
        "rfc4115_green",
        "rfc4115_yellow",
        "rfc4115_red",
        "color_blind",
        "color_aware_pre_green",
        "color_aware_pre_yellow",
        "color_aware_pre_red",
        "rfc4115_overflow_coupled",
        "rfc4115_overflow_uncoupled",
        "srtcm_overflow",
        "commit_init",
        "commit_clamp",
        "commit_keep",
        "commit_coupled_clamp",
        "committed_capped_fits",
        "committed_capped_short",
        "committed_open_fits",
        "committed_open_short",
        "excess_capped_fits",
        "excess_capped_short",
        "excess_open_fits",
        "excess_open_short",
        "base_loop",
        "base_forwarded",
        "base_memory",
        "zero_cost",
        "cost_above_caps",
        "cost_above_full_caps",
        "packet_saturated_credit",
        "sweep_saturated_credit",
        "action_ACTION_PASS",
        "action_ACTION_REMARK",
        "action_ACTION_DROP",
        "pass_disabled",
        "pass_out_of_range",
        "sweep",
        "snapshot",
        "count",
        "bubble",
        "late",
        "late_held",
        "hold"
    };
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
    int watchdog;

    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 20000;
    errors = 0;
    cycles = 0;
    ops_issued = 0;
    verdicts_issued = 0;
    verdicts_dropped = 0;
    verdicts_delivered = 0;
    previous_meter = 0;
    hold_run = 0;
    now = STAMP_W'($urandom()) & TIME_MASK;
    watchdog = 8 * random_ops + 20000;

    for (int meter = 0; meter < METERS; meter++) begin
      profiles[meter] = random_profile();
      meters[meter].committed = random_fill(profiles[meter].cbs);
      meters[meter].excess = random_fill(profiles[meter].ebs);
      meters[meter].stamp = now;
    end
    csr_acc_old_profile = garbage_profile();
    csr_acc_new_profile = garbage_profile();

    // The expected pipeline starts empty, so the first reset drops nothing.
    clear_pipe();
    apply_reset();

    // Directed cases
    plan_directed();
    while (directives.size() != 0 && cycles < watchdog) step(1'b1, 1'b1);

    // Random traffic, with one reset in the middle
    while (ops_issued < random_ops && cycles < watchdog) begin
      step(1'b1, 1'b1);
      if (!reset_done && ops_issued == random_ops / 2) begin
        reset_done = 1'b1;
        apply_reset();
      end
    end

    // Drain
    repeat (LAST_STAGE + 2) step(1'b0, 1'b0);

    if (cycles >= watchdog) begin
      errors++;
      $error("cycle watchdog expired after %0d cycles", cycles);
    end
    if (verdicts_delivered != verdicts_issued - verdicts_dropped) begin
      errors++;
      $error("%0d verdicts delivered, expected %0d issued less %0d dropped by reset",
             verdicts_delivered, verdicts_issued, verdicts_dropped);
    end
    check_coverage();
    $display(
        "jt_dec unit test: %0d ops, %0d cycles, %0d verdicts, %0d dropped by reset, %0d errors",
        ops_issued, cycles, verdicts_delivered, verdicts_dropped, errors);
    foreach (coverage[name]) $display("  %s: %0d", name, coverage[name]);
    if (errors != 0) $fatal(1, "jt_dec unit test failed");
    $finish;
  end

endmodule
