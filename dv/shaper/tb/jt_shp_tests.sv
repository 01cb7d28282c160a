// Random top-level tests of the shaper.

// Mixed rates, hot queues and nodes, pauses, and commits and reads under traffic.
class jt_shp_random_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // A new mix of arrivals, lengths and pauses for each phase.
  function void shuffle_traffic();
    env.qm.arrival_percent = $urandom_range(5, 60);
    env.qm.burst_max = $urandom_range(1, 8);
    env.qm.length_kind = $urandom_range(0, 2);
    env.qm.head_now_percent = $urandom_range(0, 100);
    env.qm.head_delay_max = $urandom_range(1, 40);
    env.pause_permille = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 30);
    env.pause_length_max = $urandom_range(1, 200);
  endfunction

  virtual task run();
    int cycles = plusarg("CYCLES", 20000);
    int phases = plusarg("PHASES", 4);
    int queue_count = (env.num_queues > 256) ? 256 : env.num_queues;
    env.bring_up();
    pick_hot(4);
    env.configure_all(JT_SHP_RATE_MIXED, queue_count);
    env.qm.enabled = 1;
    env.pause_force = -1;
    env.start_host_traffic(40);
    repeat (phases) begin
      shuffle_traffic();
      env.wait_cycles(cycles / phases);
    end
    env.final_check();
    if (env.sb.dequeues_checked < 100)
      env.fail($sformatf("only %0d dequeues checked", env.sb.dequeues_checked));
  endtask
endclass

// Every bucket unshaped, so that each selection can be predicted exactly.
class jt_shp_round_robin_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    int cycles = plusarg("CYCLES", 10000);
    int queue_count = (env.num_queues > 256) ? 256 : env.num_queues;
    env.bring_up();
    pick_hot(6);
    env.configure_all(JT_SHP_RATE_UNSHAPED, queue_count);
    env.sb.round_robin_exact = 1;
    env.qm.enabled = 1;
    env.qm.arrival_percent = 40;
    env.qm.burst_max = 6;
    env.qm.head_now_percent = 70;
    env.qm.head_delay_max = 10;
    env.pause_force = -1;
    env.pause_permille = 4;
    env.pause_length_max = 30;
    env.start_host_traffic(30);
    env.wait_cycles(cycles);
    env.final_check();
    if (env.sb.round_robin_checks < cycles / 2)
      env.fail($sformatf("only %0d round robin checks", env.sb.round_robin_checks));
  endtask
endclass

// Every cycle selected, so that each command waits for its forced slot.
class jt_shp_host_wait_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    jt_shp_readback_s result;
    env.bring_up();
    env.configure_all(JT_SHP_RATE_UNSHAPED, 32);
    for (int queue = 0; queue < 32; queue++) env.qm.active_queues.push_back(queue);
    env.qm.depth_max = 64;
    env.qm.enabled = 1;
    env.qm.arrival_percent = 100;
    env.qm.burst_max = 8;
    env.qm.head_now_percent = 100;
    env.wait_cycles(800);
    repeat (4) begin
      read_entity_random(result);
      env.commit(JT_SHP_TARGET_QUEUE, $urandom_range(0, 31), env.profile_unshaped(), 1);
    end
    env.final_check();
    if (env.sb.longest_host_wait < 1000)
      env.fail($sformatf("longest host wait %0d cycles, the forced slot was not reached",
                         env.sb.longest_host_wait));
  endtask

  task read_entity_random(output jt_shp_readback_s result);
    env.read_entity($urandom_range(0, 2), $urandom_range(0, 1), result);
  endtask
endclass

// Resets in mid-traffic, each with a head and an access in the first cycle after it.
class jt_shp_reset_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    int cycles = plusarg("CYCLES", 6000);
    int queue_count = (env.num_queues > 128) ? 128 : env.num_queues;
    env.bring_up();
    pick_hot(4);
    repeat (3) begin
      env.configure_all(JT_SHP_RATE_MIXED, queue_count);
      env.qm.enabled = 1;
      env.qm.arrival_percent = $urandom_range(20, 60);
      env.pause_force = -1;
      env.start_host_traffic(40);
      env.wait_cycles($urandom_range(cycles / 2, cycles));
      env.reset_dut($urandom_range(1, 6), $urandom_range(1, 2));
      env.wait_init();
    end
    env.configure_all(JT_SHP_RATE_MIXED, queue_count);
    env.wait_cycles(cycles / 2);
    env.final_check();
    if (env.sb.resets != 3) env.fail($sformatf("%0d resets seen, 3 expected", env.sb.resets));
  endtask
endclass

// Duplicate and out-of-range heads among legal traffic, with the counts read and cleared.
class jt_shp_errors_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    int cycles = plusarg("CYCLES", 8000);
    int queue_count = (env.num_queues > 128) ? 128 : env.num_queues;
    env.bring_up();
    pick_hot(4);
    env.configure_all(JT_SHP_RATE_MIXED, queue_count);
    env.qm.enabled = 1;
    env.qm.duplicate_percent = 5;
    env.qm.range_percent = 3;
    env.pause_force = -1;
    repeat (4) begin
      env.wait_cycles(cycles / 4);
      env.check_counts($urandom_range(0, 1));
    end
    env.final_check();
    if (env.qm.duplicates_sent == 0) env.fail("no duplicate head was sent");
  endtask
endclass

function automatic jt_shp_test_base jt_shp_random_test_create(string name, jt_shp_env env);
  jt_shp_random_test random_test;
  jt_shp_round_robin_test round_robin_test;
  jt_shp_host_wait_test host_wait_test;
  jt_shp_reset_test reset_test;
  jt_shp_errors_test errors_test;
  case (name)
    "random": begin
      random_test = new(env);
      return random_test;
    end
    "round_robin": begin
      round_robin_test = new(env);
      return round_robin_test;
    end
    "host_wait": begin
      host_wait_test = new(env);
      return host_wait_test;
    end
    "reset_traffic": begin
      reset_test = new(env);
      return reset_test;
    end
    "head_errors": begin
      errors_test = new(env);
      return errors_test;
    end
    default: return null;
  endcase
endfunction
