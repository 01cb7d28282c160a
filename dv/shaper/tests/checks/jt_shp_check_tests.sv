// BACKDOOR
// The time base and the head counts only reach their upper bits after 2^32 cycles, so these
// tests move the registers there by a deposit. The bound checkers' step assertions are killed
// for the two edges around a deposit, because a deposit is a step no design could take.
// Under Verilator, which cannot force these flops, and on a netlist, the two tests fail rather
// than pass untried.
class jt_shp_backdoor;
  static logic [63:0] time_value;
  static logic [31:0] count_value;

  // Moves the time base by delta clocks at a falling edge and keeps the scoreboard's time.
  static task shift_time(jt_shp_env env, longint delta);
`ifdef VERILATOR
    env.fail("Verilator cannot force a flop written by a nonblocking assignment");
`elsif JT_NETLIST
    env.fail("the gate-level build has no design hierarchy to deposit into");
`else
    @(negedge env.vif.clk);
    $assertkill(0, tb_shp.dut.u_csr.u_csr_checker.a_time_advances);
    $assertkill(0, tb_shp.dut.u_upd.u_upd_checker.a_time_counts);
    time_value = tb_shp.dut.u_csr.time_base + 64'(delta);
    force tb_shp.dut.u_csr.time_base = time_value;
    release tb_shp.dut.u_csr.time_base;
    env.sb.epoch -= delta;
    repeat (2) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    $asserton(0, tb_shp.dut.u_csr.u_csr_checker.a_time_advances);
    $asserton(0, tb_shp.dut.u_upd.u_upd_checker.a_time_counts);
`endif
  endtask

  // Sets both head counts, and the scoreboard's copies, while no illegal head is in flight.
  static task set_counts(jt_shp_env env, logic [31:0] value);
`ifdef VERILATOR
    env.fail("Verilator cannot force a flop written by a nonblocking assignment");
`elsif JT_NETLIST
    env.fail("the gate-level build has no design hierarchy to deposit into");
`else
    @(negedge env.vif.clk);
    $assertkill(0, tb_shp.dut.u_csr.u_csr_checker.a_duplicate_step);
    $assertkill(0, tb_shp.dut.u_csr.u_csr_checker.a_range_step);
    count_value = value;
    force tb_shp.dut.u_csr.duplicate_count = count_value;
    release tb_shp.dut.u_csr.duplicate_count;
    force tb_shp.dut.u_csr.range_count = count_value;
    release tb_shp.dut.u_csr.range_count;
    env.sb.duplicate_expected = value;
    env.sb.range_expected = value;
    repeat (2) @(posedge env.vif.clk);
    @(negedge env.vif.clk);
    $asserton(0, tb_shp.dut.u_csr.u_csr_checker.a_duplicate_step);
    $asserton(0, tb_shp.dut.u_csr.u_csr_checker.a_range_step);
`endif
  endtask
endclass

