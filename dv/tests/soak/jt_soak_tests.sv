// Long mixed run in which traffic, host commands, register changes and resets meet at random.

localparam int JT_SOAK_KINDS = 16;

typedef enum int {
  JT_SOAK_TRAFFIC,
  JT_SOAK_HOLD,
  JT_SOAK_COMMIT,
  JT_SOAK_COMMIT_INIT,
  JT_SOAK_SNAPSHOT,
  JT_SOAK_COUNT_READ,
  JT_SOAK_COUNT_CLEAR,
  JT_SOAK_METER_LIMIT,
  JT_SOAK_SWEEP_INTERVAL,
  JT_SOAK_ERROR_CLEAR,
  JT_SOAK_ENABLE,
  JT_SOAK_INIT,
  JT_SOAK_TIME_LOAD,
  JT_SOAK_RESET,
  JT_SOAK_OVERLAP,
  JT_SOAK_CHECKPOINT
} jt_soak_action_e;

class jt_test_soak extends jt_top_test;
  int              rounds;
  int              pool                     [$];  // meters the hot sets are drawn from
  bit              configured               [int];  // committed since the last init
  bit              late_checkable;  // LATE must be clear
  bit              metering;  // ENABLE as last written
  int              off_rounds;  // rounds left with metering off
  int              runs                     [JT_SOAK_KINDS];
  int              variants                 [string];
  int              late_checks;
  int              hold_deck                [$];  // hold patterns still to use in this pass
  int              hold_runs                [5];
  bit       [31:0] time_mask;

  // SAVED TRAFFIC KNOBS
  int              saved_hot                [$];
  int              saved_hot_percent;
  int              saved_repeat_percent;
  int              saved_load_percent;
  int              saved_out_of_range;
  int              saved_fixed_distance;
  bit              saved_worst_upstream;
  bit              saved_enabled;

  function new(jt_env env);
    super.new(env);
  endfunction

  // ACTION TABLE
  static function string kind_name(int kind);
    case (kind)
      JT_SOAK_TRAFFIC: return "traffic";
      JT_SOAK_HOLD: return "hold";
      JT_SOAK_COMMIT: return "commit";
      JT_SOAK_COMMIT_INIT: return "commit_init";
      JT_SOAK_SNAPSHOT: return "snapshot";
      JT_SOAK_COUNT_READ: return "count_read";
      JT_SOAK_COUNT_CLEAR: return "count_clear";
      JT_SOAK_METER_LIMIT: return "meter_limit";
      JT_SOAK_SWEEP_INTERVAL: return "sweep_interval";
      JT_SOAK_ERROR_CLEAR: return "error_clear";
      JT_SOAK_ENABLE: return "enable";
      JT_SOAK_INIT: return "init";
      JT_SOAK_TIME_LOAD: return "time_load";
      JT_SOAK_RESET: return "reset";
      JT_SOAK_OVERLAP: return "overlap";
      default: return "checkpoint";
    endcase
  endfunction

  static function int kind_weight(int kind);
    case (kind)
      JT_SOAK_TRAFFIC: return 8;
      JT_SOAK_HOLD: return 8;
      JT_SOAK_COMMIT: return 10;
      JT_SOAK_COMMIT_INIT: return 9;
      JT_SOAK_SNAPSHOT: return 9;
      JT_SOAK_COUNT_READ: return 7;
      JT_SOAK_COUNT_CLEAR: return 7;
      JT_SOAK_METER_LIMIT: return 6;
      JT_SOAK_SWEEP_INTERVAL: return 5;
      JT_SOAK_ERROR_CLEAR: return 5;
      JT_SOAK_ENABLE: return 6;
      JT_SOAK_INIT: return 3;
      JT_SOAK_TIME_LOAD: return 4;
      JT_SOAK_RESET: return 3;
      JT_SOAK_OVERLAP: return 8;
      default: return 3;
    endcase
  endfunction

  function int pick_action();
    int total = 0;
    int pick;
    for (int kind = 0; kind < JT_SOAK_KINDS; kind++) total += kind_weight(kind);
    pick = $urandom_range(total - 1);
    for (int kind = 0; kind < JT_SOAK_KINDS; kind++) begin
      pick -= kind_weight(kind);
      if (pick < 0) return kind;
    end
    return JT_SOAK_TRAFFIC;
  endfunction

  function void note(string variant);
    if (!variants.exists(variant)) variants[variant] = 0;
    variants[variant]++;
  endfunction

  // METERS AND PROFILES
  function int pick_meter();
    if (env.drv.hot_meters.size() > 0 && $urandom_range(4) != 0)
      return env.drv.hot_meters[$urandom_range(env.drv.hot_meters.size()-1)];
    if ($urandom_range(1) == 0) return pool[$urandom_range(pool.size()-1)];
    return $urandom_range(env.num_meters - 1);
  endfunction

  function jt_profile soak_profile(int mode);
    if ($urandom_range(4) == 0) return jt_profile::random(mode);
    return busy_profile(mode, $urandom_range(1), $urandom_range(1));
  endfunction

  // TRAFFIC SHAPE
  function void shape_traffic();
    int members[$] = pool;
    int size = $urandom_range(8, 1);
    int pick = $urandom_range(5);

    // Shuffled pool, the first members hot
    for (int position = members.size() - 1; position > 0; position--) begin
      int other = $urandom_range(position);
      int swap = members[position];
      members[position] = members[other];
      members[other] = swap;
    end
    if (size > members.size()) size = members.size();
    env.drv.hot_meters.delete();
    for (int position = 0; position < size; position++)
      env.drv.hot_meters.push_back(members[position]);

    env.drv.fixed_distance = ($urandom_range(3) == 0) ? size : 0;
    env.drv.worst_upstream = ($urandom_range(6) == 0);
    env.drv.load_percent = $urandom_range(100, 20);
    env.drv.hot_percent = $urandom_range(100, 50);
    env.drv.repeat_percent = $urandom_range(80);
    env.drv.out_of_range_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(5, 1);
    env.drv.precolor_max = ($urandom_range(4) == 0) ? $urandom_range(2) : 3;
    env.drv.length_mix = (pick >= 2);
    if (pick == 0) begin
      env.drv.length_min = 0;
      env.drv.length_max = 128;
    end else if (pick == 1) begin
      env.drv.length_min = 2000;
      env.drv.length_max = 16383;
    end
    env.drv.enabled = ($urandom_range(9) != 0);
    if (env.drv.fixed_distance > 0) note($sformatf("traffic at fixed distance %0d", size));
    if (env.drv.worst_upstream) note("traffic from the worst upstream");
    if (!env.drv.enabled) note("traffic paused");
  endfunction

  // The hold pattern meets the hold limit by itself, or the hold driver keeps it.
  function void shape_hold();
    int mode;
    if (hold_deck.size() == 0) begin
      for (int position = 0; position < 5; position++) hold_deck.push_back(position);
      for (int position = 4; position > 0; position--) begin
        int other = $urandom_range(position);
        int swap = hold_deck[position];
        hold_deck[position] = hold_deck[other];
        hold_deck[other] = swap;
      end
    end
    mode = hold_deck.pop_front();
    hold_runs[mode]++;
    case (mode)
      0: env.holder.set_mode(JT_HOLD_OFF);
      1: env.holder.set_mode(JT_HOLD_SINGLE);
      2: env.holder.set_mode(JT_HOLD_RUNS);
      3: env.holder.set_mode(JT_HOLD_PERCENT, $urandom_range(90, 10));
      default: begin
        int running = $urandom_range(300, 20);
        int held = $urandom_range((8 * running < 1900) ? 8 * running : 1900, 1);
        env.holder.set_burst(running, held);
      end
    endcase
  endfunction

  // A stream of back-to-back packets to one meter around a host op.
  function void focus(int meter);
    saved_hot = env.drv.hot_meters;
    saved_hot_percent = env.drv.hot_percent;
    saved_repeat_percent = env.drv.repeat_percent;
    saved_load_percent = env.drv.load_percent;
    saved_out_of_range = env.drv.out_of_range_percent;
    saved_fixed_distance = env.drv.fixed_distance;
    saved_worst_upstream = env.drv.worst_upstream;
    saved_enabled = env.drv.enabled;
    env.drv.hot_meters = '{meter};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 0;
    env.drv.load_percent = 100;
    env.drv.out_of_range_percent = 0;
    env.drv.fixed_distance = 0;
    env.drv.worst_upstream = $urandom_range(1);
    env.drv.enabled = 1;
  endfunction

  function void unfocus();
    env.drv.hot_meters = saved_hot;
    env.drv.hot_percent = saved_hot_percent;
    env.drv.repeat_percent = saved_repeat_percent;
    env.drv.load_percent = saved_load_percent;
    env.drv.out_of_range_percent = saved_out_of_range;
    env.drv.fixed_distance = saved_fixed_distance;
    env.drv.worst_upstream = saved_worst_upstream;
    env.drv.enabled = saved_enabled;
  endfunction

  // HOST COMMANDS
  // A commit handed to the scoreboard at its reported time. With restage, the staged profile
  // is rewritten while the commit may still be busy, which must not reach the meter.
  task commit(int meter, jt_profile profile, bit init, bit restage);
    jt_host_event event_item;
    bit [1:0] response;
    bit [31:0] command_time;
    env.stage_profile(profile);
    event_item = env.sb.open_event(JT_EVENT_COMMIT, meter, env.mon.cycle);
    event_item.profile = profile.copy();
    event_item.init = init;
    event_item.check_snapshot = 1;
    env.host.command(init ? 3 : 2, meter, response);
    if (response != 2'b00) begin
      env.fail($sformatf("commit of meter %0d answered %0d", meter, response));
      env.sb.cancel_event(event_item);
      return;
    end
    configured[meter] = 1;
    if (restage) begin
      jt_profile other = jt_profile::random();
      case ($urandom_range(4))
        0: env.write_register("PROFILE_MODE", other.mode_word());
        1: env.write_register("PROFILE_CIR", other.cir_word());
        2: env.write_register("PROFILE_EIR", other.eir_word());
        3: env.write_register("PROFILE_CBS", other.cbs);
        default: env.stage_profile(other);
      endcase
    end
    env.host.wait_command_done();
    env.read_register("COMMAND_TIME", command_time);
    event_item.timestamp = command_time;
    env.read_snapshot(event_item);
    env.sb.resolve_event(event_item, env.mon.cycle_of(command_time), command_time);
  endtask

  // Meters of the pool get new profiles after a reset or an init, in every mode.
  task configure_pool();
    foreach (pool[position]) commit(pool[position], soak_profile(position % 3), 1, 0);
  endtask

  task commit_round(bit init);
    int meter = pick_meter();
    bit focused = ($urandom_range(2) == 0);
    bit restage = ($urandom_range(3) == 0);
    jt_profile profile = soak_profile($urandom_range(2));
    if (focused) begin
      focus(meter);
      env.wait_cycles($urandom_range(12));
      note("commit under a stream to its meter");
    end
    if (restage) note("commit with the staged profile rewritten");
    commit(meter, profile, init, restage);
    if (focused) unfocus();
  endtask

  task count_round(bit clear);
    int meter = pick_meter();
    bit focused = ($urandom_range(2) == 0);
    if (focused) begin
      focus(meter);
      env.wait_cycles($urandom_range(12));
      note("counter read under a stream to its meter");
    end
    env.read_counters(meter, clear);
    if (focused) unfocus();
  endtask

  // LATE
  // A TIME load leaves meters that are not made current again free to set LATE.
  task check_late();
    if (!late_checkable) return;
    env.check_late_clear();
    late_checks++;
  endtask

  task clear_late();
    env.write_register("STATUS", 32'h4);
    late_checkable = 1;
  endtask

  // After an init every meter is current, and the sweeps before it may have been late.
  task after_init();
    configured.delete();
    if (late_checkable) check_late();
    else clear_late();
  endtask

  // REGISTER CHANGES
  task change_meter_limit();
    int limit;
    case ($urandom_range(5))
      0, 1: limit = env.num_meters;
      2: limit = 0;
      3: limit = $urandom_range(env.num_meters);
      default: limit = $urandom_range(env.num_meters, env.num_meters / 2);
    endcase
    if ($urandom_range(4) == 0) begin
      bit [31:0] refused = ($urandom_range(1) == 0) ? env.num_meters + $urandom_range(1000, 1) :
          {16'($urandom_range(16'hFFFF, 1)), 16'(limit)};
      env.write_register("METER_LIMIT", refused, 0);
      note("METER_LIMIT refused");
    end
    env.write_register("METER_LIMIT", limit);
  endtask

  task change_sweep_interval();
    int unsigned interval;
    case ($urandom_range(4))
      0: interval = 1;
      1: interval = $urandom_range(16, 1);
      2: interval = env.sweep_interval_max;
      default: interval = $urandom_range(env.sweep_interval_max, 1);
    endcase
    if ($urandom_range(4) == 0) begin
      env.write_register("SWEEP_INTERVAL", ($urandom_range(1) == 0) ? 0 :
                         env.sweep_interval_max + $urandom_range(100, 1), 0);
      note("SWEEP_INTERVAL refused");
    end
    env.write_register("SWEEP_INTERVAL", interval);
  endtask

  task clear_error_count();
    env.write_register("ERROR_COUNT", $urandom());
    if ($urandom_range(2) == 0) begin
      bit traffic = env.drv.enabled;
      env.drain();
      env.check_error_count();
      env.drv.enabled = traffic;
      note("ERROR_COUNT checked after its clear");
    end
  endtask

  // METERING OFF AND ON
  task write_control(bit on);
    bit [31:0] reserved = ($urandom_range(3) == 0) ? 32'($urandom()) & 32'hFFFF_FFFE : 0;
    env.write_register("CONTROL", reserved | 32'(on));
    metering = on;
    if (on) off_rounds = 0;
  endtask

  task enable_round();
    bit [1:0] response;
    if (!metering) begin
      write_control(1);
      note("metering on after a pause");
      return;
    end
    case ($urandom_range(3))
      0: begin
        env.host.command(6, $urandom_range(16'hFFFF), response);
        if (response != 2'b10) env.fail($sformatf("init with metering on answered %0d", response));
        note("init refused with metering on");
      end
      3: begin
        write_control(0);
        off_rounds = $urandom_range(4, 1);
        note("metering paused");
        return;
      end
      default: ;
    endcase
    write_control(0);
    env.wait_cycles($urandom_range(40));
    write_control(1);
    note("metering off and on");
  endtask

  task init_round();
    write_control(0);
    env.wait_cycles($urandom_range(30));
    env.init_command();
    after_init();
    configure_pool();
    if ($urandom_range(3) == 0) begin
      off_rounds = $urandom_range(3, 1);
      note("metering left off after an init");
    end else write_control(1);
  endtask

  // TIME LOAD
  // Metering is off for the load, and the meters in use are committed with init before it
  // comes back on. Either an init runs first, or on the small build every meter is committed.
  task time_load_round();
    bit [31:0] value;
    if (metering) begin
      if ($urandom_range(1) == 0) begin
        env.write_register("TIME", $urandom() & time_mask, 0);
        note("TIME refused with metering on");
      end
      write_control(0);
    end
    env.wait_cycles($urandom_range(20));
    case ($urandom_range(3))
      0: value = (time_mask - $urandom_range(20000)) & time_mask;
      1: value = $urandom() & time_mask;
      2: value = (env.mon.last_time + $urandom_range(5000)) & time_mask;
      default: value = 0;
    endcase
    if (env.time_width < 32 && $urandom_range(2) == 0) begin
      env.write_register("TIME", time_mask + 1 + $urandom_range(1000), 0);
      note("TIME above the time base refused");
    end
    env.write_register("TIME", value);
    late_checkable = 0;

    if ($urandom_range(1) == 0) begin
      env.init_command();
      after_init();
      configure_pool();
      note("TIME load, then init");
    end else begin
      int meters[$];
      foreach (configured[meter]) meters.push_back(meter);
      foreach (meters[position])
        commit(meters[position], soak_profile($urandom_range(2)), 1, 0);
      if (env.num_meters <= 16) begin
        jt_profile zero = new();
        for (int meter = 0; meter < env.num_meters; meter++)
          if (!(meter inside {meters})) commit(meter, zero, 1, 0);
        clear_late();
        note("TIME load, then every meter committed with init");
      end else begin
        late_checkable = 0;
        note("TIME load, then the meters in use committed with init");
      end
    end
    write_control(1);
  endtask

  // RESET
  // The first access after the release is offered in the first cycle and taken in the second.
  task first_access();
    bit [31:0] data;
    bit [ 1:0] response;
    env.host.random_timing = 0;
    env.host.mark_edge();
    if ($urandom_range(1) == 0) begin
      env.host.read(env.host.reg_offset("ID"), data, response);
      if (response != 2'b00 || data != 32'h4A54434D)
        env.fail($sformatf("ID read after reset gave %h, response %0d", data, response));
    end else begin
      env.host.write(env.host.reg_offset("SWEEP_INTERVAL"), $urandom_range(
                     env.sweep_interval_max, 1), response);
      if (response != 2'b00)
        env.fail($sformatf("SWEEP_INTERVAL write after reset answered %0d", response));
    end
    if (env.host.request_cycle != env.axi_vif.release_cycle + 1)
      env.fail($sformatf(
               "first access after reset taken in cycle %0d, first cycle after reset %0d",
               env.host.request_cycle,
               env.axi_vif.release_cycle
               ));
    env.host.random_timing = 1;
  endtask

  // A command left running into the reset is never resolved. The reset drops it from the
  // scoreboard together with the packets it held back.
  task start_command_into_reset();
    jt_host_event event_item;
    bit [1:0] response;
    int meter = pick_meter();
    bit clear = ($urandom_range(1) == 0);
    if (clear) begin
      event_item = env.sb.open_event(JT_EVENT_COUNT, meter, env.mon.cycle);
      event_item.clear = 1;
      env.host.command(5, meter, response);
    end else begin
      jt_profile profile = soak_profile($urandom_range(2));
      env.stage_profile(profile);
      event_item = env.sb.open_event(JT_EVENT_COMMIT, meter, env.mon.cycle);
      event_item.profile = profile.copy();
      event_item.init = $urandom_range(1);
      env.host.command(event_item.init ? 3 : 2, meter, response);
    end
    if (response != 2'b00) begin
      env.fail($sformatf("command on meter %0d before reset answered %0d", meter, response));
      env.sb.cancel_event(event_item);
    end
    env.wait_cycles($urandom_range(20));
    note("reset with a command running");
  endtask

  task reset_round();
    if ($urandom_range(2) == 0) start_command_into_reset();
    env.reset_dut($urandom_range(6, 1));
    first_access();
    if ($urandom_range(2) == 0) begin
      env.wait_cycles($urandom_range(env.num_meters - 2, 1));
      env.reset_dut($urandom_range(3, 1));
      first_access();
      note("reset again during init");
    end
    env.wait_init();
    metering = 0;
    configured.delete();
    late_checkable = 1;
    check_late();
    configure_pool();
    write_control(1);
  endtask

  // OVERLAPPING ACCESSES
  // Writes that a concurrent op could not tolerate are left out: commits, counter clears,
  // init while metering is off and LATE clears. Accepted snapshots and counter reads change
  // no meter, and the monitor follows CONTROL, METER_LIMIT and ERROR_COUNT.
  function void overlap_write(output int unsigned offset, output bit [31:0] data,
                              output bit [3:0] strb);
    jt_profile profile = jt_profile::random();
    strb = 4'hF;
    data = $urandom();
    case ($urandom_range(9))
      0, 1: begin
        int unsigned field = $urandom_range(4);
        offset = env.host.reg_offset("PROFILE_MODE") + 4 * field;
        if ($urandom_range(2) != 0) begin
          case (field)
            0: data = profile.mode_word();
            1: data = profile.cir_word();
            2: data = profile.eir_word();
            3: data = profile.cbs;
            default: data = profile.ebs;
          endcase
        end
      end
      2: begin
        offset = env.host.reg_offset("SWEEP_INTERVAL");
        if ($urandom_range(2) != 0) data = $urandom_range(env.sweep_interval_max, 1);
      end
      3: begin
        offset = env.host.reg_offset("METER_LIMIT");
        if ($urandom_range(2) != 0) data = $urandom_range(env.num_meters, env.num_meters / 2);
      end
      4: offset = env.host.reg_offset("ERROR_COUNT");
      5: begin
        offset = env.host.reg_offset("STATUS");
        data[2] = 0;
      end
      6: begin
        offset = env.host.reg_offset("CONTROL");
        data[0] = metering;
      end
      7: begin
        int opcode;
        int meter = $urandom_range(env.num_meters - 1);
        case ($urandom_range(4))
          0: opcode = 1;
          1: opcode = 4;
          2: begin
            opcode = ($urandom_range(1) == 0) ? 1 : 4;
            meter = $urandom_range(16'hFFFF, env.num_meters);
          end
          3: opcode = metering ? 6 : 0;
          default: opcode = ($urandom_range(1) == 0) ? 0 : $urandom_range(15, 7);
        endcase
        offset = env.host.reg_offset("COMMAND");
        data = {data[31:20], 4'(opcode), 16'(meter)};
      end
      8: begin
        if (metering) offset = env.host.reg_offset("TIME");
        else offset = env.host.random_offset(0);
        if (jt_axi_regs::writable(offset) && offset != env.host.reg_offset("TIME"))
          offset = env.host.reg_offset("ID");
      end
      default: begin
        offset = env.host.reg_offset("PROFILE_MODE") + 4 * $urandom_range(4);
        do strb = 4'($urandom()); while (strb == 4'hF);
      end
    endcase
  endfunction

  task overlap_round();
    jt_axi_access accesses[$];
    bit command_written = 0;
    int count = $urandom_range(4, 2);
    for (int position = 0; position < count; position++) begin
      jt_axi_access access;
      if ($urandom_range(1) == 0) env.host.start_read(env.host.random_offset(0), access);
      else begin
        int unsigned offset;
        bit [31:0] data;
        bit [3:0] strb;
        overlap_write(offset, data, strb);
        if (offset == env.host.reg_offset("COMMAND")) command_written = 1;
        env.host.start_write(offset, data, access, strb);
      end
      if ($urandom_range(2) == 0) begin
        access.address_gap = 0;
        access.data_gap = 0;
      end
      accesses.push_back(access);
    end
    foreach (accesses[position]) env.host.wait_access(accesses[position]);
    if (command_written) env.host.wait_command_done();
  endtask

  // CHECKPOINT
  task checkpoint();
    bit traffic = env.drv.enabled;
    env.drain();
    env.check_error_count();
    check_late();
    foreach (env.drv.hot_meters[position]) begin
      env.snapshot_meter(env.drv.hot_meters[position]);
      env.read_counters(env.drv.hot_meters[position], $urandom_range(1));
    end
    env.drv.enabled = traffic;
  endtask

  task run_action(int kind);
    case (kind)
      JT_SOAK_TRAFFIC: shape_traffic();
      JT_SOAK_HOLD: shape_hold();
      JT_SOAK_COMMIT: commit_round(0);
      JT_SOAK_COMMIT_INIT: commit_round(1);
      JT_SOAK_SNAPSHOT: env.snapshot_meter(pick_meter());
      JT_SOAK_COUNT_READ: count_round(0);
      JT_SOAK_COUNT_CLEAR: count_round(1);
      JT_SOAK_METER_LIMIT: change_meter_limit();
      JT_SOAK_SWEEP_INTERVAL: change_sweep_interval();
      JT_SOAK_ERROR_CLEAR: clear_error_count();
      JT_SOAK_ENABLE: enable_round();
      JT_SOAK_INIT: init_round();
      JT_SOAK_TIME_LOAD: time_load_round();
      JT_SOAK_RESET: reset_round();
      JT_SOAK_OVERLAP: overlap_round();
      default: checkpoint();
    endcase
  endtask

  task run();
    int missing = 0;
    if (!$value$plusargs("SOAK_ROUNDS=%d", rounds)) rounds = 500;
    time_mask = (env.time_width >= 32) ? 32'hFFFF_FFFF : (32'h1 << env.time_width) - 1;
    env.bring_up();
    late_checkable = 1;

    // Pool of eight meters, the last meter of the table among them
    pool.push_back(env.num_meters - 1);
    while (pool.size() < 8) begin
      int meter = $urandom_range(env.num_meters - 2);
      if (!(meter inside {pool})) pool.push_back(meter);
    end
    configure_pool();
    write_control(1);
    env.host.companion_percent = 30;
    shape_traffic();
    env.drv.enabled = 1;
    shape_hold();

    for (int round = 0; round < rounds; round++) begin
      int kind = pick_action();
      if (!metering) begin
        if (off_rounds > 0) off_rounds--;
        if (off_rounds == 0) write_control(1);
      end
      if (round % 50 == 0) env.host.companion_percent = $urandom_range(60);
      runs[kind]++;
      run_action(kind);
      if ($urandom_range(3) != 0) env.wait_cycles($urandom_range(800));
    end

    // FINAL CHECKS
    env.drv.enabled = 0;
    env.holder.set_mode(JT_HOLD_OFF);
    env.drain();
    env.check_all_meters();
    if (late_checkable) check_late();
    else $display("%s: LATE not checked at the end, TIME was loaded without an init since",
                  env.test_name);
    env.drain();

    for (int kind = 0; kind < JT_SOAK_KINDS; kind++) begin
      $display("%s: action %s ran %0d times", env.test_name, kind_name(kind), runs[kind]);
      if (runs[kind] == 0) missing++;
    end
    for (int mode = 0; mode < 5; mode++) begin
      jt_hold_mode_e pattern = jt_hold_mode_e'(mode);
      $display("%s: hold pattern %s used %0d times", env.test_name, pattern.name(),
               hold_runs[mode]);
      if (hold_runs[mode] == 0) missing++;
    end
    foreach (variants[variant])
      $display("%s: %s, %0d times", env.test_name, variant, variants[variant]);
    $display("%s: %0d rounds, %0d LATE checks, %0d resets", env.test_name, rounds, late_checks,
             env.mon.reset_count);
    env.host.report(env.test_name);
    if (missing > 0) env.fail($sformatf("%0d action kinds or hold patterns never ran", missing));
    if (env.host.errors != 0) env.fail($sformatf("%0d host errors", env.host.errors));
    if (env.host.regs.errors != 0)
      env.fail($sformatf("%0d register model errors", env.host.regs.errors));
    expect_colors("soak");
    for (int mode = 0; mode < 3; mode++)
      for (int distance = 0; distance <= 8; distance++)
        if (env.coverage.distance_hits[mode][distance] == 0)
          env.fail($sformatf("mode %0d saw no packet at distance %0d", mode, distance));
  endtask
endclass

function automatic jt_test_base jt_soak_test_create(string name, jt_env env);
  if (name == "soak") begin
    jt_test_soak test = new(env);
    return test;
  end
  return null;
endfunction
