// Top-level tests of the packet path, the sweeper and the host commands under traffic.

// Rate of about the given bytes per clock, as firmware would convert it.
function automatic void jt_rate_from_bytes(real bytes_per_clock, output int unsigned mant,
                                           output int unsigned exponent);
  real scaled = bytes_per_clock * (2.0 ** 36);
  exponent = 0;
  while (scaled / (2.0 ** exponent) > 262143.0 && exponent < 31) exponent++;
  mant = int'(scaled / (2.0 ** exponent));
  if (mant > 262143) mant = 262143;
endfunction

// BACKDOOR
// The testbench top supplies the handle, because only module code can reach the design hierarchy
// in every simulator. A counter row holds the three colors, each as packets above bytes.
virtual class jt_backdoor;
  static jt_backdoor handle;

  pure virtual task write_count_row(int meter, bit [215:0] row, output bit written);
  pure virtual task force_error_count(bit [31:0] value);

  static function bit [215:0] count_row(bit [31:0] packets[3], bit [39:0] bytes[3]);
    bit [215:0] row;
    foreach (packets[color]) row[72*color+:72] = {packets[color], bytes[color]};
    return row;
  endfunction
endclass

virtual class jt_top_test extends jt_test_base;
  function new(jt_env env);
    super.new(env);
  endfunction

  // A profile whose rates and bursts give every color under a packet most cycles.
  function jt_profile busy_profile(int mode, bit couple, bit color_aware);
    jt_profile profile = jt_profile::random(mode);
    profile.couple = couple;
    profile.color_aware = color_aware;
    profile.packet_mode = 0;
    jt_rate_from_bytes(200.0 + $urandom_range(800), profile.cir_mant, profile.cir_exp);
    jt_rate_from_bytes(200.0 + $urandom_range(800), profile.eir_mant, profile.eir_exp);

    // Some meters get more committed credit than they use, and little excess credit, so that
    // the overflow of C into the excess bucket shows in the verdicts.
    if ($urandom_range(2) == 0) begin
      jt_rate_from_bytes(2000.0 + $urandom_range(4000), profile.cir_mant, profile.cir_exp);
      jt_rate_from_bytes(0.5 + $urandom_range(5), profile.eir_mant, profile.eir_exp);
    end
    profile.cbs = $urandom_range(40000, 2000);
    profile.ebs = $urandom_range(40000, 2000);
    return profile;
  endfunction

  function void expect_colors(string what);
    foreach (env.sb.color_totals[color])
    if (env.sb.color_totals[color] == 0)
      env.fail($sformatf("%s: no packet was colored %0d", what, color));
  endfunction

  task finish_checks();
    env.drain();
    env.check_all_meters();
    env.check_late_clear();
    env.drain();
  endtask
endclass

// SMOKE
class jt_test_smoke extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    string expected = "GGGYYYRR";
    string seen[3];
    env.bring_up();
    env.sb.keep_log = 1;
    for (int mode = 0; mode < 3; mode++) begin
      jt_profile profile = new();
      profile.mode = mode;
      foreach (profile.action[color]) profile.action[color] = 1;
      profile.cir_mant = 1;
      profile.eir_mant = 1;
      profile.cbs = 3000;
      profile.ebs = (mode == 1) ? 6000 : 3000;
      env.configure_meter(mode, profile, 1);
    end
    env.set_enable(1);
    env.hold_enabled = 0;

    // Eight 1,000-byte packets per meter, green pre-color.
    env.drv.hot_meters = '{0, 1, 2};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 0;
    env.drv.out_of_range_percent = 0;
    env.drv.length_mix = 0;
    env.drv.length_min = 1000;
    env.drv.length_max = 1000;
    env.drv.precolor_max = 0;
    env.drv.fixed_distance = 3;
    env.drv.load_percent = 100;
    env.drv.enabled = 1;
    wait (env.drv.taken >= 24);
    env.drv.enabled = 0;
    env.drain();

    foreach (env.sb.log[position]) begin
      jt_packet_record record = env.sb.log[position];
      if (record.index < 3 && seen[record.index].len() < 8)
        seen[record.index] = {
          seen[record.index],
          (record.meter_color == 0) ? "G" : (record.meter_color == 1) ? "Y" : "R"
        };
    end
    foreach (seen[meter])
      if (seen[meter] != expected)
        env.fail($sformatf("meter %0d colors %s, by hand %s", meter, seen[meter], expected));
    expect_colors("smoke");
    finish_checks();
  endtask
endclass