// TIME_HI holds the high half latched by the last TIME_LO read, also across a carry.
class jt_shp_time_carry_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // One TIME_LO and TIME_HI pair, the second read the given number of cycles after the first.
  task read_pair(int gap, output bit straddled);
    bit [31:0] low;
    bit [31:0] high;
    bit [1:0] resp;
    longint low_start;
    longint low_end;
    longint high_start;
    longint unsigned seen;
    low_start = env.now();
    env.read_reg(JT_SHP_REG_TIME_LO, low, resp);
    low_end = env.now();
    env.wait_cycles(gap);
    high_start = env.now();
    env.read_reg(JT_SHP_REG_TIME_HI, high, resp);
    seen = {high, low};
    if (seen < longint'(low_start) || seen > longint'(low_end))
      env.fail($sformatf("TIME_HI:TIME_LO 0x%016h outside the read's cycles t=%0d to t=%0d", seen,
                         low_start, low_end));
    straddled = (low_end >> 32) != (high_start >> 32);
  endtask

  virtual task run();
    int straddled = 0;
    bit crossed;
    env.bring_up();
    env.commit(JT_SHP_TARGET_PORT, 0, env.profile_unshaped());
    for (int round = 1; round <= 6; round++) begin
      longint target = (longint'(round) << 32) - 40 - 5 * round;
      jt_shp_backdoor::shift_time(env, target - env.now());
      for (int pair = 0; pair < 8; pair++) begin
        read_pair(pair * 10, crossed);
        if (crossed) straddled++;
      end
    end
    if (straddled == 0) env.fail("no TIME_LO and TIME_HI pair spanned a carry");
  endtask
endclass

// Both head counts stop at 2^32 - 1 and restart from a clear.
class jt_shp_count_saturation_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [31:0] duplicates;
    bit [31:0] ranges;
    longint duplicates_start;
    longint ranges_start;
    int queue_count = (env.num_queues > 128) ? 128 : env.num_queues;
    if (env.num_queues >= 4096) begin
      env.fail("needs a build with fewer than 4,096 queues for out-of-range heads");
      return;
    end
    env.bring_up();
    pick_hot(4);
    env.configure_all(JT_SHP_RATE_MIXED, queue_count);
    env.qm.enabled = 1;
    env.wait_cycles(500);

    // Near the top
    env.qm.illegal_hold = 1;
    env.wait_cycles(24);
    jt_shp_backdoor::set_counts(env, 32'hFFFF_FFF0 - 32'($urandom_range(0, 8)));
    duplicates_start = env.qm.duplicates_sent;
    ranges_start = env.qm.ranges_sent;
    env.qm.duplicate_percent = 10;
    env.qm.range_percent = 10;
    env.qm.illegal_hold = 0;
    for (int waited = 0; waited < 40000; waited += 100) begin
      if (env.qm.duplicates_sent - duplicates_start >= 40 &&
          env.qm.ranges_sent - ranges_start >= 40)
        break;
      env.wait_cycles(100);
    end
    if (env.qm.duplicates_sent - duplicates_start < 40 || env.qm.ranges_sent - ranges_start < 40)
      env.fail($sformatf("only %0d duplicate and %0d out-of-range heads sent",
                         env.qm.duplicates_sent - duplicates_start,
                         env.qm.ranges_sent - ranges_start));

    // Saturated, then cleared
    env.qm.illegal_hold = 1;
    env.wait_cycles(24);
    env.peek(JT_SHP_REG_DUPLICATE_COUNT, duplicates);
    env.peek(JT_SHP_REG_RANGE_COUNT, ranges);
    if (duplicates != 32'hFFFF_FFFF)
      env.fail($sformatf("DUPLICATE_COUNT 0x%08h, saturated at 0xFFFFFFFF expected", duplicates));
    if (ranges != 32'hFFFF_FFFF)
      env.fail($sformatf("RANGE_COUNT 0x%08h, saturated at 0xFFFFFFFF expected", ranges));
    env.check_counts(1);
    env.wait_cycles(2000);
    env.check_counts(0);
    env.final_check();
  endtask
endclass

// A disabled queue or node in debt leaves its calendar when its entry comes up, and a commit
// that enables it again puts it back.
class jt_shp_disable_drop_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  task expect_flags(int target, int index, bit enable, bit calendar, string when);
    jt_shp_readback_s result;
    env.read_entity(target, index, result);
    if (result.flags[JT_SHP_FLAG_ENABLE] != enable ||
        result.flags[JT_SHP_FLAG_CALENDAR] != calendar || result.flags[JT_SHP_FLAG_OK])
      env.fail($sformatf("%s %0d %s: READ_FLAGS %05b, expected enable %0d, ok 0, calendar %0d",
                         jt_shp_target_name(target), index, when, result.flags[4:0], enable,
                         calendar));
  endtask

  virtual task run();
    // Queue 1 sits under node 0 and queue 16 under node 1. A packet costs four wheel spans.
    int shaped_queue = 1;
    int node = 1;
    int node_queue = 16;
    longint span = longint'(env.cal_slots) * 32;
    longint settle = 2 * span + longint'(jt_shp_pkg::lateness_bound(env.num_queues));
    real rate = 1000.0 / (4.0 * real'(span));
    jt_shp_profile_s queue_profile = env.profile_rate(rate, 100, 0);
    jt_shp_profile_s node_profile = env.profile_rate(rate, 100, 0);
    jt_shp_profile_s open_profile = env.profile_unshaped();
    env.bring_up();
    env.commit(JT_SHP_TARGET_PORT, 0, env.profile_unshaped());
    env.commit(JT_SHP_TARGET_NODE, 0, open_profile);
    env.commit(JT_SHP_TARGET_NODE, node, node_profile);
    env.commit(JT_SHP_TARGET_QUEUE, shaped_queue, queue_profile);
    env.commit(JT_SHP_TARGET_QUEUE, node_queue, open_profile);

    // In debt
    env.qm.push_packet(shaped_queue, 1000, env.cycle());
    env.qm.push_packet(node_queue, 1000, env.cycle());
    env.wait_cycles(200);
    if (env.sb.dequeues != 2) env.fail($sformatf("%0d dequeues, 2 expected", env.sb.dequeues));
    expect_flags(JT_SHP_TARGET_QUEUE, shaped_queue, 1, 1, "in debt");
    expect_flags(JT_SHP_TARGET_NODE, node, 1, 1, "in debt");

    // Disabled
    queue_profile.enable = 0;
    node_profile.enable = 0;
    env.commit(JT_SHP_TARGET_QUEUE, shaped_queue, queue_profile, 0);
    env.commit(JT_SHP_TARGET_NODE, node, node_profile, 0);
    env.qm.push_packet(shaped_queue, 300, env.cycle());
    env.qm.push_packet(node_queue, 300, env.cycle());
    env.wait_cycles(int'(settle));
    expect_flags(JT_SHP_TARGET_QUEUE, shaped_queue, 0, 0, "disabled");
    expect_flags(JT_SHP_TARGET_NODE, node, 0, 0, "disabled");
    if (env.sb.dequeues != 2) env.fail($sformatf("%0d dequeues while disabled", env.sb.dequeues));

    // Enabled again, still in debt
    queue_profile.enable = 1;
    node_profile.enable = 1;
    env.commit(JT_SHP_TARGET_QUEUE, shaped_queue, queue_profile, 0);
    env.commit(JT_SHP_TARGET_NODE, node, node_profile, 0);
    expect_flags(JT_SHP_TARGET_QUEUE, shaped_queue, 1, 1, "enabled again");
    expect_flags(JT_SHP_TARGET_NODE, node, 1, 1, "enabled again");

    // Both heads leave once due
    env.wait_cycles(int'(4 * span + settle));
    if (env.sb.dequeues != 4) env.fail($sformatf("%0d dequeues, 4 expected", env.sb.dequeues));
    env.final_check();
  endtask
endclass

// With a queue selectable in every cycle, each command takes exactly its forced slot, the cycle
// after it has waited 1,024 cycles from its first cycle with BVALID high.
class jt_shp_forced_slot_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    jt_shp_readback_s result;
    jt_shp_host_op ops[$];
    int queue_count = (env.num_queues > 64) ? 64 : env.num_queues;
    env.bring_up();
    env.configure_all(JT_SHP_RATE_UNSHAPED, queue_count);
    for (int index = 0; index < queue_count; index++) env.qm.active_queues.push_back(index);
    env.qm.depth_max = 64;
    env.qm.arrival_percent = 100;
    env.qm.burst_max = 8;
    env.qm.head_now_percent = 100;
    env.qm.enabled = 1;
    env.wait_cycles(1000);
    repeat (6) begin
      if ($urandom_range(0, 1)) begin
        env.read_entity($urandom_range(0, 2), $urandom_range(0, 1), result);
      end else begin
        env.commit(JT_SHP_TARGET_QUEUE, $urandom_range(0, queue_count - 1),
                   env.profile_unshaped(), $urandom_range(0, 1));
      end
      ops.push_back(env.command_op);
    end
    env.wait_cycles(200);
    foreach (ops[position]) begin
      if (ops[position] == null || !ops[position].resolved)
        env.fail($sformatf("command %0d has no slot", position));
      else if (ops[position].slot - ops[position].accept_cycle != jt_shp_pkg::HOST_WAIT_LIMIT)
        env.fail($sformatf("%s: slot %0d cycles after BVALID, %0d expected", ops[position].text(),
                           ops[position].slot - ops[position].accept_cycle,
                           jt_shp_pkg::HOST_WAIT_LIMIT));
    end
    env.final_check();
  endtask
endclass

// Heads for queue Q, the first index out of range, are counted and dropped like any other.
class jt_shp_range_edge_test extends jt_shp_test_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    int queue_count = (env.num_queues > 128) ? 128 : env.num_queues;
    if (env.num_queues >= 4096) begin
      env.fail("needs a build with fewer than 4,096 queues for out-of-range heads");
      return;
    end
    env.bring_up();
    pick_hot(4);
    env.configure_all(JT_SHP_RATE_MIXED, queue_count);
    env.qm.enabled = 1;
    env.qm.range_percent = 5;
    env.qm.range_edge_percent = 50;
    repeat (4) begin
      env.wait_cycles(2000);
      env.check_counts($urandom_range(0, 1));
    end
    env.final_check();
    if (env.qm.ranges_sent < 50)
      env.fail($sformatf("only %0d out-of-range heads sent", env.qm.ranges_sent));
  endtask
endclass

function automatic jt_shp_test_base jt_shp_check_test_create(string name, jt_shp_env env);
  jt_shp_time_carry_test time_carry_test;
  jt_shp_count_saturation_test count_saturation_test;
  jt_shp_disable_drop_test disable_drop_test;
  jt_shp_forced_slot_test forced_slot_test;
  jt_shp_range_edge_test range_edge_test;
  case (name)
    "time_carry": begin
      time_carry_test = new(env);
      return time_carry_test;
    end
    "count_saturation": begin
      count_saturation_test = new(env);
      return count_saturation_test;
    end
    "disable_drop": begin
      disable_drop_test = new(env);
      return disable_drop_test;
    end
    "forced_slot": begin
      forced_slot_test = new(env);
      return forced_slot_test;
    end
    "range_edge": begin
      range_edge_test = new(env);
      return range_edge_test;
    end
    default: return null;
  endcase
endfunction
