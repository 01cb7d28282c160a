// Calendar stress tests: far entries under a full insert port, and heavy calendar load with host ops.

// CALENDAR UNDER HEAVY LOAD
// Debts of tens to hundreds of clocks a packet keep both calendars busy, a few slow queues park
// beyond the wheel, and commits and reads land on one node and its queues a few cycles apart.
class jt_shp_calendar_stress_test extends jt_shp_test_base;
  int node_focus;
  int mode;
  real mean_length = 1700.0;

  function new(jt_shp_env env);
    super.new(env);
  endfunction

  function jt_shp_profile_s queue_profile();
    int unsigned roll = $urandom_range(0, 19);
    real rate;
    longint tolerance;
    if (roll == 0) return env.profile_unshaped();
    if (mode == 1) begin
      jt_shp_profile_s profile = env.profile_rate(1.0, $urandom_range(0, 3) == 0 ?
                                                  $urandom_range(0, 40) : 0,
                                                  $urandom_range(0, 63) - 32);
      // Intervals of 0.03 to 1 clock a byte with every mantissa bit in use
      profile.mant = $urandom_range(131072, 262143);
      profile.expo = $urandom_range(2, 6);
      if ($urandom_range(0, 40) == 0) profile.enable = 0;
      return profile;
    end
    if (roll < 3) rate = 0.0002 * (10.0 ** ($urandom_range(0, 1000) / 1000.0));
    else rate = mean_length / (10.0 * (60.0 ** ($urandom_range(0, 1000) / 1000.0)));
    case ($urandom_range(0, 3))
      0: tolerance = 0;
      1: tolerance = $urandom_range(0, 64);
      2: tolerance = $urandom_range(64, 1000);
      default: tolerance = $urandom_range(0, 100000);
    endcase
    return env.profile_rate(rate, tolerance, $urandom_range(0, 63) - 32, $urandom_range(0, 30) != 0);
  endfunction

  function jt_shp_profile_s node_profile();
    int unsigned roll = $urandom_range(0, 9);
    if (roll < 2) return env.profile_unshaped();
    if (mode == 1) return env.profile_rate(5.0 + $urandom_range(0, 3000) / 100.0,
                                           $urandom_range(0, 1) ? 0 : $urandom_range(0, 64),
                                           $urandom_range(0, 63) - 32, $urandom_range(0, 40) != 0);
    return env.profile_rate(mean_length / (2.0 * (30.0 ** ($urandom_range(0, 1000) / 1000.0))),
                            $urandom_range(0, 1) ? $urandom_range(0, 64) : $urandom_range(0, 5000),
                            $urandom_range(0, 63) - 32, $urandom_range(0, 40) != 0);
  endfunction

  function jt_shp_profile_s port_profile();
    if ($urandom_range(0, 2) != 0) return env.profile_unshaped();
    return env.profile_rate(0.5 * (10.0 ** ($urandom_range(0, 1000) / 1000.0)),
                            $urandom_range(0, 2000), $urandom_range(0, 63) - 32);
  endfunction

  task host_loop(int rounds);
    jt_shp_readback_s result;
    repeat (rounds) begin
      int unsigned roll = $urandom_range(0, 99);
      int target;
      int index;
      env.wait_cycles($urandom_range(0, 40));
      if (roll < 45) begin
        target = JT_SHP_TARGET_QUEUE;
        index = ($urandom_range(0, 2) != 0) ? node_focus * 16 + $urandom_range(0, 15) :
            $urandom_range(0, env.num_queues - 1);
      end else if (roll < 90) begin
        target = JT_SHP_TARGET_NODE;
        index = ($urandom_range(0, 1) != 0) ? node_focus : $urandom_range(0, env.num_nodes - 1);
      end else begin
        target = JT_SHP_TARGET_PORT;
        index = 0;
      end
      if ($urandom_range(0, 99) < 60) begin
        jt_shp_profile_s profile;
        case (target)
          JT_SHP_TARGET_QUEUE: profile = queue_profile();
          JT_SHP_TARGET_NODE: profile = node_profile();
          default: profile = port_profile();
        endcase
        if ($urandom_range(0, 9) == 0) profile.enable = 1;
        env.commit(target, index, profile, $urandom_range(0, 1));
      end else begin
        env.read_entity(target, index, result);
      end
    end
  endtask

  virtual task run();
    int rounds = plusarg("ROUNDS", 400);
    int queue_count = (env.num_queues > 256) ? 256 : env.num_queues;
    env.bring_up();
    node_focus = $urandom_range(0, env.num_nodes - 1);
    mode = plusarg("MODE", 0);
    env.qm.length_kind = ($urandom_range(0, 3) == 0) ? JT_SHP_LENGTH_SHORT : JT_SHP_LENGTH_MIXED;
    if (mode == 1) env.qm.length_kind = JT_SHP_LENGTH_SHORT;
    if (env.qm.length_kind == JT_SHP_LENGTH_SHORT) mean_length = 64.0;

    // Profiles
    env.commit(JT_SHP_TARGET_PORT, 0, env.profile_unshaped());
    for (int node = 0; node < env.num_nodes; node++)
      env.commit(JT_SHP_TARGET_NODE, node, node_profile());
    for (int queue = 0; queue < queue_count; queue++)
      env.commit(JT_SHP_TARGET_QUEUE, queue, queue_profile());

    // Traffic
    for (int queue = 0; queue < queue_count; queue++) env.qm.active_queues.push_back(queue);
    env.qm.depth_max = 16;
    env.qm.arrival_percent = 100;
    env.qm.burst_max = 8;
    env.qm.head_now_percent = $urandom_range(50, 100);
    env.qm.head_delay_max = 4;
    env.qm.duplicate_percent = $urandom_range(0, 1) ? 0 : 5;
    env.qm.enabled = 1;
    env.pause_force = ($urandom_range(0, 1) == 0) ? 0 : -1;
    env.pause_permille = 2;
    env.pause_length_max = 50;

    host_loop(rounds);
    env.final_check();
    if (env.sb.dequeues_checked < 1000)
      env.fail($sformatf("only %0d dequeues checked", env.sb.dequeues_checked));
  endtask