// RANDOM
class jt_test_random extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    int hot = (env.num_meters < 8) ? env.num_meters : 8;
    int limit = env.num_meters - 2;
    env.bring_up();
    env.holder.set_mode(jt_hold_mode_e'($urandom_range(3)), $urandom_range(60, 10));
    $display("%s: hold mode %0d, %0d%%", env.test_name, env.holder.mode, env.holder.percent);

    env.drv.hot_meters.delete();
    for (int meter = 0; meter < hot; meter++) begin
      int index = (meter == 0) ? limit - 1 : $urandom_range(limit - 1);
      env.drv.hot_meters.push_back(index);
      env.configure_meter(index, busy_profile(
                          $urandom_range(2), $urandom_range(1), $urandom_range(1)), 1);
    end
    for (int meter = 0; meter < 4; meter++)
      env.configure_meter($urandom_range(limit - 1), jt_profile::random(), $urandom_range(1));
    env.write_register("METER_LIMIT", limit);
    env.drv.index_limit = env.num_meters;
    env.drv.out_of_range_percent = 3;

    // Pass ops, then metering switched on under traffic.
    env.drv.enabled = 1;
    env.wait_cycles(500);
    env.set_enable(1);
    env.wait_cycles(3000);

    // Commits, counter reads and register writes under traffic.
    for (int round = 0; round < 16; round++) begin
      int index = env.drv.hot_meters[$urandom_range(env.drv.hot_meters.size()-1)];
      int choice = $urandom_range(7);
      jt_profile profile = busy_profile($urandom_range(2), $urandom_range(1), $urandom_range(1));
      if (choice == 0) env.configure_meter(index, profile, $urandom_range(1));
      else if (choice == 1) env.read_counters(index, 1);
      else if (choice == 2) env.snapshot_meter(index);
      else if (choice == 3) env.configure_meter(index, jt_profile::random(), $urandom_range(1));
      else if (choice == 4) begin
        env.set_enable(0);
        env.wait_cycles($urandom_range(40));
        env.set_enable(1);
      end else if (choice == 5) begin
        env.write_register("METER_LIMIT", $urandom_range(env.num_meters, env.num_meters / 2));
      end else if (choice == 6) begin
        env.write_register("ERROR_COUNT", $urandom());
      end else begin
        env.write_register("SWEEP_INTERVAL", $urandom_range(env.sweep_interval_max, 1));
      end
      env.wait_cycles($urandom_range(1000, 100));

      // Counter reads of hot meters, with and without clear
      env.read_counters(env.drv.hot_meters[$urandom_range(env.drv.hot_meters.size()-1)],
                        round % 2);
      env.wait_cycles($urandom_range(1000, 100));
    end
    env.drv.enabled = 0;
    finish_checks();
    expect_colors("random");
  endtask
endclass

// SAME METER
class jt_test_same_meter extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    int meter = env.num_meters / 2 + 1;
    env.bring_up();
    env.drv.hot_meters = '{meter};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 0;
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 100;
    env.set_enable(1);
    for (int mode = 0; mode < 3; mode++) begin
      env.holder.set_mode(JT_HOLD_OFF);
      env.configure_meter(meter, busy_profile(mode, mode == 2, mode == 1), 1);
      env.drv.enabled = 1;
      env.wait_cycles(3000);
      env.holder.set_mode(JT_HOLD_SINGLE);
      env.wait_cycles(2000);
      env.holder.set_mode(JT_HOLD_RUNS);
      env.wait_cycles(2500);
      env.holder.set_mode(JT_HOLD_OFF);
      env.wait_cycles(2500);
      env.drv.enabled = 0;
      env.drain();
    end
    finish_checks();
    expect_colors("same_meter");
  endtask
endclass

// HAZARD DISTANCE
class jt_test_distance extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    int meters = 12;
    env.bring_up();
    for (int meter = 0; meter < meters; meter++)
      env.configure_meter(meter, busy_profile(meter % 3, meter[2], meter[3] ^ meter[0]), 1);
    env.set_enable(1);
    env.holder.set_mode(JT_HOLD_SINGLE);
    env.drv.load_percent = 100;
    env.drv.out_of_range_percent = 0;
    for (int distance = 0; distance <= 9; distance++) begin
      int span = (distance == 0) ? meters : distance;
      for (int group = 0; group < meters; group++) begin
        env.drv.hot_meters.delete();
        for (int position = 0; position < span; position++)
        env.drv.hot_meters.push_back((group + position) % meters);
        env.drv.fixed_distance = span;
        env.drv.enabled = 1;
        env.wait_cycles(150);
        env.drv.enabled = 0;
        env.wait_cycles(12);
      end
    end
    finish_checks();
    for (int mode = 0; mode < 3; mode++)
      for (int distance = 0; distance <= 9; distance++)
        if (env.coverage.distance_hits[mode][distance] == 0)
          env.fail($sformatf("mode %0d saw no packet at distance %0d", mode, distance));
  endtask
endclass

// FRAME LARGER THAN BOTH BURSTS
class jt_test_big_frame extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    env.bring_up();
    env.sb.keep_log = 1;
    for (int mode = 0; mode < 3; mode++) begin
      jt_profile profile = busy_profile(mode, 1, mode == 0);
      profile.cbs = 1000 + 500 * mode;
      profile.ebs = 1800;
      jt_rate_from_bytes(5.0, profile.cir_mant, profile.cir_exp);
      jt_rate_from_bytes(5.0, profile.eir_mant, profile.eir_exp);
      env.configure_meter(mode, profile, 1);
    end
    env.set_enable(1);
    env.holder.set_mode(JT_HOLD_SINGLE);
    env.drv.hot_meters = '{0, 1, 2};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 30;
    env.drv.out_of_range_percent = 0;
    env.drv.length_mix = 0;
    env.drv.length_min = 2001;
    env.drv.length_max = 16383;
    env.run_traffic(2000);
    env.drain();

    foreach (env.sb.log[position])
      if (env.sb.log[position].metered && env.sb.log[position].meter_color != JT_RED)
        env.fail($sformatf("%s was not red", env.sb.log[position].describe()));

    // The buckets must still be full, whatever the model says.
    for (int mode = 0; mode < 3; mode++) begin
      env.snapshot_meter(mode);
      if (env.last_event.snap_committed != 60'(1000 + 500 * mode) << 36 ||
          env.last_event.snap_excess != 60'(1800) << 36)
        env.fail($sformatf(
                 "meter %0d buckets %h %h are not full",
                 mode,
                 env.last_event.snap_committed,
                 env.last_event.snap_excess
                 ));
    end
    finish_checks();
  endtask
endclass

// RATE ACCURACY
class jt_test_accuracy extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    int                     rate_index;
    int                     meter = 3;
    longint                 cycles;
    real                    bits_per_second;
    jt_profile              profile = new();
    longint unsigned        commit_cycle;
    longint unsigned        snapshot_cycle;
    longint unsigned        elapsed;
    jt_wide_t               product;
    jt_wide_t               green_units;
    jt_wide_t               bound;
    bit              [59:0] committed;
    jt_host_event           snapshot;
    bit                     start_full;
    bit              [31:0] time_start;
    bit                     time_loaded;
    bit              [31:0] commit_time;

    if (!$value$plusargs("RATE=%d", rate_index)) rate_index = 15;
    time_loaded = $value$plusargs("TIME_START=%h", time_start);
    start_full = $test$plusargs("START_FULL");
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 2_000_000;
    bits_per_second = 8.0e3 * ((200.0e9 / 8.0e3) ** (rate_index / 15.0));
    profile.mode = JT_MODE_SRTCM;
    foreach (profile.action[color]) profile.action[color] = JT_ACTION_REMARK;
    jt_rate_from_bytes(bits_per_second / 8.0 / 333.0e6, profile.cir_mant, profile.cir_exp);
    jt_rate_from_bytes(bits_per_second / 8.0 / 333.0e6, profile.eir_mant, profile.eir_exp);
    profile.cbs = 24'hFFFFFF;
    profile.ebs = 24'hFFFFFF;

    // The committed bucket starts empty, so no credit is lost to its cap. With START_FULL it
    // starts full at a smaller burst instead, so that the burst term of the bound is used, and
    // the credited total is then not observable because credit is lost to the cap.
    if (start_full) begin
      profile.cbs = 24'd100_000;
      profile.ebs = 24'd100_000;
    end
    env.bring_up();
    env.hold_enabled = 0;

    // A time base loaded close to its top wraps during the run, and every meter is initialized
    // again after the load.
    if (time_loaded) begin
      env.write_register("TIME", time_start);
      env.init_command();
    end
    env.configure_meter(meter, profile, start_full);
    commit_cycle = env.last_event.op_cycle;
    commit_time = env.last_event.timestamp;
    env.set_enable(1);
    env.drv.hot_meters = '{meter};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 0;
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 100;
    env.drv.length_mix = 0;
    env.drv.length_min = 64;
    env.drv.length_max = 9216;
    env.drv.precolor_max = 0;
    env.run_traffic(int'(cycles));
    env.drain();
    env.snapshot_meter(meter);
    snapshot = env.last_event;
    snapshot_cycle = snapshot.op_cycle;
    committed = snapshot.snap_committed;
    env.read_counters(meter, 0);
    env.drain();

    elapsed = snapshot_cycle - commit_cycle;
    product = (jt_wide_t'(elapsed) * profile.cir_mant) << profile.cir_exp;
    green_units = jt_wide_t'(env.last_event.bytes[JT_GREEN]) << 36;
    bound = (jt_wide_t'(profile.cbs + 9216) << 36) + product;

    $display("accuracy rate %0d: %.4g b/s, CIR mantissa %0d exponent %0d, %0d clocks", rate_index,
             bits_per_second, profile.cir_mant, profile.cir_exp, elapsed);
    $display("accuracy rate %0d: green %0d bytes in %0d packets, bound %0d bytes", rate_index,
             env.last_event.bytes[JT_GREEN], env.last_event.packets[JT_GREEN], bound >> 36);
    $display(
        "accuracy rate %0d: credited %0d units (green bytes plus committed bucket), product %0d units",
        rate_index, green_units + committed, product);
    $display("accuracy rate %0d: offered %0d packets, yellow %0d, red %0d", rate_index,
             env.drv.taken, env.last_event.packets[JT_YELLOW], env.last_event.packets[JT_RED]);
    $display("accuracy rate %0d: time base %0d bits, %h at the commit, %h at the snapshot",
             rate_index, env.time_width, commit_time, snapshot.timestamp);

    if (snapshot.expected == null) env.fail("the snapshot was never applied to the model");
    else if (start_full) begin
      if (green_units + committed > product + (jt_wide_t'(profile.cbs) << 36))
        env.fail("green bytes and the bucket exceed the burst plus the product");
    end else if (snapshot.expected.committed_capped)
      env.fail("the committed bucket reached its cap, so the credited total is not observable");
    if (start_full) begin
      $display("accuracy rate %0d: started full at CBS %0d bytes, exact total not checked",
               rate_index, profile.cbs);
    end else if (green_units + committed != product)
      env.fail($sformatf(
               "credited tokens %0d differ from the product %0d", green_units + committed, product
               ));
    else if (snapshot.expected.committed_credit != product)
      env.fail($sformatf(
               "model credited %0d, product %0d", snapshot.expected.committed_credit, product));
    if (green_units > bound)
      env.fail("green bytes exceed CBS plus one frame plus CIR times elapsed");
    if (time_loaded && snapshot.timestamp >= commit_time)
      env.fail("the time base did not wrap between the commit and the snapshot");
    finish_checks();
  endtask
endclass

// SWEEP INTERVAL EQUIVALENCE
class jt_test_sweep_equivalence extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run_phase(int unsigned interval, int unsigned seed, jt_profile profiles[],
                 output jt_packet_record log[$], output bit [39:0] counts[][6]);
    env.bring_up(interval);
    env.sb.keep_log = 1;
    env.sb.log.delete();
    foreach (profiles[meter]) env.configure_meter(meter, profiles[meter], 1);
    env.set_enable(1);
    env.drv.hot_meters.delete();
    foreach (profiles[meter]) env.drv.hot_meters.push_back(meter);
    env.drv.out_of_range_percent = 0;
    env.holder.set_mode(JT_HOLD_RUNS);
    // Traffic starts at the same time-base value in both runs.
    wait (env.mon.last_time >= 4000);
    env.start_traffic_seeded(seed);
    env.wait_cycles(30000);
    env.drv.enabled = 0;
    env.drain();
    counts = new[profiles.size()];
    foreach (profiles[meter]) begin
      env.read_counters(meter, 0);
      foreach (env.last_event.packets[color]) begin
        counts[meter][color]   = env.last_event.packets[color];
        counts[meter][color+3] = env.last_event.bytes[color];
      end
      env.snapshot_meter(meter);
    end
    env.drain();
    log = env.sb.log;
    env.sb.keep_log = 0;
  endtask

  task run();
    jt_profile profiles[] = new[8];
    jt_packet_record first[$];
    jt_packet_record second[$];
    bit [39:0] first_counts[][6];
    bit [39:0] second_counts[][6];
    int unsigned seed = $urandom();
    foreach (profiles[meter]) profiles[meter] = busy_profile(meter % 3, meter[1], meter[2]);

    run_phase(1, seed, profiles, first, first_counts);
    run_phase(env.sweep_interval_max, seed, profiles, second, second_counts);

    if (first.size() != second.size() || first.size() == 0)
      env.fail($sformatf(
               "%0d packets at interval 1, %0d at the maximum", first.size(), second.size()));
    foreach (first[position]) begin
      if (position >= second.size()) break;
      if (first[position].timestamp != second[position].timestamp ||
          first[position].tag != second[position].tag ||
          first[position].delivered_color != second[position].delivered_color ||
          first[position].delivered_drop != second[position].delivered_drop) begin
        env.fail($sformatf(
                 "verdicts differ: %s color %0d drop %0d, then %s color %0d drop %0d",
                 first[position].describe(),
                 first[position].delivered_color,
                 first[position].delivered_drop,
                 second[position].describe(),
                 second[position].delivered_color,
                 second[position].delivered_drop
                 ));
        break;
      end
    end
    foreach (first_counts[meter])
      if (first_counts[meter] != second_counts[meter])
        env.fail($sformatf("meter %0d counters differ between the two intervals", meter));
    $display("%s: %0d verdicts compared between sweep intervals 1 and %0d", env.test_name,
             first.size(), env.sweep_interval_max);
    env.check_late_clear();
  endtask
endclass

// IDLE METER ACROSS A TIME-BASE WRAP
class jt_test_wrap extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    int              meter = env.num_meters - 1;
    jt_profile       profile = busy_profile(JT_MODE_RFC4115, 1, 0);
    longint unsigned wrap = longint'(1) << env.time_width;
    longint unsigned idle_from;
    int              hold_percent;
    int              burst_running;
    int              burst_held;

    env.bring_up(env.sweep_interval_max);
    profile.cbs = 24'hFFFFFF;
    profile.ebs = 24'hFFFFFF;
    jt_rate_from_bytes(3.0, profile.cir_mant, profile.cir_exp);
    jt_rate_from_bytes(1.0, profile.eir_mant, profile.eir_exp);
    env.configure_meter(meter, profile, 0);
    for (int other = 0; other < 4; other++)
      env.configure_meter(other, busy_profile(other % 3, 1, 1), 1);
    env.set_enable(1);

    // A few packets to the meter, then none while the time base wraps.
    env.drv.out_of_range_percent = 0;
    env.drv.hot_meters = '{meter};
    env.drv.hot_percent = 100;
    env.run_traffic(200);
    idle_from = env.mon.cycle;
    if (!$value$plusargs("HOLD_PERCENT=%d", hold_percent)) hold_percent = 75;
    env.holder.set_mode(JT_HOLD_PERCENT, hold_percent);

    // Holds in long bursts put every expiry of the sweep timer into a held stretch. Each
    // running stretch then has to serve all the sweeps owed since the last one.
    if ($value$plusargs("HOLD_RUNNING=%d", burst_running) &&
        $value$plusargs("HOLD_HELD=%d", burst_held))
      env.holder.set_burst(burst_running, burst_held);
    env.drv.hot_meters = '{0, 1, 2, 3};
    env.drv.repeat_percent = 0;
    env.drv.index_limit = 4;
    env.drv.load_percent = 20;
    env.drv.enabled = 1;
    wait (env.mon.cycle >= idle_from + wrap + wrap / 16);
    env.drv.enabled = 0;

    // Back to the meter with maximum frames, so the verdicts show how much credit it kept.
    env.drv.hot_meters = '{meter};
    env.drv.index_limit = env.num_meters;
    env.drv.load_percent = 100;
    env.drv.length_mix = 0;
    env.drv.length_min = 16383;
    env.drv.length_max = 16383;
    env.run_traffic(3000);
    env.holder.set_mode(JT_HOLD_OFF);
    finish_checks();
    expect_colors("wrap");
  endtask
endclass

// WORST UPSTREAM
class jt_test_worst_upstream extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    longint unsigned pass_clocks = longint'(env.num_meters) * env.sweep_interval_max;
    longint unsigned start;
    int commands = 0;
    env.bring_up(env.sweep_interval_max);
    for (int meter = 0; meter < env.num_meters && meter < 16; meter++)
      env.configure_meter(meter, busy_profile(meter % 3, meter[2], meter[3]), 1);
    env.set_enable(1);
    env.drv.worst_upstream = 1;
    env.drv.out_of_range_percent = 0;
    env.drv.index_limit = (env.num_meters < 16) ? env.num_meters : 16;
    env.drv.enabled = 1;
    start = env.mon.cycle;
    while (env.mon.cycle < start + pass_clocks + pass_clocks / 8) begin
      int meter = $urandom_range(env.drv.index_limit - 1);
      case ($urandom_range(
          2
      ))
        0: env.snapshot_meter(meter);
        1: env.read_counters(meter, $urandom_range(1));
        default: env.configure_meter(meter, busy_profile(meter % 3, 1, 0), $urandom_range(1));
      endcase
      commands++;
    end
    env.drv.enabled = 0;
    $display("%s: %0d host commands over %0d clocks", env.test_name, commands,
             env.mon.cycle - start);
    finish_checks();
  endtask
endclass

// FULL SIZE
class jt_test_full_size extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    env.bring_up();
    env.drv.hot_meters.delete();
    for (int meter = 0; meter < 16; meter++) begin
      int index = (meter == 0) ? env.num_meters - 1 : $urandom_range(env.num_meters - 1);
      env.drv.hot_meters.push_back(index);
      env.configure_meter(index, busy_profile(meter % 3, meter[1], meter[2]), 1);
    end
    env.set_enable(1);
    env.holder.set_mode(JT_HOLD_SINGLE);
    env.drv.enabled = 1;
    for (int round = 0; round < 6; round++) begin
      env.wait_cycles(3000);
      env.read_counters(env.drv.hot_meters[$urandom_range(15)], 1);
    end
    env.drv.enabled = 0;
    finish_checks();
    expect_colors("full_size");
  endtask
endclass

// COMMITS AND COUNTER CLEARS IN THE HAZARD WINDOW
class jt_test_commit_window extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    int meter = 5 % env.num_meters;
    env.bring_up();
    env.configure_meter(meter, busy_profile(0, 0, 0), 1);
    env.set_enable(1);
    env.drv.hot_meters = '{meter};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 0;
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 100;
    env.holder.set_mode(JT_HOLD_SINGLE);
    env.drv.enabled = 1;
    for (int round = 0; round < 30; round++) begin
      env.holder.set_mode(jt_hold_mode_e'($urandom_range(2)));
      env.wait_cycles($urandom_range(300, 20));
      if (round % 2 == 0)
        env.configure_meter(meter, busy_profile(round % 3, $urandom_range(1), $urandom_range(1)),
                            $urandom_range(1));
      else env.read_counters(meter, 1);
    end
    env.drv.enabled = 0;
    finish_checks();
  endtask
endclass

// REGISTER WRITES AGAINST DESCRIPTORS IN THE SAME CYCLE
class jt_test_register_timing extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_profile profile = new();
    env.bring_up();

    // Metered packets are green, pass ops keep their yellow pre-color or are red.
    foreach (profile.action[color]) profile.action[color] = JT_ACTION_REMARK;
    profile.cbs = 24'hFFFFFF;
    profile.cir_mant = 262143;
    profile.cir_exp = 31;
    env.configure_meter(1, profile, 1);
    env.drv.hot_meters = '{1};
    env.drv.hot_percent = 100;
    env.drv.repeat_percent = 0;
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 90;
    env.drv.precolor_max = 1;
    env.holder.set_mode(JT_HOLD_SINGLE);
    env.drv.enabled = 1;

    for (int trial = 0; trial < 40; trial++) begin
      env.set_enable(1);
      env.wait_cycles($urandom_range(5));
      env.set_enable(0);
      env.wait_cycles($urandom_range(5));
    end

    env.set_enable(1);
    for (int trial = 0; trial < 40; trial++) begin
      env.write_register("METER_LIMIT", 1);
      env.wait_cycles($urandom_range(5));
      env.write_register("METER_LIMIT", 2);
      env.wait_cycles($urandom_range(5));
    end

    // Every descriptor is out of range, and the count is read with traffic stopped.
    env.write_register("METER_LIMIT", 1);
    env.holder.set_mode(JT_HOLD_OFF);
    env.drv.load_percent = 50;
    for (int trial = 0; trial < 40; trial++) begin
      env.drv.enabled = 1;
      env.wait_cycles($urandom_range(30, 5));
      env.write_register("ERROR_COUNT", 0);
      env.wait_cycles($urandom_range(3));
      env.drv.enabled = 0;
      env.drain();
      env.check_error_count();
    end
    finish_checks();
  endtask
endclass

// TIME-BASE LOAD AND WRAP
class jt_test_time_load extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    bit [31:0] mask = (env.time_width >= 32) ? 32'hFFFF_FFFF : (32'h1 << env.time_width) - 1;
    env.bring_up();
    env.write_register("TIME", (32'h0 - 32'd20000) & mask);

    // Every meter is initialized again after the load, so none can see a late elapsed time.
    env.init_command();
    env.drv.hot_meters.delete();
    for (int meter = 0; meter < 8; meter++) begin
      int index = $urandom_range(env.num_meters - 1);
      env.drv.hot_meters.push_back(index);
      env.configure_meter(index, busy_profile(meter % 3, meter[1], meter[2]), 1);
    end
    env.set_enable(1);
    env.write_register("TIME", 0, 0);
    env.holder.set_mode(JT_HOLD_RUNS);
    env.drv.out_of_range_percent = 0;
    env.drv.enabled = 1;

    // Commits under traffic place the loaded time base against the packets around them.
    for (int round = 0; round < 10; round++) begin
      env.wait_cycles($urandom_range(3000, 1000));
      env.configure_meter(env.drv.hot_meters[round%8], busy_profile(round % 3, 1, 0), round[0]);
    end
    env.wait_cycles(10000);
    env.drv.enabled = 0;
    if (env.mon.last_time > 32'h0010_0000)
      env.fail($sformatf("the time base did not wrap, it reads %h", env.mon.last_time));
    finish_checks();
  endtask
endclass

// MODEL AGAINST HAND-WORKED VALUES
class jt_test_model_check extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_model_check check = new();
    int mismatches = check.run();
    if (mismatches != 0)
      env.fail($sformatf("%0d model results differ from the hand-worked values", mismatches));
    else $display("%s: every hand-worked value matches the model", env.test_name);
  endtask
endclass

// RESET UNDER TRAFFIC
class jt_test_reset_traffic extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task configure_and_enable();
    env.drv.hot_meters.delete();
    for (int meter = 0; meter < 4; meter++) begin
      int index = $urandom_range(env.num_meters - 1);
      env.drv.hot_meters.push_back(index);
      env.configure_meter(index, busy_profile(meter % 3, 1, meter[0]), 1);
    end
    env.set_enable(1);
  endtask

  task run();
    env.bring_up();
    configure_and_enable();
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 90;
    env.drv.enabled = 1;
    for (int round = 0; round < 3; round++) begin
      bit [31:0] id;
      bit [ 1:0] response;
      env.holder.set_mode(jt_hold_mode_e'(round));
      env.wait_cycles($urandom_range(3000, 500));

      // Descriptors stay offered through the reset, so one is taken in the first cycle after it.
      env.reset_dut($urandom_range(6, 1));
      env.host.random_timing = 0;
      env.host.read(env.host.reg_offset("ID"), id, response);
      env.host.random_timing = 1;
      if (response != 2'b00 || id != 32'h4A54434D)
        env.fail($sformatf("ID read after reset gave %h, response %0d", id, response));

      // One reset lands in the middle of init.
      if (round == 1) begin
        env.wait_cycles(env.num_meters / 2);
        env.reset_dut(2);
      end
      env.wait_init();
      configure_and_enable();
    end
    env.wait_cycles(2000);
    env.drv.enabled = 0;
    if (env.mon.reset_count != 4) env.fail($sformatf("%0d resets seen", env.mon.reset_count));
    finish_checks();
  endtask
endclass

// INIT COMMAND UNDER TRAFFIC
class jt_test_init_traffic extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    env.bring_up();
    env.drv.hot_meters.delete();
    for (int meter = 0; meter < 6; meter++) begin
      env.drv.hot_meters.push_back(meter);
      env.configure_meter(meter, busy_profile(meter % 3, 1, meter[0]), 1);
    end
    env.set_enable(1);
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 100;
    env.drv.repeat_percent = 60;
    env.holder.set_mode(JT_HOLD_SINGLE);
    env.drv.enabled = 1;
    env.wait_cycles(3000);

    // Metering off and init at once, with the same meters still offered.
    env.host.random_timing = 0;
    env.set_enable(0);
    env.init_command();
    env.host.random_timing = 1;
    env.check_all_meters();

    for (int meter = 0; meter < 6; meter++)
      env.configure_meter(meter, busy_profile(meter % 3, 0, meter[1]), 1);
    env.set_enable(1);
    env.wait_cycles(3000);
    env.drv.enabled = 0;
    finish_checks();
  endtask
endclass

// COUNTER WRAP
class jt_test_count_wrap extends jt_top_test;
  int        meters         [$];
  bit [31:0] loaded_packets [4] [3];
  bit [39:0] loaded_bytes   [4] [3];

  function new(jt_env env);
    super.new(env);
  endfunction

  // Rows are loaded with no op of the meters in flight, in the design and in the model at once.
  task preload(int round);
    env.drv.enabled = 0;
    env.drain();
    env.wait_cycles(100);
    if (!env.sb.idle()) env.fail("counters loaded with ops still pending");
    foreach (meters[position]) begin
      bit [31:0] packets[3];
      bit [39:0] bytes  [3];
      bit        written;
      foreach (packets[color]) begin
        case (round % 3)
          0: begin
            packets[color] = 32'hFFFF_FFFF - $urandom_range(3);
            bytes[color]   = 40'hFF_FFFF_FFFF - $urandom_range(2000);
          end
          1: begin
            packets[color] = '1;
            bytes[color]   = '1;
          end
          default: begin
            packets[color] = $urandom();
            bytes[color]   = {8'($urandom()), 32'($urandom())};
          end
        endcase
        loaded_packets[position][color] = packets[color];
        loaded_bytes[position][color]   = bytes[color];
      end
      jt_backdoor::handle.write_count_row(meters[position], jt_backdoor::count_row(packets, bytes),
                                          written);
      if (!written) begin
        env.fail("the counter memory of this build cannot be loaded");
        return;
      end
      env.model.preload_counts(meters[position], packets, bytes);
    end
    foreach (meters[position]) env.read_counters(meters[position], 0);
  endtask

  // Every color must have crossed the wrap of its packet and byte counts in some meter.
  task check_wrapped(int skip_position);
    int packets_wrapped[3];
    int bytes_wrapped  [3];
    foreach (meters[position]) begin
      jt_meter_state state = env.model.state(meters[position]);
      if (position == skip_position) continue;
      foreach (packets_wrapped[color]) begin
        if (state.packets[color] < loaded_packets[position][color]) packets_wrapped[color]++;
        if (state.bytes[color] < loaded_bytes[position][color]) bytes_wrapped[color]++;
      end
    end
    $display("%s: wrapped packet counts %0d/%0d/%0d, byte counts %0d/%0d/%0d", env.test_name,
             packets_wrapped[0], packets_wrapped[1], packets_wrapped[2], bytes_wrapped[0],
             bytes_wrapped[1], bytes_wrapped[2]);
    foreach (packets_wrapped[color])
      if (packets_wrapped[color] == 0 || bytes_wrapped[color] == 0)
        env.fail($sformatf(
                 "color %0d wrapped %0d packet and %0d byte counts",
                 color,
                 packets_wrapped[color],
                 bytes_wrapped[color]
                 ));
  endtask

  task run();
    env.bring_up();
    while (meters.size() < 4) begin
      int index = (meters.size() == 0) ? env.num_meters - 1 : $urandom_range(env.num_meters - 1);
      if (index inside {meters}) continue;
      meters.push_back(index);
      env.configure_meter(index, busy_profile(meters.size() % 3, $urandom_range(1),
                                              $urandom_range(1)), 1);
    end
    env.set_enable(1);
    env.drv.hot_meters = meters;
    env.drv.hot_percent = 100;
    env.drv.out_of_range_percent = 0;
    env.drv.load_percent = 80;
    env.holder.set_mode(JT_HOLD_SINGLE);

    for (int round = 0; round < 6; round++) begin
      int cleared = -1;
      preload(round);
      env.drv.enabled = 1;

      // A clear at the top of every count, racing the first packets.
      if (round % 3 == 1) begin
        cleared = 0;
        env.read_counters(meters[cleared], 1);
      end

      // Plain reads under traffic, across the wrap
      for (int read = 0; read < 6; read++) begin
        env.wait_cycles($urandom_range(600, 200));
        env.read_counters(meters[$urandom_range(meters.size() - 1)], 0);
      end
      env.drv.enabled = 0;
      env.drain();
      if (round % 3 != 2) check_wrapped(cleared);

      // Read-and-clear under traffic, then the counts that follow it
      env.drv.enabled = 1;
      foreach (meters[position]) begin
        env.wait_cycles($urandom_range(200, 10));
        env.read_counters(meters[position], 1);
      end
      env.wait_cycles(300);
      env.read_counters(meters[$urandom_range(meters.size() - 1)], 0);
    end
    env.drv.enabled = 0;
    finish_checks();
    expect_colors("count_wrap");
  endtask
endclass

// ERROR COUNT SATURATION
class jt_test_error_saturate extends jt_top_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  // Metering stays on, so every descriptor taken as a pass op is out of range.
  function longint unsigned out_of_range_taken();
    return env.mon.taken - env.mon.taken_metered;
  endfunction

  static function bit [31:0] saturated(longint unsigned count);
    return (count > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(count);
  endfunction

  task expect_count(bit [31:0] expected, string when);
    bit [31:0] count;
    env.read_register("ERROR_COUNT", count);
    if (count != expected)
      env.fail($sformatf("ERROR_COUNT %h %s, expected %h", count, when, expected));
  endtask

  task quiet();
    env.drv.enabled = 0;
    env.drain();
    env.wait_cycles(20);
  endtask

  task run();
    bit [31:0] start = 32'hFFFF_FFFB;
    int limit = env.num_meters / 2;
    longint unsigned base;
    bit [31:0] expected;
    int steps = 0;

    env.bring_up();
    env.configure_meter(0, busy_profile(0, 0, 0), 1);
    env.write_register("METER_LIMIT", limit);
    env.set_enable(1);
    env.drv.index_limit = limit;
    env.drv.hot_meters = '{0};
    env.drv.out_of_range_percent = 100;
    env.drv.load_percent = 5;
    env.holder.set_mode(JT_HOLD_SINGLE);

    // Close to the top, at a quiet point
    quiet();
    jt_backdoor::handle.force_error_count(start);
    env.mon.error_count = start;
    base = out_of_range_taken();
    expect_count(start, "after the force");

    // One descriptor at a time up to the top
    expected = start;
    while (expected != 32'hFFFF_FFFF && steps < 10) begin
      longint unsigned taken = env.mon.taken;
      env.drv.enabled = 1;
      wait (env.mon.taken != taken);
      quiet();
      expected = saturated(longint'(start) + out_of_range_taken() - base);
      expect_count(expected, $sformatf("after %0d errors", out_of_range_taken() - base));
      $display("%s: %0d errors after the force, ERROR_COUNT expected %h", env.test_name,
               out_of_range_taken() - base, expected);
      steps++;
    end
    if (expected != 32'hFFFF_FFFF) env.fail("the count never reached the top");

    // Further errors leave it at the top, read under traffic and after
    env.drv.load_percent = 40;
    env.drv.enabled = 1;
    for (int read = 0; read < 10; read++) begin
      env.wait_cycles($urandom_range(100, 10));
      expect_count(32'hFFFF_FFFF, "under errors at the top");
    end
    quiet();
    expect_count(32'hFFFF_FFFF, $sformatf("after %0d errors", out_of_range_taken() - base));
    if (out_of_range_taken() - base < 100)
      env.fail($sformatf("only %0d errors were sent", out_of_range_taken() - base));

    // A write clears it whatever the data
    env.write_register("ERROR_COUNT", 32'hFFFF_FFFF);
    expect_count(0, "after the clear");
    base = out_of_range_taken();
    env.drv.load_percent = 10;
    env.run_traffic($urandom_range(600, 200));
    quiet();
    expect_count(saturated(out_of_range_taken() - base), "after errors since the clear");

    // A clear under errors, checked against the monitor's count
    env.drv.load_percent = 60;
    env.drv.enabled = 1;
    env.wait_cycles($urandom_range(300, 50));
    env.write_register("ERROR_COUNT", $urandom());
    env.wait_cycles($urandom_range(300, 50));
    quiet();
    env.check_error_count();
    finish_checks();
  endtask
endclass

function automatic jt_test_base jt_test_create(string name, jt_env env);
  case (name)
    "smoke": begin
      jt_test_smoke test = new(env);
      return test;
    end
    "random": begin
      jt_test_random test = new(env);
      return test;
    end
    "same_meter": begin
      jt_test_same_meter test = new(env);
      return test;
    end
    "distance": begin
      jt_test_distance test = new(env);
      return test;
    end
    "big_frame": begin
      jt_test_big_frame test = new(env);
      return test;
    end
    "accuracy": begin
      jt_test_accuracy test = new(env);
      return test;
    end
    "sweep_equivalence": begin
      jt_test_sweep_equivalence test = new(env);
      return test;
    end
    "wrap": begin
      jt_test_wrap test = new(env);
      return test;
    end
    "worst_upstream": begin
      jt_test_worst_upstream test = new(env);
      return test;
    end
    "full_size": begin
      jt_test_full_size test = new(env);
      return test;
    end
    "commit_window": begin
      jt_test_commit_window test = new(env);
      return test;
    end
    "register_timing": begin
      jt_test_register_timing test = new(env);
      return test;
    end
    "time_load": begin
      jt_test_time_load test = new(env);
      return test;
    end
    "model_check": begin
      jt_test_model_check test = new(env);
      return test;
    end
    "reset_traffic": begin
      jt_test_reset_traffic test = new(env);
      return test;
    end
    "init_traffic": begin
      jt_test_init_traffic test = new(env);
      return test;
    end
    "count_wrap": begin
      jt_test_count_wrap test = new(env);
      return test;
    end
    "error_saturate": begin
      jt_test_error_saturate test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
