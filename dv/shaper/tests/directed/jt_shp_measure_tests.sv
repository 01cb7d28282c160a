// Tests that measure the shaper against its targets, each printing its figures on lines that
// begin with "figure:".

// RATE ACCURACY
// One queue, one node of 16 queues or the port, saturated with 64 to 9,216-byte frames at one of
// 16 rates spaced logarithmically from 8 kb/s to 200 Gb/s at 333 MHz (+RATE=0..15). Passed bytes
// must lie within B + R t plus one frame (eight for a node or the port) and above R t less one
// frame, and the TAT read at the end must equal the exact sum of the debits.
class jt_shp_accuracy_test extends jt_shp_directed_base;
  int level;  // target of the shaped bucket

  function new(jt_shp_env env, int level);
    super.new(env);
    this.level = level;
  endfunction

  // Size of a TAT difference in 2^-24 clocks, held below 2^62 so that it fits a figure. An unknown
  // difference counts as the largest.
  static function longint magnitude(jt_shp_tat_t value);
    jt_shp_tat_t limit = jt_shp_tat_t'(1) <<< 62;
    if ($isunknown(value)) return longint'(limit);
    if (value < 0) value = -value;
    return longint'((value > limit) ? limit : value);
  endfunction

  static function real rate_bits(int index);
    return 8.0e3 * ((200.0e9 / 8.0e3) ** (index / 15.0));
  endfunction

  virtual task run();
    int rate_index = plusarg("RATE", 0);
    longint cycles = plusarg("CYCLES", 2000000);
    real bytes_per_clock = rate_bits(rate_index) / 8.0 / 333.0e6;
    real interval = 1.0 / bytes_per_clock;
    longint tolerance;
    jt_shp_profile_s profile;
    jt_shp_bucket bucket;
    longint slot;
    longint start_time;
    longint end_time;
    longint frames = (level == JT_SHP_TARGET_QUEUE) ? 1 : 8;
    longint queues[$];
    jt_shp_tat_t passed;
    jt_shp_tat_t window;
    jt_shp_tat_t frame;
    jt_shp_tat_t burst;
    jt_shp_tat_t upper;
    jt_shp_tat_t lower;
    jt_shp_tat_t seen;
    bit [4:0] flags;
    longint bytes;
    longint run_start;

    bring_up_open();
    keep_log = 1;
    tolerance = max_of(longint'(2.0 * 9216.0 * interval),
                       2 * (queue_lateness + node_lateness + selection_bound + 16));
    profile = shaped(interval, tolerance);
    case (level)
      JT_SHP_TARGET_QUEUE: queues.push_back(0);
      JT_SHP_TARGET_NODE: for (int queue = 0; queue < 16; queue++) queues.push_back(queue);
      default:
      for (int queue = 0; queue < 32 && queue < num_queues; queue++) queues.push_back(queue);
    endcase
    for (int queue = 0; queue < num_queues; queue++)
    if (level != JT_SHP_TARGET_QUEUE || queue != 0)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    commit_tracked(level, 0, profile, 1, slot);
    bucket = bucket_of(level, 0);

    start_time = time_of(slot);
    $display("%s: %s at %e b/s, %f clocks a byte, M %0d E %0d (%f), tolerance %0d clocks",
             env.test_name, jt_shp_target_name(level), rate_bits(rate_index), interval,
             profile.mant, profile.expo, bucket.interval(), tolerance);

    // SATURATED RUN
    run_start = env.cycle();
    foreach (queues[position]) backlog(int'(queues[position]), 8);
    while (env.cycle() < run_start + cycles) begin
      env.wait_cycles(int'((run_start + cycles - env.cycle() > 100000) ? 100000 :
                           run_start + cycles - env.cycle()));
      replay_plain(0, WAIT_NONE, "accuracy");
      if (replay_index > 10000) begin
        selections = selections[replay_index:$];
        replay_index = 0;
      end
    end
    env.pause_force = 1;
    end_time = time_of(env.cycle());
    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, "accuracy");
    foreach (refilled[queue]) stop_backlog(queue);
    bytes = longint'(bucket.bytes);

    // BOUNDS IN 2^-24 CLOCKS
    passed = 0;
    for (longint step = 0; step < bytes; step += 1 << 20)
      passed += bucket.cost(int'((bytes - step > (1 << 20)) ? (1 << 20) : bytes - step), 0);
    window = jt_shp_bucket::clocks(end_time - start_time);
    frame = bucket.cost(9216, 0);
    burst = jt_shp_bucket::clocks(tolerance);
    upper = burst + window + frames * frame;
    lower = window - frame;
    $display("%s: %0d bytes in %0d packets over %0d clocks, R t = %0d bytes", env.test_name,
             bytes, bucket.packets, end_time - start_time, longint'(real'(end_time - start_time) /
                                                                    bucket.interval()));
    check(!$isunknown({passed, upper, lower}), "byte bounds unknown");
    figure("bytes_over_upper_bound", longint'((passed - upper) / bucket.cost(1, 0)), 0);
    figure("bytes_over_lower_bound", longint'((passed - lower) / bucket.cost(1, 0)), 0, 1);

    // EXACT TAT
    // From the first debit that left the bucket in debt, no credit may be lost to the floor, and
    // the TAT read back must have moved by exactly the sum of the debits since.
    read_tat(level, 0, seen, flags);
    figure("tat_own_difference_units", magnitude(seen - bucket.tat), 0);
    if (seen !== bucket.tat)
      $display("%s: TAT read %s, own bucket %s", env.test_name, jt_shp_tat_text(seen),
               jt_shp_tat_text(bucket.tat));
    figure("reached_debt", bucket.in_debt_seen, 1, 1);
    figure("floor_losses_in_debt", bucket.debt_floors, 0);
    if (bucket.in_debt_seen)
      figure("tat_advance_minus_debits_units", magnitude(seen - bucket.debt_tat -
                                                         bucket.debt_debits), 0);
    env.pause_force = 0;
    env.final_check();
  endtask
endclass

// THROUGHPUT AND RESELECTION
// Unshaped queues backlogged with each next head in the dequeue cycle. A cycle without a selection
// while eight or more queues are certainly selectable counts as idle. A lone queue must be
// selected again within 12 cycles.
class jt_shp_throughput_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // Idle cycles of the log from the given cycle, with the queues of the list backlogged.
  function longint idle_cycles(longint from, longint to, int queues[$], output longint cycles);
    longint last[int];
    longint idle = 0;
    int position = 0;
    cycles = 0;
    foreach (queues[entry]) last[queues[entry]] = -100;
    foreach (selections[entry]) begin
      if (selections[entry].selection < from - 16) continue;
      if (selections[entry].selection >= from) break;
      last[selections[entry].queue] = selections[entry].selection;
    end
    while (position < selections.size() && selections[position].selection < from) position++;
    for (longint cycle = from; cycle < to; cycle++) begin
      int selectable = 0;
      bit chosen = 0;
      foreach (queues[entry]) if (last[queues[entry]] <= cycle - 8) selectable++;
      if (position < selections.size() && selections[position].selection == cycle) begin
        last[selections[position].queue] = cycle;
        chosen = 1;
        position++;
      end
      if (selectable >= 8) begin
        cycles++;
        if (!chosen) idle++;
      end
    end
    return idle;
  endfunction

  virtual task run();
    longint slot;
    int window = plusarg("CYCLES", 20000);
    int counts[] = '{16, 24};
    longint longest = 0;
    bring_up_open();
    for (int queue = 0; queue < 32; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);

    foreach (counts[phase]) begin
      int queues[$];
      longint from;
      longint counted;
      longint idle;
      for (int queue = 0; queue < counts[phase]; queue++) begin
        queues.push_back(queue);
        backlog(queue, 6);
      end
      env.wait_cycles(200);
      from = env.cycle();
      env.wait_cycles(window);
      idle = idle_cycles(from, env.cycle() - 10, queues, counted);
      foreach (queues[entry]) stop_backlog(queues[entry]);
      $display("%s: %0d queues, %0d cycles with eight or more selectable", env.test_name,
               counts[phase], counted);
      check(counted >= window - 100, "too few cycles with eight queues selectable");
      figure($sformatf("idle_cycles_%0d_queues", counts[phase]), idle, 0);
      env.wait_cycles(300);
      clear_log();
    end

    // LONE QUEUE
    backlog(3, 6);
    env.wait_cycles(2000);
    stop_backlog(3);
    for (int entry = 1; entry < selections.size(); entry++)
    if (selections[entry].queue == 3 && selections[entry - 1].queue == 3)
      longest = max_of(longest, selections[entry].selection - selections[entry - 1].selection);
    check(selections.size() > 100, "lone queue barely served");
    figure("reselection_cycles", longest, 12);
    env.final_check();
  endtask
endclass

// DEQUEUES OF A NODE IN DEBT
// A node with a tolerance of zero and 2,000 clocks a packet over 16 backlogged queues. The number
// of its dequeues selected after the one that put it in debt and before it is due again is D.
class jt_shp_node_burst_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint slot;
    int node = 0;
    bring_up_open();
    for (int queue = 0; queue < 16; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    commit_tracked(JT_SHP_TARGET_NODE, node, shaped(2000.0 / 64.0, 0), 1, slot);
    for (int queue = 0; queue < 16; queue++) backlog(queue, 4, 64);
    env.wait_cycles(plusarg("CYCLES", 100000));
    foreach (refilled[queue]) stop_backlog(queue);
    env.pause_force = 1;
    env.wait_cycles(20);
    replay_plain(0, WAIT_NODE, "node in debt");
    $display("%s: %0d dequeues, worst wait once due %0d cycles", env.test_name, replayed,
             worst_delay);
    check(node_bucket[node].packets > 40, "node barely served");
    figure("node_dequeues_in_debt", worst_node_extra, 7);
    expect_tat(JT_SHP_TARGET_NODE, node, "node in debt");
    env.pause_force = 0;
    env.final_check();
  endtask
endclass

function automatic jt_shp_test_base jt_shp_directed_test_create(string name, jt_shp_env env);
  jt_shp_h1_commit_dequeue_test h1;
  jt_shp_h2_walk_test h2;
  jt_shp_h3_calendar_test h3;
  jt_shp_h4_disable_test h4;
  jt_shp_h5_duplicate_test h5;
  jt_shp_reselect_test reselect;
  jt_shp_all_queues_test all_queues;
  jt_shp_over_rate_test over_rate;
  jt_shp_slowest_test slowest;
  jt_shp_small_tolerance_test small_tolerance;
  jt_shp_commit_states_test commit_states;
  jt_shp_wake_moved_test wake_moved;
  jt_shp_unshaped_test unshaped;
  jt_shp_error_heads_test error_heads;
  jt_shp_pause_test pause;
  jt_shp_reset_traffic_test reset_traffic;
  jt_shp_accuracy_test accuracy;
  jt_shp_throughput_test throughput;
  jt_shp_node_burst_test node_burst;
  case (name)
    "h1_commit_dequeue": begin
      h1 = new(env);
      return h1;
    end
    "h2_walk_race": begin
      h2 = new(env);
      return h2;
    end
    "h3_calendar_load": begin
      h3 = new(env);
      return h3;
    end
    "h4_disable": begin
      h4 = new(env);
      return h4;
    end
    "h5_duplicate_window": begin
      h5 = new(env);
      return h5;
    end
    "reselect_10k": begin
      reselect = new(env);
      return reselect;
    end
    "all_queues": begin
      all_queues = new(env);
      return all_queues;
    end
    "over_rate": begin
      over_rate = new(env);
      return over_rate;
    end
    "slowest_interval": begin
      slowest = new(env);
      return slowest;
    end
    "small_tolerance": begin
      small_tolerance = new(env);
      return small_tolerance;
    end
    "commit_states": begin
      commit_states = new(env);
      return commit_states;
    end
    "wake_moved": begin
      wake_moved = new(env);
      return wake_moved;
    end
    "unshaped_levels": begin
      unshaped = new(env);
      return unshaped;
    end
    "error_heads": begin
      error_heads = new(env);
      return error_heads;
    end
    "pause_exact": begin
      pause = new(env);
      return pause;
    end
    "reset_mid_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "accuracy_queue": begin
      accuracy = new(env, JT_SHP_TARGET_QUEUE);
      return accuracy;
    end
    "accuracy_node": begin
      accuracy = new(env, JT_SHP_TARGET_NODE);
      return accuracy;
    end
    "accuracy_port": begin
      accuracy = new(env, JT_SHP_TARGET_PORT);
      return accuracy;
    end
    "throughput": begin
      throughput = new(env);
      return throughput;
    end
    "node_burst": begin
      node_burst = new(env);
      return node_burst;
    end
    default: return null;
  endcase
endfunction