endclass

// FAR ENTRIES UNDER A FULL INSERT PORT
// Slow queues wait beyond the wheel and are re-inserted at every turn of the walkers, while fast
// queues with short debts put a write-back insert on the port in almost every cycle.
class jt_shp_far_entries_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    int far_count = plusarg("FAR", env.num_queues / 4);
    int cycles = plusarg("CYCLES", 60000);
    int fast_debt = plusarg("DEBT", 60);
    int spread = plusarg("SPREAD", 0);
    int node_debt = plusarg("NODE_DEBT", 0);
    jt_shp_profile_s profile;
    env.bring_up();

    // Port and nodes unshaped, or nodes at a debt of about node_debt clocks
    env.commit(JT_SHP_TARGET_PORT, 0, env.profile_rate(1.0, 0, 0));
    env.commit(JT_SHP_TARGET_PORT, 0, jt_shp_model::zero_profile());
    for (int node = 0; node < env.num_nodes; node++) begin
      profile = jt_shp_model::zero_profile();
      profile.enable = 1;
      if (node_debt != 0)
        profile = env.profile_rate(64.0 / (node_debt * (0.8 + $urandom_range(0, 400) / 1000.0)),
                                   0, 0);
      env.commit(JT_SHP_TARGET_NODE, node, profile);
    end

    // Far queues at 40 clocks a byte with 1,000-byte heads, many turns of the wheel per packet
    for (int queue = 0; queue < far_count; queue++)
      env.commit(JT_SHP_TARGET_QUEUE, queue, env.profile_rate(1.0 / 40.0, 0, 0));

    // Fast queues with 64-byte heads and a debt of about fast_debt clocks
    for (int queue = far_count; queue < env.num_queues; queue++)
      env.commit(JT_SHP_TARGET_QUEUE, queue,
                 env.profile_rate(64.0 / (fast_debt * (0.8 + $urandom_range(0, 400) / 1000.0)),
                                  $urandom_range(0, 3), 0));
    env.qm.depth_max = 64;
    env.qm.head_now_percent = 100;

    // Far queues start together, or one every spread cycles
    for (int queue = 0; queue < far_count; queue++) begin
      for (int packet = 0; packet < 40; packet++) env.qm.push_packet(queue, 1000, env.cycle());
      if (spread != 0) begin
        refill_fast(far_count);
        env.wait_cycles(spread);
      end
    end

    // Fast queues kept backlogged
    for (int round = 0; round < cycles / 200; round++) begin
      refill_fast(far_count);
      env.wait_cycles(200);
    end
    env.qm.enabled = 0;
    env.final_check();
  endtask

  function void refill_fast(int far_count);
    for (int queue = far_count; queue < env.num_queues; queue++)
      while (env.qm.fifo[queue].size() < 8) env.qm.push_packet(queue, 64, env.cycle());
  endfunction
endclass

function automatic jt_shp_test_base jt_shp_stress_test_create(string name, jt_shp_env env);
  jt_shp_calendar_stress_test calendar_stress;
  jt_shp_far_entries_test far_entries;
  case (name)
    "far_entries": begin
      far_entries = new(env);
      return far_entries;
    end
    "calendar_stress": begin
      calendar_stress = new(env);
      return calendar_stress;
    end
    default: return null;
  endcase
endfunction
