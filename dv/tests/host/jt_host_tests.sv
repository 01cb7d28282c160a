// Host-port tests of the policer, written from the interface specification.

localparam bit [1:0] JT_HOST_OKAY = 2'b00;
localparam bit [1:0] JT_HOST_SLVERR = 2'b10;

typedef struct {
  string       name;
  int unsigned offset;
  bit          writable;
} jt_host_register_t;

virtual class jt_host_test extends jt_test_base;
  jt_axi_host             host;
  int                     num_meters;
  int                     time_width;
  int                     idle_gap;
  bit              [31:0] time_mask;
  int unsigned            interval_max;

  // WATCHED METER
  int                     watch_meter;
  longint unsigned        watch_cycles  [$];  // monitor cycles of metered packets to the meter
  longint unsigned        watch_packets;
  longint unsigned        watch_bytes;
  int                     watch_adjust;
  bit                     watch_running;

  function new(jt_env env);
    super.new(env);
    host = env.host;
    num_meters = env.num_meters;
    time_width = env.time_width;
    idle_gap = env.idle_gap;
    host.num_meters = num_meters;
    host.idle_gap = idle_gap;
    time_mask = (time_width >= 32) ? 32'hFFFF_FFFF : (32'h1 << time_width) - 1;
    interval_max = (1 << (time_width - 3)) / num_meters - 2 * idle_gap;
    watch_meter = -1;
  endfunction

  // CHECKS
  function void check(bit condition, string message);
    if (!condition) env.fail(message);
  endfunction

  function void check_value(string what, longint unsigned seen, longint unsigned expected);
    if (seen == expected) return;
    env.fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function string resp_name(bit [1:0] resp);
    case (resp)
      JT_HOST_OKAY: return "OKAY";
      JT_HOST_SLVERR: return "SLVERR";
      2'b01: return "EXOKAY";
      default: return "no response";
    endcase
  endfunction

  task write_expect(int unsigned offset, bit [31:0] data, bit [1:0] expected, string what,
                    bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    string message;
    host.write(offset, data, resp, strb);
    if (resp === expected) return;
    message = $sformatf("%s: write 0x%08h strb %b to 0x%03h", what, data, strb, offset);
    env.fail({message, " answered ", resp_name(resp), ", expected ", resp_name(expected)});
  endtask

  task write_named(string name, bit [31:0] data, bit [1:0] expected, bit [3:0] strb = 4'hf);
    write_expect(host.reg_offset(name), data, expected, name, strb);
  endtask

  task read_expect(int unsigned offset, bit [31:0] expected, bit [1:0] expected_resp, string what);
    bit    [31:0] data;
    bit    [ 1:0] resp;
    string        message;
    host.read(offset, data, resp);
    if (resp === expected_resp && data === expected) return;
    message = $sformatf("%s: read of 0x%03h gave 0x%08h %s", what, offset, data, resp_name(resp));
    env.fail({message, $sformatf(", expected 0x%08h ", expected), resp_name(expected_resp)});
  endtask

  task read_named(string name, bit [31:0] expected);
    read_expect(host.reg_offset(name), expected, JT_HOST_OKAY, name);
  endtask

  task read_value(string name, output bit [31:0] data);
    bit [1:0] resp;
    host.read(host.reg_offset(name), data, resp);
    if (resp !== JT_HOST_OKAY) env.fail($sformatf("read of %s answered %s", name, resp_name(resp)));
  endtask

  task read_status(output bit [31:0] status);
    read_value("STATUS", status);
  endtask

  function bit [31:0] command_word(int opcode, int meter);
    return host.command_word(opcode, meter);
  endfunction

  // STIMULUS SETTINGS
  function void quiet_traffic();
    env.drv.enabled = 0;
    env.drv.worst_upstream = 0;
    env.drv.load_percent = 70;
    env.drv.repeat_percent = 40;
    env.drv.hot_percent = 80;
    env.drv.fixed_distance = 0;
    env.drv.out_of_range_percent = 0;
    env.drv.index_limit = num_meters;
    env.drv.length_mix = 1;
    env.drv.precolor_max = 3;
    env.holder.set_mode(JT_HOLD_OFF);
  endfunction

  // Every descriptor goes to the given meters, with one idle slot in every G unheld cycles.
  function void full_traffic(int meters[$]);
    env.drv.worst_upstream = 1;
    env.drv.out_of_range_percent = 0;
    env.drv.repeat_percent = 0;
    env.drv.hot_meters = meters;
    env.drv.hot_percent = 100;
    env.drv.enabled = 1;
  endfunction

  // WATCHED METER SAMPLER
  // Samples the descriptor ports like the monitor and reads the monitor's cycle count between
  // edges, where it is stable.
  task start_watch(int meter, int length_adjust);
    watch_meter  = meter;
    watch_adjust = length_adjust;
    watch_cycles.delete();
    watch_packets = 0;
    watch_bytes   = 0;
    if (watch_running) return;
    watch_running = 1;
    fork
      forever begin
        bit taken;
        int length;
        @(env.vif.monitor_cb);
        taken = env.vif.monitor_cb.rst_n === 1'b1 && !env.vif.monitor_cb.hold &&
            env.vif.monitor_cb.valid && watch_meter >= 0 &&
            env.vif.monitor_cb.index == watch_meter;
        length = env.vif.monitor_cb.length;
        @(negedge env.vif.clk);
        if (taken && env.mon.enable && watch_meter < env.mon.meter_limit) begin
          int adjusted = length + watch_adjust;
          watch_cycles.push_back(env.mon.cycle);
          watch_packets++;
          watch_bytes += (adjusted < 0) ? 0 : adjusted;
        end
      end
    join_none
  endtask

  function bit packet_between(longint unsigned first, longint unsigned last);
    foreach (watch_cycles[position])
    if (watch_cycles[position] >= first && watch_cycles[position] <= last) return 1;
    return 0;
  endfunction

  // HOST OPS WITH THE SCOREBOARD
  // A commit handed to the scoreboard at its reported time. The event is returned for checks.
  task commit_meter(int meter, jt_profile profile, bit init, output jt_host_event event_item);
    bit accepted;
    int opcode = host.const_value(init ? "JT_CMD_COMMIT_INIT" : "JT_CMD_COMMIT");
    env.stage_profile(profile);
    event_item = env.sb.open_event(JT_EVENT_COMMIT, meter, env.mon.cycle);
    event_item.profile = profile.copy();
    event_item.init = init;
    event_item.check_snapshot = 1;
    env.run_command(opcode, meter, event_item, accepted);
    if (!accepted) begin
      event_item = null;
      return;
    end
    env.read_snapshot(event_item);
    env.sb.resolve_event(event_item, env.mon.cycle_of(event_item.timestamp), event_item.timestamp);
  endtask

  function string color_name(int color);
    case (color)
      JT_GREEN:  return "GREEN";
      JT_YELLOW: return "YELLOW";
      default:   return "RED";
    endcase
  endfunction

  task count_meter(int meter, bit clear, output jt_host_event event_item);
    bit accepted;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] packets;
    int opcode = host.const_value(clear ? "JT_CMD_COUNT_READ_CLEAR" : "JT_CMD_COUNT_READ");
    jt_host_event item = env.sb.open_event(JT_EVENT_COUNT, meter, env.mon.cycle);
    item.clear = clear;
    event_item = null;
    env.run_command(opcode, meter, item, accepted);
    if (!accepted) return;
    for (int color = 0; color < 3; color++) begin
      string prefix = {"COUNT_", color_name(color)};
      env.read_register({prefix, "_PACKETS"}, packets);
      env.read_register({prefix, "_BYTES_LO"}, low);
      env.read_register({prefix, "_BYTES_HI"}, high);
      check(high[31:8] == 0, $sformatf("%s_BYTES_HI reserved bits %h", prefix, high));
      item.packets[color] = packets;
      item.bytes[color]   = {high[7:0], low};
    end
    env.sb.resolve_event(item, env.mon.cycle_of(item.timestamp), item.timestamp);
    event_item = item;
  endtask

  // Init on command while metering is off, after which the model starts from zero.
  task init_table();
    bit [1:0] resp;
    host.command(host.const_value("JT_CMD_INIT"), 0, resp);
    check(resp === JT_HOST_OKAY, $sformatf("init command answered %s", resp_name(resp)));
    host.wait_init_done();
    settle_model();
  endtask

  // Init zeroes every meter. Packets metered before it must reach the model first.
  task settle_model();
    int waited = 0;
    while (env.sb.events.size() != 0 || has_metered_pending()) begin
      @(posedge env.vif.clk);
      if (++waited > 10000) begin
        env.fail("metered packets still unapplied after init");
        break;
      end
    end
    env.model.reset();
  endtask

  function bit has_metered_pending();
    foreach (env.sb.pending_packets[position])
    if (env.sb.pending_packets[position].metered) return 1;
    return 0;
  endfunction

  function jt_profile profile_of(int mode, int unsigned cbs, int unsigned ebs,
                                 int unsigned cir_mant, int unsigned cir_exp, int unsigned eir_mant,
                                 int unsigned eir_exp);
    jt_profile profile = new();
    profile.mode = mode;
    profile.couple = (mode == JT_MODE_RFC4115);
    profile.color_aware = 0;
    profile.packet_mode = 0;
    profile.action[JT_GREEN] = JT_ACTION_REMARK;
    profile.action[JT_YELLOW] = JT_ACTION_REMARK;
    profile.action[JT_RED] = JT_ACTION_DROP;
    profile.length_adjust = 0;
    profile.cir_mant = cir_mant;
    profile.cir_exp = cir_exp;
    profile.eir_mant = eir_mant;
    profile.eir_exp = eir_exp;
    profile.cbs = cbs;
    profile.ebs = ebs;
    return profile;
  endfunction

  task finish_traffic();
    env.drv.enabled = 0;
    env.holder.set_mode(JT_HOLD_OFF);
    env.drain();
  endtask
endclass

// REGISTER ACCESS
class jt_host_regs_access extends jt_host_test;
  jt_host_register_t registers[$];

  function new(jt_env env);
    super.new(env);
  endfunction

  function void add(string name, int unsigned offset, bit writable);
    jt_host_register_t entry;
    entry.name = name;
    entry.offset = offset;
    entry.writable = writable;
    registers.push_back(entry);
  endfunction

  // The register map as the specification gives it.
  function void build_map();
    string colors[3] = '{"GREEN", "YELLOW", "RED"};
    add("ID", 'h000, 0);
    add("BUILD", 'h004, 0);
    add("CONTROL", 'h008, 1);
    add("STATUS", 'h00C, 1);
    add("METER_LIMIT", 'h010, 1);
    add("SWEEP_INTERVAL", 'h014, 1);
    add("TIME", 'h018, 1);
    add("ERROR_COUNT", 'h01C, 1);
    add("COMMAND", 'h020, 1);
    add("COMMAND_TIME", 'h024, 0);
    add("PROFILE_MODE", 'h040, 1);
    add("PROFILE_CIR", 'h044, 1);
    add("PROFILE_EIR", 'h048, 1);
    add("PROFILE_CBS", 'h04C, 1);
    add("PROFILE_EBS", 'h050, 1);
    add("SNAP_MODE", 'h080, 0);
    add("SNAP_CIR", 'h084, 0);
    add("SNAP_EIR", 'h088, 0);
    add("SNAP_CBS", 'h08C, 0);
    add("SNAP_EBS", 'h090, 0);
    add("SNAP_COMMITTED_LO", 'h094, 0);
    add("SNAP_COMMITTED_HI", 'h098, 0);
    add("SNAP_EXCESS_LO", 'h09C, 0);
    add("SNAP_EXCESS_HI", 'h0A0, 0);
    add("SNAP_TIME", 'h0A4, 0);
    foreach (colors[color]) begin
      add({"COUNT_", colors[color], "_PACKETS"}, 'h0C0 + 12 * color, 0);
      add({"COUNT_", colors[color], "_BYTES_LO"}, 'h0C4 + 12 * color, 0);
      add({"COUNT_", colors[color], "_BYTES_HI"}, 'h0C8 + 12 * color, 0);
    end
  endfunction

  function bit mapped(int unsigned offset);
    foreach (registers[position]) if (registers[position].offset == offset) return 1;
    return 0;
  endfunction

  function void check_constant(string name, int unsigned expected);
    check_value({"header ", name}, host.const_value(name), expected);
  endfunction

  // HEADER
  task check_header();
    foreach (registers[position]) begin
      string name = registers[position].name;
      check_value({"header JT_REG_", name}, jt_reg_offset(name), registers[position].offset);
    end
    check_constant("JT_ID_VALUE", 32'h4A54434D);
    check_constant("JT_CMD_SNAPSHOT", 1);
    check_constant("JT_CMD_COMMIT", 2);
    check_constant("JT_CMD_COMMIT_INIT", 3);
    check_constant("JT_CMD_COUNT_READ", 4);
    check_constant("JT_CMD_COUNT_READ_CLEAR", 5);
    check_constant("JT_CMD_INIT", 6);
    check_constant("JT_CONTROL_ENABLE", 32'h1);
    check_constant("JT_STATUS_INIT_BUSY", 32'h1);
    check_constant("JT_STATUS_CMD_BUSY", 32'h2);
    check_constant("JT_STATUS_LATE", 32'h4);
    check_constant("JT_RESP_OKAY", 0);
    check_constant("JT_RESP_SLVERR", 2);
    check_constant("JT_BURST_MASK", 32'hFF_FFFF);
    check_constant("JT_MODE_COUPLE", 32'h4);
    check_constant("JT_MODE_COLOR_AWARE", 32'h8);
    check_constant("JT_MODE_PACKET_MODE", 32'h10);

    // Field positions are checked through whole words built from the header.
    check(host.command_word(5, 'h1234) == 32'h0005_1234, $sformatf(
          "command word from the header fields 0x%08h", host.command_word(5, 'h1234)));
    for (int trial = 0; trial < 20; trial++) begin
      jt_profile profile = jt_profile::random();
      jt_host_profile_t staged = to_host_profile(profile);
      int flags = (profile.couple ? 4 : 0) | (profile.color_aware ? 8 : 0) |
          (profile.packet_mode ? 16 : 0);
      bit [31:0] mode_word = spec_mode_word(profile);
      bit [31:0] cir_word = spec_rate_word(profile.cir_mant, profile.cir_exp);
      bit [31:0] header_mode;
      check_value("mode word from the header fields", host.mode_word(staged), mode_word);
      check_value("rate word from the header fields", host.rate_word(
                  profile.cir_mant, profile.cir_exp), cir_word);
      check_value("header jt_rate()", 32'(jt_header_rate(profile.cir_mant, profile.cir_exp)),
                  cir_word);
      check_value("header jt_command()", 32'(jt_header_command(trial % 7, 100 + trial)),
                  (32'(trial % 7) << 16) | (100 + trial));
      header_mode = jt_header_mode(
          profile.mode,
          flags,
          profile.action[0],
          profile.action[1],
          profile.action[2],
          profile.length_adjust
      );
      check_value({"header jt_mode() for ", profile.describe()}, header_mode, mode_word);
    end
  endtask

  // Word layouts written out from the field tables of the specification.
  function bit [31:0] spec_mode_word(jt_profile profile);
    bit [5:0] adjust = 6'(profile.length_adjust);
    return 32'(profile.mode) | (32'(profile.couple) << 2) | (32'(profile.color_aware) << 3) |
        (32'(profile.packet_mode) << 4) | (32'(profile.action[0]) << 8) |
        (32'(profile.action[1]) << 10) | (32'(profile.action[2]) << 12) | (32'(adjust) << 16);
  endfunction

  function bit [31:0] spec_rate_word(int unsigned mant, int unsigned exponent);
    return 32'(mant) | (32'(exponent) << 24);
  endfunction

  function jt_host_profile_t to_host_profile(jt_profile profile);
    jt_host_profile_t staged;
    staged.mode = profile.mode;
    staged.couple = profile.couple;
    staged.color_aware = profile.color_aware;
    staged.packet_mode = profile.packet_mode;
    staged.action_green = profile.action[0];
    staged.action_yellow = profile.action[1];
    staged.action_red = profile.action[2];
    staged.length_adjust = profile.length_adjust;
    staged.cir_mant = profile.cir_mant;
    staged.cir_exp = profile.cir_exp;
    staged.eir_mant = profile.eir_mant;
    staged.eir_exp = profile.eir_exp;
    staged.cbs = profile.cbs;
    staged.ebs = profile.ebs;
    return staged;
  endfunction

  // TIME MIRROR
  // Each read of TIME is compared with the value the last load or reset predicts.
  longint unsigned time_origin_cycle;
  bit [31:0] time_origin_value;

  function bit [31:0] expected_time(longint unsigned cycle);
    return (time_origin_value + 32'(cycle - time_origin_cycle)) & time_mask;
  endfunction

  // A read returns the value of the cycle before its response rises.
  task check_time(string what);
    bit [31:0] data;
    longint unsigned sampled;
    read_value("TIME", data);
    sampled = host.response_cycle - 1;
    check_value($sformatf("%s: TIME in cycle %0d", what, sampled), data, expected_time(sampled));
  endtask

  // Read every register and compare with the given values.
  task check_all(bit [31:0] values[string], string what);
    foreach (registers[position]) begin
      string name = registers[position].name;
      if (name == "TIME") check_time(what);
      else if (values.exists(name))
        read_expect(registers[position].offset, values[name], JT_HOST_OKAY, {what, " ", name});
    end
  endtask

  task run();
    bit [31:0] values[string];
    bit [31:0] status;
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] build;
    longint unsigned first_cycle;

    build_map();
    check_header();
    quiet_traffic();

    // RESET VALUES
    host.random_timing = 0;
    env.reset_dut();
    host.mark_edge();
    read_value("STATUS", status);
    time_origin_cycle = env.axi_vif.release_cycle;
    time_origin_value = 0;
    first_cycle = host.response_cycle;
    if (first_cycle - env.axi_vif.release_cycle < num_meters)
      check(status == 32'h1, $sformatf("STATUS 0x%0h just after reset, expected 0x1", status));
    else $display("%s: STATUS after reset read too late to see INIT_BUSY", env.test_name);

    // Setting ENABLE during the init that follows reset is refused.
    write_named("CONTROL", 32'h1, JT_HOST_SLVERR);
    read_status(status);
    check(status[0],
          "INIT_BUSY already clear, so the refusal of ENABLE during init was not tested");
    write_named("CONTROL", 32'h0, JT_HOST_OKAY);
    host.wait_init_done();
    host.random_timing = 1;

    build = (32'(idle_gap) << 16) | (32'(time_width) << 8) | 32'($clog2(num_meters));
    foreach (registers[position]) values[registers[position].name] = 0;
    values["ID"] = 32'h4A54434D;
    values["BUILD"] = build;
    values["METER_LIMIT"] = num_meters;
    values["SWEEP_INTERVAL"] = interval_max;
    check_all(values, "reset value");
    check_time("TIME advance");
    check_time("TIME advance");

    // UNMAPPED OFFSETS
    for (int unsigned offset = 0; offset < 'h1000; offset += 4) begin
      if (mapped(offset)) continue;
      read_expect(offset, 0, JT_HOST_SLVERR, "unmapped");
      if (offset % 64 == 0 || offset < 'h100)
        write_expect(offset, $urandom, JT_HOST_SLVERR, "unmapped");
    end
    check_all(values, "after unmapped writes");

    // Addresses that are not a multiple of 4 are unmapped.
    foreach (registers[position]) begin
      int unsigned offset = registers[position].offset + 1 + position % 3;
      read_expect(offset, 0, JT_HOST_SLVERR, "unaligned");
      write_expect(offset, 32'h0000_0001, JT_HOST_SLVERR, "unaligned");
    end
    check_all(values, "after unaligned writes");

    // READ-ONLY REGISTERS
    foreach (registers[position]) begin
      if (registers[position].writable) continue;
      write_expect(registers[position].offset, $urandom, JT_HOST_SLVERR, registers[position].name);
      write_expect(registers[position].offset, values[registers[position].name], JT_HOST_SLVERR,
                   registers[position].name);
    end
    check_all(values, "after read-only writes");

    // PARTIAL STROBES
    foreach (registers[position]) begin
      bit [3:0] strb;
      do strb = 4'($urandom); while (strb == 4'hF);
      write_expect(registers[position].offset, 32'h0000_0001, JT_HOST_SLVERR, {
                   registers[position].name, " partial strobe"}, strb);
      write_expect(registers[position].offset, 32'h0000_0001, JT_HOST_SLVERR, {
                   registers[position].name, " empty strobe"}, 4'h0);
    end
    check_all(values, "after partial strobes");
    check(!host.last_aborted, "access cut short");

    profile_writes(values);
    limit_writes(values);
    control_writes(values);
    time_writes(values);
    accesses_under_hold(values);
    enable_during_init(values);
    error_count_clear(values);
    late_clear(values);
  endtask

  // PROFILE REGISTERS
  task profile_writes(ref bit [31:0] values[string]);
    int unsigned mode_reserved[$] = '{5, 6, 7, 14, 15, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31};
    int unsigned rate_reserved[$] = '{18, 19, 20, 21, 22, 23, 29, 30, 31};
    string rates[$] = '{"PROFILE_CIR", "PROFILE_EIR"};
    string bursts[$] = '{"PROFILE_CBS", "PROFILE_EBS"};
    int unsigned action_shift[3] = '{8, 10, 12};

    for (int trial = 0; trial < 8; trial++) begin
      jt_profile profile = jt_profile::random();
      jt_host_profile_t staged = to_host_profile(profile);
      host.stage_profile(staged);
      values["PROFILE_MODE"] = spec_mode_word(profile);
      values["PROFILE_CIR"]  = spec_rate_word(profile.cir_mant, profile.cir_exp);
      values["PROFILE_EIR"]  = spec_rate_word(profile.eir_mant, profile.eir_exp);
      values["PROFILE_CBS"]  = profile.cbs;
      values["PROFILE_EBS"]  = profile.ebs;
      foreach (rates[position]) read_named(rates[position], values[rates[position]]);
      read_named("PROFILE_MODE", values["PROFILE_MODE"]);
      foreach (bursts[position]) read_named(bursts[position], values[bursts[position]]);
    end

    // Every length adjust from -32 to +31 is legal.
    for (int adjust = -32; adjust < 32; adjust += 9) begin
      bit [ 5:0] field = 6'(adjust);
      bit [31:0] word = (values["PROFILE_MODE"] & ~32'h003F_0000) | (32'(field) << 16);
      write_named("PROFILE_MODE", word, JT_HOST_OKAY);
      values["PROFILE_MODE"] = word;
    end
    read_named("PROFILE_MODE", values["PROFILE_MODE"]);

    // Reserved bits, mode 3 and action 3
    foreach (mode_reserved[position])
      write_named("PROFILE_MODE", values["PROFILE_MODE"] | (32'h1 << mode_reserved[position]),
                  JT_HOST_SLVERR);
    write_named("PROFILE_MODE", values["PROFILE_MODE"] | 32'h3, JT_HOST_SLVERR);
    foreach (action_shift[color])
      write_named("PROFILE_MODE", values["PROFILE_MODE"] | (32'h3 << action_shift[color]),
                  JT_HOST_SLVERR);
    foreach (rates[rate])
      foreach (rate_reserved[position])
        write_named(rates[rate], values[rates[rate]] | (32'h1 << rate_reserved[position]),
                    JT_HOST_SLVERR);
    foreach (bursts[burst]) begin
      write_named(bursts[burst], 32'h0100_0000, JT_HOST_SLVERR);
      write_named(bursts[burst], 32'h8000_0000 | 32'h1234, JT_HOST_SLVERR);
      write_named(bursts[burst], 32'hFFFF_FFFF, JT_HOST_SLVERR);
    end
    read_named("PROFILE_MODE", values["PROFILE_MODE"]);
    foreach (rates[rate]) read_named(rates[rate], values[rates[rate]]);
    foreach (bursts[burst]) read_named(bursts[burst], values[bursts[burst]]);

    // Largest legal values
    foreach (bursts[burst]) begin
      write_named(bursts[burst], 32'h00FF_FFFF, JT_HOST_OKAY);
      values[bursts[burst]] = 32'h00FF_FFFF;
      read_named(bursts[burst], 32'h00FF_FFFF);
    end
    foreach (rates[rate]) begin
      write_named(rates[rate], 32'h1F03_FFFF, JT_HOST_OKAY);
      values[rates[rate]] = 32'h1F03_FFFF;
      read_named(rates[rate], 32'h1F03_FFFF);
    end
    write_named("PROFILE_MODE", 32'h003F_2A1E, JT_HOST_OKAY);
    values["PROFILE_MODE"] = 32'h003F_2A1E;
    read_named("PROFILE_MODE", 32'h003F_2A1E);
  endtask

  // METER_LIMIT AND SWEEP_INTERVAL
  task limit_writes(ref bit [31:0] values[string]);
    write_named("METER_LIMIT", num_meters + 1, JT_HOST_SLVERR);
    write_named("METER_LIMIT", 32'h0000_FFFF, JT_HOST_SLVERR);
    write_named("METER_LIMIT", 32'h0001_0000, JT_HOST_SLVERR);
    write_named("METER_LIMIT", 32'h8000_0000 | num_meters, JT_HOST_SLVERR);
    read_named("METER_LIMIT", num_meters);
    write_named("METER_LIMIT", 0, JT_HOST_OKAY);
    read_named("METER_LIMIT", 0);
    write_named("METER_LIMIT", num_meters / 2 + 1, JT_HOST_OKAY);
    read_named("METER_LIMIT", num_meters / 2 + 1);
    write_named("METER_LIMIT", num_meters, JT_HOST_OKAY);
    read_named("METER_LIMIT", num_meters);

    write_named("SWEEP_INTERVAL", 0, JT_HOST_SLVERR);
    write_named("SWEEP_INTERVAL", interval_max + 1, JT_HOST_SLVERR);
    write_named("SWEEP_INTERVAL", 32'hFFFF_FFFF, JT_HOST_SLVERR);
    read_named("SWEEP_INTERVAL", interval_max);
    write_named("SWEEP_INTERVAL", 1, JT_HOST_OKAY);
    read_named("SWEEP_INTERVAL", 1);
    write_named("SWEEP_INTERVAL", interval_max / 3, JT_HOST_OKAY);
    read_named("SWEEP_INTERVAL", interval_max / 3);
    write_named("SWEEP_INTERVAL", interval_max, JT_HOST_OKAY);
    read_named("SWEEP_INTERVAL", interval_max);
  endtask

  // CONTROL
  task control_writes(ref bit [31:0] values[string]);
    write_named("CONTROL", 32'hFFFF_FFFE, JT_HOST_OKAY);
    read_named("CONTROL", 0);
    write_named("CONTROL", 32'hFFFF_FFFF, JT_HOST_OKAY);
    read_named("CONTROL", 1);
    write_named("CONTROL", 32'h0000_0001, JT_HOST_OKAY);
    read_named("CONTROL", 1);
    write_named("CONTROL", 32'h0000_0000, JT_HOST_OKAY);
    read_named("CONTROL", 0);
  endtask

  // TIME
  task time_writes(ref bit [31:0] values[string]);
    bit [31:0] value;
    jt_axi_access load;

    // Refused while metering is on, and the time base runs on.
    write_named("CONTROL", 1, JT_HOST_OKAY);
    write_named("TIME", 32'h0000_1234 & time_mask, JT_HOST_SLVERR);
    check_time("TIME after a refused load");
    write_named("CONTROL", 0, JT_HOST_OKAY);

    // Accepted while metering is off. The time base holds the value in the response cycle.
    for (int trial = 0; trial < 4; trial++) begin
      value = (trial == 0) ? time_mask - 2 : ($urandom & time_mask);
      write_named("TIME", value, JT_HOST_OKAY);
      time_origin_cycle = host.response_cycle;
      time_origin_value = value;
      check_time("TIME after a load");
      check_time("TIME advance after a load");
    end
    if (time_width < 32) begin
      write_named("TIME", time_mask + 1, JT_HOST_SLVERR);
      write_named("TIME", 32'hFFFF_FFFF, JT_HOST_SLVERR);
      check_time("TIME after an out-of-range load");
    end else begin
      $display("%s: every 32-bit value is a legal TIME in this build, so no range refusal tested",
               env.test_name);
    end

    // A read of another register offered in the cycle of the load
    begin
      jt_axi_access reader;
      host.random_timing = 0;
      host.start_write(host.reg_offset("TIME"), 32'h0000_0100, load);
      host.start_read(host.reg_offset("ID"), reader);
      host.wait_access(load);
      host.wait_access(reader);
      host.random_timing = 1;
      check(load.resp === JT_HOST_OKAY, {"TIME load beside a read answered ", resp_name(load.resp)});
      check(reader.resp === JT_HOST_OKAY && reader.data == 32'h4A54434D, $sformatf(
            "ID read beside a TIME load gave 0x%08h", reader.data));
    end
    time_origin_cycle = load.response_cycle;
    time_origin_value = 32'h100;
    check_time("TIME after a load beside a read");
    same_register_race(values);
  endtask

  // A read raised in the cycle of a write's response to the same register returns the old value,
  // and one raised later returns the new value.
  task same_register_race(ref bit [31:0] values[string]);
    int same_cycle = 0;
    for (int trial = 0; trial < 40; trial++) begin
      bit    [31:0] old_value = values["PROFILE_CBS"];
      bit    [31:0] new_value = $urandom_range(24'hFF_FFFF);
      jt_axi_access writer;
      jt_axi_access reader;
      string        race;
      host.random_timing = 0;
      fork
        begin
          env.wait_cycles(trial % 4);
          host.start_write(host.reg_offset("PROFILE_CBS"), new_value, writer);
        end
        begin
          env.wait_cycles((trial / 4) % 5);
          host.start_read(host.reg_offset("PROFILE_CBS"), reader);
        end
      join
      host.wait_access(writer);
      host.wait_access(reader);
      check(writer.resp === JT_HOST_OKAY, {"PROFILE_CBS write answered ", resp_name(writer.resp)});
      values["PROFILE_CBS"] = new_value;
      race = $sformatf(
          "PROFILE_CBS read in cycle %0d, written in cycle %0d",
          reader.response_cycle,
          writer.response_cycle
      );
      if (reader.response_cycle <= writer.response_cycle) begin
        if (reader.response_cycle == writer.response_cycle) same_cycle++;
        check_value(race, reader.data, old_value);
      end else begin
        check_value(race, reader.data, new_value);
      end
    end
    host.random_timing = 1;
    $display("%s: %0d reads raised in the cycle of a write response to the same register",
             env.test_name, same_cycle);
    check(same_cycle > 0, "no read was raised in the cycle of a write response to its register");
  endtask

  // HOLD
  // The hold stops the packet path only, so registers answer and the time base runs on.
  task accesses_under_hold(ref bit [31:0] values[string]);
    int held = 0;
    longint unsigned start = env.axi_vif.cycle;
    env.holder.set_mode(JT_HOLD_RUNS);
    env.holder.run_left = 300;
    fork
      begin
        check_time("TIME under hold");
        write_named("PROFILE_EIR", 32'h0500_1234, JT_HOST_OKAY);
        values["PROFILE_EIR"] = 32'h0500_1234;
        read_named("PROFILE_EIR", 32'h0500_1234);
        read_named("ID", 32'h4A54434D);
        check_time("TIME under hold");
      end
      repeat (40) begin
        @(env.vif.monitor_cb);
        held += env.vif.monitor_cb.hold;
      end
    join
    env.holder.set_mode(JT_HOLD_OFF);
    check(held >= 30, $sformatf("hold high in only %0d of 40 cycles", held));
    check(env.axi_vif.cycle - start < 200, "register accesses waited on the hold");
  endtask

  // ENABLE DURING INIT
  task enable_during_init(ref bit [31:0] values[string]);
    bit [31:0] status;
    bit [1:0] resp;
    int tried = 0;
    int hit = 0;

    // Time was loaded, so the table is reinitialized before anything is metered.
    host.random_timing = 0;
    for (int trial = 0; trial < 3; trial++) begin
      host.command(host.const_value("JT_CMD_INIT"), 0, resp);
      check(resp === JT_HOST_OKAY, $sformatf("init command answered %s", resp_name(resp)));
      host.write(host.reg_offset("CONTROL"), 1, resp);
      read_status(status);
      tried++;
      if (status[0]) begin
        hit++;
        check(resp === JT_HOST_SLVERR, {"ENABLE during init answered ", resp_name(resp)});
        read_named("CONTROL", 0);
        write_named("CONTROL", 0, JT_HOST_OKAY);
      end else if (resp === JT_HOST_OKAY) begin
        write_named("CONTROL", 0, JT_HOST_OKAY);
      end
      host.wait_init_done();
    end
    check(hit > 0, $sformatf("INIT_BUSY never seen after ENABLE in %0d tries", tried));
    settle_model();
    write_named("CONTROL", 1, JT_HOST_OKAY);
    read_named("CONTROL", 1);
    write_named("CONTROL", 0, JT_HOST_OKAY);
    host.random_timing = 1;
  endtask

  // OUT-OF-RANGE SAMPLER
  // Records the cycle of every descriptor at or above the limit, in host-port cycle numbers.
  // The cycle count is read between edges, where it is stable.
  longint unsigned out_of_range_cycles[$];
  bit range_watching;
  bit range_sampler_running;

  task start_range_watch(int limit);
    out_of_range_cycles.delete();
    range_watching = 1;
    if (range_sampler_running) return;
    range_sampler_running = 1;
    fork
      forever begin
        bit taken;
        @(env.vif.monitor_cb);
        taken = env.vif.monitor_cb.rst_n === 1'b1 && !env.vif.monitor_cb.hold &&
            env.vif.monitor_cb.valid && env.vif.monitor_cb.index >= limit;
        @(negedge env.vif.clk);
        if (taken && range_watching) out_of_range_cycles.push_back(env.axi_vif.cycle - 1);
      end
    join_none
  endtask

  function int out_of_range_since(longint unsigned first);
    int count = 0;
    foreach (out_of_range_cycles[position]) if (out_of_range_cycles[position] >= first) count++;
    return count;
  endfunction

  // ERROR_COUNT
  task error_count_clear(ref bit [31:0] values[string]);
    bit [31:0] count;
    int limit = num_meters / 2;

    write_named("METER_LIMIT", limit, JT_HOST_OKAY);
    write_named("CONTROL", 1, JT_HOST_OKAY);
    env.drv.out_of_range_percent = 100;
    env.drv.index_limit = limit;
    env.drv.enabled = 1;
    env.wait_cycles(300);
    env.drv.enabled = 0;
    env.drain();
    read_value("ERROR_COUNT", count);
    check(count == env.mon.error_count && count > 0, $sformatf(
          "ERROR_COUNT %0d, %0d out-of-range descriptors sent", count, env.mon.error_count));
    write_named("ERROR_COUNT", 32'hFFFF_FFFF, JT_HOST_SLVERR, 4'b0011);
    read_named("ERROR_COUNT", count);
    write_named("ERROR_COUNT", $urandom, JT_HOST_OKAY);
    read_named("ERROR_COUNT", 0);

    // Clears under traffic, with the boundary rule followed by the monitor.
    env.drv.enabled = 1;
    for (int trial = 0; trial < 6; trial++) begin
      env.wait_cycles($urandom_range(40, 5));
      write_named("ERROR_COUNT", 0, JT_HOST_OKAY);
    end
    env.wait_cycles(50);
    env.drv.enabled = 0;
    env.drain();
    env.check_error_count();

    // A descriptor in every cycle around the clear. The clear takes effect at the edge that raises
    // its response, and the descriptor taken in the cycle before that edge is counted after it.
    env.drv.worst_upstream = 1;
    start_range_watch(limit);
    for (int trial = 0; trial < 4; trial++) begin
      longint unsigned clear_cycle;
      env.drv.enabled = 1;
      env.wait_cycles($urandom_range(40, 20));
      write_named("ERROR_COUNT", 0, JT_HOST_OKAY);
      clear_cycle = host.response_cycle;
      env.wait_cycles(trial);
      env.drv.enabled = 0;
      env.drain();
      read_value("ERROR_COUNT", count);
      check_value($sformatf("ERROR_COUNT after a clear in cycle %0d", clear_cycle), count,
                  out_of_range_since(clear_cycle - 1));
    end
    range_watching = 0;
    env.drv.worst_upstream = 0;

    // Out-of-range indices with metering off are not counted.
    write_named("ERROR_COUNT", 0, JT_HOST_OKAY);
    write_named("CONTROL", 0, JT_HOST_OKAY);
    env.drv.enabled = 1;
    env.wait_cycles(100);
    env.drv.enabled = 0;
    env.drain();
    read_named("ERROR_COUNT", 0);
    env.drv.out_of_range_percent = 0;
    env.drv.index_limit = num_meters;
    write_named("METER_LIMIT", num_meters, JT_HOST_OKAY);
  endtask

  // STATUS.LATE
  task late_clear(ref bit [31:0] values[string]);
    bit [31:0] now;
    bit [31:0] status;
    bit [ 1:0] resp;

    // A load half a wrap ahead makes the next state op of any meter late.
    read_value("TIME", now);
    write_named("TIME", (now + (32'h1 << (time_width - 1)) + 32'd64) & time_mask, JT_HOST_OKAY);
    host.run_command(host.const_value("JT_CMD_SNAPSHOT"), 0);
    read_status(status);
    check(status[2], $sformatf(
          "LATE not set after a snapshot half a wrap late, STATUS 0x%0h", status));

    write_named("STATUS", 32'h0000_0003, JT_HOST_OKAY);
    read_status(status);
    check(status == 32'h4, $sformatf("STATUS 0x%0h after a write without bit 2", status));
    write_named("STATUS", 32'h0000_0004, JT_HOST_SLVERR, 4'b1110);
    read_status(status);
    check(status == 32'h4, $sformatf("STATUS 0x%0h after a partial-strobe clear", status));

    // Init brings every meter current, so nothing sets LATE again.
    host.command(host.const_value("JT_CMD_INIT"), 0, resp);
    check(resp === JT_HOST_OKAY, "init command refused");
    host.wait_init_done();
    settle_model();
    write_named("STATUS", 32'h0000_0004, JT_HOST_OKAY);
    read_status(status);
    check(status == 0, $sformatf("STATUS 0x%0h after LATE was cleared", status));
    write_named("STATUS", 32'hFFFF_FFFF, JT_HOST_OKAY);
    read_status(status);
    check(status == 0, $sformatf("STATUS 0x%0h after writing ones", status));
  endtask
endclass

// REFUSED COMMANDS
class jt_host_commands_refused extends jt_host_test;
  bit [31:0] last_command;

  function new(jt_env env);
    super.new(env);
  endfunction

  function string readback_name(int position);
    case (position)
      0: return "SNAP_MODE";
      1: return "SNAP_CBS";
      2: return "SNAP_COMMITTED_LO";
      3: return "SNAP_TIME";
      default: return "COMMAND_TIME";
    endcase
  endfunction

  // A refused command leaves COMMAND, STATUS and the readback registers as they were.
  task refuse(int opcode, int meter, string why);
    bit [31:0] status_before;
    bit [31:0] status;
    bit [31:0] readback_before[$];
    bit [31:0] value;
    bit [ 1:0] resp;
    read_status(status_before);
    for (int position = 0; position < 5; position++) begin
      read_value(readback_name(position), value);
      readback_before.push_back(value);
    end
    host.command(opcode, meter, resp);
    check(resp === JT_HOST_SLVERR, $sformatf(
          "%s: opcode %0d meter %0d answered %s", why, opcode, meter, resp_name(resp)));
    read_named("COMMAND", last_command);
    read_status(status);
    check(status[1:0] == status_before[1:0], $sformatf(
          "%s: STATUS 0x%0h after the refusal, 0x%0h before", why, status, status_before));
    for (int position = 0; position < 5; position++) begin
      read_value(readback_name(position), value);
      check(value == readback_before[position], {why, ": ", readback_name(position), " changed"});
    end
  endtask

  // Issue a command and another one at once. The second must be refused while the first runs.
  task refuse_while_busy(int first_opcode, int first_meter, int second_opcode, int second_meter,
                         ref int hits);
    bit [1:0] resp;
    bit [1:0] second_resp;
    bit [31:0] status;
    bit [31:0] command_time;
    jt_host_event event_item;
    event_item = env.sb.open_event(JT_EVENT_SNAPSHOT, first_meter, env.mon.cycle);
    host.random_timing = 0;
    host.command(first_opcode, first_meter, resp);
    check(resp === JT_HOST_OKAY, {"first command answered ", resp_name(resp)});
    host.command(second_opcode, second_meter, second_resp);
    read_status(status);
    host.random_timing = 1;
    if (status[1]) begin
      hits++;
      check(second_resp === JT_HOST_SLVERR, $sformatf(
            "command %0d while busy answered %s", second_opcode, resp_name(second_resp)));
    end
    if (resp !== JT_HOST_OKAY) begin
      env.sb.cancel_event(event_item);
      return;
    end
    last_command = command_word(first_opcode, first_meter);
    host.wait_command_done();
    read_value("COMMAND_TIME", command_time);
    event_item.timestamp = command_time;
    env.read_snapshot(event_item);
    env.sb.resolve_event(event_item, env.mon.cycle_of(command_time), command_time);
    read_named("COMMAND", last_command);
  endtask

  task run();
    bit [31:0] command_time;
    jt_host_event event_item;
    jt_profile profiles[4];
    bit [31:0] status;
    bit [1:0] resp;
    int hits;
    int init_hits;
    int meters[$];

    quiet_traffic();

    // REFUSED DURING INIT AFTER RESET
    host.random_timing = 0;
    env.reset_dut();
    host.mark_edge();
    host.command(host.const_value("JT_CMD_SNAPSHOT"), 0, resp);
    read_status(status);
    if (status[0])
      check(resp === JT_HOST_SLVERR, $sformatf(
            "snapshot during reset init answered %s", resp_name(resp)));
    else $display("%s: init after reset ended before the first command", env.test_name);
    host.wait_init_done();
    host.random_timing = 1;

    // SETUP
    foreach (profiles[meter]) begin
      profiles[meter] = jt_profile::random(meter % 3);
      commit_meter(meter, profiles[meter], 1'(meter % 2), event_item);
    end
    last_command = command_word(host.const_value("JT_CMD_COMMIT_INIT"), 3);
    read_named("COMMAND", last_command);
    env.set_enable(1);

    // BUSY AFTER THE RESPONSE
    // Without traffic no timestamp repeats, so a clear CMD_BUSY must come with a new COMMAND_TIME.
    for (int trial = 0; trial < 6; trial++) begin
      bit [31:0] time_before;
      bit [31:0] time_after;
      read_value("COMMAND_TIME", time_before);
      event_item = env.sb.open_event(JT_EVENT_SNAPSHOT, trial % 4, env.mon.cycle);
      host.random_timing = 0;
      host.command(host.const_value("JT_CMD_SNAPSHOT"), trial % 4, resp);
      read_status(status);
      read_value("COMMAND_TIME", time_after);
      host.random_timing = 1;
      check(resp === JT_HOST_OKAY, $sformatf("snapshot answered %s", resp_name(resp)));
      check(status[1] || time_after != time_before, $sformatf(
            "CMD_BUSY clear, COMMAND_TIME still 0x%0h", time_after));
      host.wait_command_done();
      read_value("COMMAND_TIME", command_time);
      event_item.timestamp = command_time;
      env.read_snapshot(event_item);
      env.sb.resolve_event(event_item, env.mon.cycle_of(event_item.timestamp),
                           event_item.timestamp);
    end
    last_command = command_word(host.const_value("JT_CMD_SNAPSHOT"), 1);
    read_named("COMMAND", last_command);

    // UNKNOWN OPCODES
    refuse(0, 1, "opcode 0");
    for (int opcode = 7; opcode < 16; opcode++) refuse(opcode, 1, "unknown opcode");

    // METER OUT OF RANGE
    for (int opcode = 1; opcode <= 5; opcode++) begin
      refuse(opcode, num_meters, "meter N");
      refuse(opcode, 'hFFFF, "meter 0xFFFF");
      refuse(opcode, $urandom_range('hFFFF, num_meters), "meter above N");
    end

    // INIT WHILE ENABLED
    refuse(host.const_value("JT_CMD_INIT"), 0, "init while enabled");
    refuse(host.const_value("JT_CMD_INIT"), num_meters + 3, "init while enabled");

    // RESERVED COMMAND BITS
    begin
      bit [31:0] word = command_word(host.const_value("JT_CMD_SNAPSHOT"), 2) | 32'hFFF0_0000;
      event_item = env.sb.open_event(JT_EVENT_SNAPSHOT, 2, env.mon.cycle);
      write_named("COMMAND", word, JT_HOST_OKAY);
      last_command = command_word(host.const_value("JT_CMD_SNAPSHOT"), 2);
      read_named("COMMAND", last_command);
      host.wait_command_done();
      read_value("COMMAND_TIME", command_time);
      event_item.timestamp = command_time;
      env.read_snapshot(event_item);
      env.sb.resolve_event(event_item, env.mon.cycle_of(event_item.timestamp),
                           event_item.timestamp);
    end

    // BUSY
    // Full traffic to other meters makes every command wait for its idle slot.
    meters = '{2, 3};
    full_traffic(meters);
    env.holder.set_mode(JT_HOLD_SINGLE);
    hits = 0;
    for (int trial = 0; trial < 12; trial++) begin
      int second = 1 + trial % 5;
      jt_profile other = jt_profile::random();
      env.stage_profile(other);
      refuse_while_busy(host.const_value("JT_CMD_SNAPSHOT"), trial % 2, second, 0, hits);
    end
    check(hits >= 6, $sformatf("CMD_BUSY seen after only %0d of 12 second commands", hits));

    // Init while a command is busy, with metering off.
    env.set_enable(0);
    hits = 0;
    for (int trial = 0; trial < 4; trial++)
      refuse_while_busy(host.const_value("JT_CMD_SNAPSHOT"), 1, host.const_value("JT_CMD_INIT"), 0,
                        hits);
    check(hits >= 2, $sformatf("CMD_BUSY seen after only %0d of 4 init commands", hits));
    read_status(status);
    check(status[0] == 0, "init ran after it was refused");
    env.drv.enabled = 0;
    env.holder.set_mode(JT_HOLD_OFF);
    env.drain();
    env.set_enable(1);
    for (int meter = 0; meter < 4; meter++) env.snapshot_meter(meter);

    // BUSY WITH INIT
    env.set_enable(0);
    init_hits = 0;
    for (int trial = 0; trial < 6; trial++) begin
      int opcode = 1 + trial;
      int meter = (trial == 0) ? num_meters + 5 : trial;
      longint unsigned written_cycle;
      longint unsigned start_cycle;
      host.random_timing = 0;
      host.command(host.const_value("JT_CMD_INIT"), meter, resp);
      written_cycle = host.response_cycle;
      check(resp === JT_HOST_OKAY, {"init command answered ", resp_name(resp)});
      last_command = command_word(host.const_value("JT_CMD_INIT"), meter);
      host.command(opcode, 1, resp);
      read_status(status);
      host.random_timing = 1;
      if (status[0]) begin
        init_hits++;
        check(status[1], $sformatf("STATUS 0x%0h during init, CMD_BUSY expected", status));
        check(resp === JT_HOST_SLVERR, {"command during init answered ", resp_name(resp)});
      end
      host.wait_init_done();
      read_named("COMMAND", last_command);

      // The pass started after the write and at least N cycles before it was seen done.
      read_value("COMMAND_TIME", command_time);
      start_cycle = env.axi_vif.release_cycle + command_time;
      check(start_cycle >= written_cycle && start_cycle + num_meters <= host.response_cycle,
            $sformatf(
            "init COMMAND_TIME 0x%0h outside cycles %0d to %0d",
            command_time,
            written_cycle,
            host.response_cycle - num_meters
            ));
    end
    check(init_hits >= 3, $sformatf("INIT_BUSY seen after only %0d of 6 commands", init_hits));
    settle_model();

    // After init every meter reads as zero, which the model now holds.
    env.set_enable(1);
    for (int meter = 0; meter < 4; meter++) env.snapshot_meter(meter);
    env.drain();
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// COMMIT IN THE HAZARD WINDOW
class jt_host_commit_window extends jt_host_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_host_event event_item;
    jt_profile profile;
    int meter = 5 % num_meters;
    int meters[$];
    int windows = 0;
    int commits = 0;
    int clamps = 0;
    jt_host_snapshot_t snapshot;
    bit [31:0] snapshot_time;
    longint unsigned elapsed;
    longint unsigned op_cycle;

    quiet_traffic();
    env.bring_up();
    start_watch(meter, 0);

    // A loaded time base, so commit times near the wrap are placed as well
    env.write_register("TIME", (32'hFFFF_FFFF - 3000) & time_mask);
    init_table();

    // After init a commit keeps both buckets empty, so a later snapshot holds exactly the credit
    // over the difference of the two reported times.
    profile = profile_of(JT_MODE_SRTCM, 24'hFF_FFFF, 24'hFF_FFFF, 1000, 12, 0, 0);
    commit_meter(meter, profile, 0, event_item);
    env.wait_cycles(100);
    host.snapshot_meter(meter, snapshot);
    read_value("COMMAND_TIME", snapshot_time);
    if (event_item != null) begin
      elapsed = (snapshot_time - event_item.timestamp) & time_mask;
      check_value("committed bucket 100 cycles after a commit", snapshot.committed,
                  (elapsed * 1000) << 12);
      check_value("snapshot update time", snapshot.update_time, snapshot_time);
    end

    // Full bursts, then commits that shrink them under traffic. Small frames keep the buckets
    // far above the new caps.
    profile = profile_of(JT_MODE_SRTCM, 24'hFF_FFFF, 24'hFF_FFFF, 1000, 12, 1000, 12);
    commit_meter(meter, profile, 1, event_item);
    env.set_enable(1);
    meters = '{meter};
    full_traffic(meters);
    env.drv.length_mix = 0;
    env.drv.length_min = 40;
    env.drv.length_max = 200;
    env.wait_cycles(50);

    for (int trial = 0; trial < 24; trial++) begin
      bit init = (trial % 4 == 3);
      case (trial % 6)
        0: profile = profile_of(JT_MODE_TRTCM, 1000, 3000, 5000, 14, 9000, 14);
        1: profile = profile_of(JT_MODE_RFC4115, 24'hFF_FFFF, 24'hFF_FFFF, 200, 10, 300, 10);
        2: profile = profile_of(JT_MODE_SRTCM, 700, 24'h10_0000, 4000, 16, 0, 0);
        3: profile = jt_profile::random();
        4: profile = profile_of(JT_MODE_RFC4115, 2000, 500, 100, 20, 100, 20);
        default: profile = profile_of(JT_MODE_SRTCM, 24'hFF_FFFF, 24'hFF_FFFF, 1, 31, 1, 31);
      endcase
      if (trial % 5 == 4) env.holder.set_mode(JT_HOLD_SINGLE);
      else env.holder.set_mode(JT_HOLD_OFF);
      if (trial >= 12) env.drv.length_mix = 1;

      // Later commits see the meter every second to fourth cycle instead of every cycle.
      if (trial >= 8) begin
        meters = '{
            meter,
            (meter + 1) % num_meters,
            (meter + 2) % num_meters,
            (meter + 3) % num_meters
        };
        env.drv.hot_meters = meters;
        env.drv.fixed_distance = 1 + trial % 4;
      end
      commit_meter(meter, profile, init, event_item);
      if (event_item == null) continue;
      commits++;

      // The commit must land with packets of its meter close on both sides.
      env.wait_cycles(20);
      op_cycle = event_item.op_cycle;
      if (packet_between(op_cycle - 9, op_cycle - 1) && packet_between(op_cycle + 1, op_cycle + 9))
        windows++;
      if (!init && event_item.expected != null &&
          event_item.expected.committed == 60'(jt_model::cap(
              profile.cbs
          )) && profile.cbs < 24'hFF_FFFF)
        clamps++;
    end
    finish_traffic();
    $display("%s: %0d commits, %0d with packets on both sides, %0d clamped to a smaller burst",
             env.test_name, commits, windows, clamps);
    check(commits == 24, "not every commit was accepted");
    check(windows >= commits * 3 / 4, $sformatf(
          "only %0d of %0d commits had packets of the meter on both sides", windows, commits));
    check(clamps >= 2, $sformatf("only %0d commits clamped a bucket", clamps));
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// STAGED PROFILE REWRITTEN DURING A COMMIT
class jt_host_commit_staging extends jt_host_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_host_event event_item;
    jt_profile committed;
    jt_profile rewrite;
    bit [31:0] status;
    bit [31:0] command_time;
    bit [1:0] resp;
    int meter = 3 % num_meters;
    int meters[$];
    int busy_hits = 0;
    int long_holds = 0;

    quiet_traffic();
    env.bring_up();
    commit_meter(meter, jt_profile::random(), 1, event_item);
    env.set_enable(1);
    meters = '{meter, (meter + 1) % num_meters};
    full_traffic(meters);

    for (int trial = 0; trial < 16; trial++) begin
      bit long_hold = (trial % 2 == 1);
      int held = 0;
      committed = jt_profile::random(trial % 3);
      rewrite   = jt_profile::random((trial + 1) % 3);
      env.stage_profile(committed);
      event_item = env.sb.open_event(JT_EVENT_COMMIT, meter, env.mon.cycle);
      event_item.profile = committed.copy();
      event_item.init = trial % 3 == 0;
      event_item.check_snapshot = 1;

      // A long hold starts with the command and keeps the commit waiting for its slot.
      host.random_timing = 0;
      if (long_hold) begin
        env.holder.set_mode(JT_HOLD_RUNS);
        env.holder.run_left = 400;
      end
      host.command(host.const_value(event_item.init ? "JT_CMD_COMMIT_INIT" : "JT_CMD_COMMIT"),
                   meter, resp);
      check(resp === JT_HOST_OKAY, $sformatf("commit answered %s", resp_name(resp)));
      env.stage_profile(rewrite);
      if (long_hold) count_hold(60, held);
      read_status(status);
      host.random_timing = 1;
      if (status[1]) busy_hits++;
      if (long_hold && status[1] && held >= 50) long_holds++;
      env.holder.set_mode(JT_HOLD_OFF);
      if (resp !== JT_HOST_OKAY) begin
        env.sb.cancel_event(event_item);
        continue;
      end
      host.wait_command_done();
      read_value("COMMAND_TIME", command_time);
      event_item.timestamp = command_time;
      env.read_snapshot(event_item);
      env.sb.resolve_event(event_item, env.mon.cycle_of(command_time), command_time);

      // The staging registers keep the rewrite.
      read_named("PROFILE_MODE", rewrite.mode_word());
      read_named("PROFILE_CIR", rewrite.cir_word());
      read_named("PROFILE_EIR", rewrite.eir_word());
      read_named("PROFILE_CBS", rewrite.cbs);
      read_named("PROFILE_EBS", rewrite.ebs);
    end
    finish_traffic();
    $display("%s: staging rewritten during %0d busy commits, %0d of them under a long hold",
             env.test_name, busy_hits, long_holds);
    check(busy_hits >= 12, $sformatf(
          "the commit was busy during the rewrite only %0d times", busy_hits));
    check(long_holds >= 4, $sformatf("only %0d rewrites under a long hold", long_holds));
    env.check_all_meters();
    env.check_late_clear();
  endtask

  // Held cycles among the next ones.
  task automatic count_hold(int cycles, output int held);
    held = 0;
    repeat (cycles) begin
      @(env.vif.monitor_cb);
      if (env.vif.monitor_cb.hold) held++;
    end
  endtask
endclass

// COUNTER READ-AND-CLEAR
class jt_host_count_clear extends jt_host_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_host_event event_item;
    jt_profile profile;
    int meter = 6 % num_meters;
    int meters[$];
    int adjust = -7;
    int adjacent = 0;
    int reads = 0;
    longint unsigned op_cycle;
    longint unsigned read_packets = 0;
    longint unsigned read_bytes = 0;

    quiet_traffic();
    env.bring_up();

    // Rates that give a mix of colors, with a length adjust on the counted bytes.
    profile = profile_of(JT_MODE_TRTCM, 3000, 9000, 180000, 28, 250000, 28);
    profile.length_adjust = adjust;
    profile.action[JT_RED] = JT_ACTION_PASS;
    commit_meter(meter, profile, 1, event_item);
    env.set_enable(1);
    start_watch(meter, adjust);

    // Every unheld cycle but the idle slot carries a packet of the meter, so the count op has
    // packets of its row right before and after it.
    meters = '{meter};
    full_traffic(meters);
    for (int trial = 0; trial < 40; trial++) begin
      bit clear = (trial % 5 != 4);
      if (trial == 20) env.holder.set_mode(JT_HOLD_SINGLE);
      count_meter(meter, clear, event_item);
      if (event_item == null) continue;
      reads++;
      if (clear) begin
        foreach (event_item.packets[color]) begin
          read_packets += event_item.packets[color];
          read_bytes += event_item.bytes[color];
        end
      end
      env.wait_cycles(2);
      op_cycle = event_item.op_cycle;
      if (packet_between(op_cycle - 1, op_cycle - 1) && packet_between(op_cycle + 1, op_cycle + 1))
        adjacent++;
      env.wait_cycles($urandom_range(30));
    end
    finish_traffic();

    // Totals from the descriptors alone. The last clear is followed by a final read-and-clear.
    count_meter(meter, 1, event_item);
    if (event_item != null) begin
      foreach (event_item.packets[color]) begin
        read_packets += event_item.packets[color];
        read_bytes += event_item.bytes[color];
      end
    end
    $display("%s: %0d reads, %0d with packets of the row in both adjacent cycles", env.test_name,
             reads, adjacent);
    $display("%s: %0d packets and %0d bytes read, %0d and %0d sent", env.test_name, read_packets,
             read_bytes, watch_packets, watch_bytes);
    check_value("packets read and cleared", read_packets, watch_packets);
    check_value("bytes read and cleared", read_bytes, watch_bytes);
    check(adjacent >= reads / 2, "too few counter reads between packets of their row");
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// INIT UNDER TRAFFIC
class jt_host_init_under_traffic extends jt_host_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  // Snapshot readback of one meter compared with zero, and its counters with zero and the model.
  task check_zero(int meter);
    bit [31:0] command_time;
    bit [31:0] snap_time;
    jt_host_event event_item;
    string zero_names[$] = '{
        "SNAP_MODE",
        "SNAP_CIR",
        "SNAP_EIR",
        "SNAP_CBS",
        "SNAP_EBS",
        "SNAP_COMMITTED_LO",
        "SNAP_COMMITTED_HI",
        "SNAP_EXCESS_LO",
        "SNAP_EXCESS_HI"
    };
    host.run_command(host.const_value("JT_CMD_SNAPSHOT"), meter);
    foreach (zero_names[position]) read_named(zero_names[position], 0);
    read_value("COMMAND_TIME", command_time);
    read_value("SNAP_TIME", snap_time);
    check(snap_time == command_time, $sformatf(
          "meter %0d SNAP_TIME 0x%0h, COMMAND_TIME 0x%0h", meter, snap_time, command_time));
    count_meter(meter, 0, event_item);
    if (event_item == null) return;
    foreach (event_item.packets[color]) begin
      check_value($sformatf("meter %0d color %0d packets after init", meter, color),
                  event_item.packets[color], 0);
      check_value($sformatf("meter %0d color %0d bytes after init", meter, color),
                  event_item.bytes[color], 0);
    end
  endtask

  task run();
    jt_host_event event_item;
    bit [31:0] status;
    bit [1:0] resp;
    int meters[$];
    int limit = (num_meters > 1024) ? 1024 : num_meters;

    quiet_traffic();
    env.bring_up();

    for (int round = 0; round < 3; round++) begin
      int hot = (2 + round) % num_meters;

      // Busy meters with full buckets and counters
      for (int meter = 0; meter < 8 && meter < num_meters; meter++)
      commit_meter(meter, jt_profile::random(meter % 3), 1, event_item);
      commit_meter(hot, profile_of(JT_MODE_SRTCM, 24'hFF_FFFF, 24'hFF_FFFF, 5000, 20, 5000, 20), 1,
                   event_item);
      env.set_enable(1);
      meters = '{hot, (hot + 1) % num_meters, (hot + 5) % num_meters};
      full_traffic(meters);
      env.holder.set_mode(round == 1 ? JT_HOLD_RUNS : JT_HOLD_SINGLE);
      env.wait_cycles(300);

      // Metering off, then init two cycles after the response
      host.random_timing = 0;
      env.write_register("CONTROL", 0);
      env.wait_cycles(1);
      host.command(host.const_value("JT_CMD_INIT"), 0, resp);
      check(resp === JT_HOST_OKAY, $sformatf("init command answered %s", resp_name(resp)));
      read_status(status);
      check(status[0], $sformatf("STATUS 0x%0h after the init command", status));
      host.random_timing = 1;
      host.wait_init_done();
      env.wait_cycles(100);
      finish_traffic();
      settle_model();

      for (int meter = 0; meter < limit; meter++) check_zero(meter);
      if (num_meters > limit) check_zero(num_meters - 1);

      // The table meters again from zero, which the model now holds.
      env.set_enable(1);
      env.drv.enabled = 1;
      env.wait_cycles(200);
      finish_traffic();
      env.set_enable(0);
    end
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// RESET IN MID-TRAFFIC
class jt_host_reset_mid_traffic extends jt_host_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_host_event event_item;
    int meters[$];
    int first_cycle_packets = 0;
    int second_cycle_accesses = 0;
    int saved_load;

    quiet_traffic();
    env.bring_up();

    for (int round = 0; round < 6; round++) begin
      int hot = round % num_meters;
      longint unsigned taken_before;
      bit [31:0] data;
      bit [1:0] resp;
      bit valid_first;
      longint unsigned reset_cycle;
      bit hold_first;

      commit_meter(hot, jt_profile::random(round % 3), 1, event_item);
      env.set_enable(1);
      meters = '{hot, (hot + 1) % num_meters};
      full_traffic(meters);
      env.holder.set_mode(JT_HOLD_SINGLE);
      env.wait_cycles($urandom_range(200, 30));

      // A command or an init is left running into the reset in some rounds.
      if (round % 2 == 1) begin
        host.command(host.const_value("JT_CMD_COMMIT"), hot, resp);
        check(resp === JT_HOST_OKAY, "commit before reset refused");
      end else if (round == 4) begin
        env.write_register("CONTROL", 0);
        host.command(host.const_value("JT_CMD_INIT"), 0, resp);
        check(resp === JT_HOST_OKAY, "init before reset refused");
        env.wait_cycles($urandom_range(num_meters / 2 + 2, 2));
      end

      // Reset with traffic on, and no hold in the first cycle after it. In some rounds a
      // register write is on the bus when reset arrives, and its response must never appear.
      env.holder.set_mode(JT_HOLD_OFF);
      reset_cycle = 0;
      fork
        if (round % 3 == 2) begin
          bit [1:0] cut_resp;
          host.random_timing = 0;
          host.write(host.reg_offset("PROFILE_CBS"), 32'h1234, cut_resp);
          check(host.last_aborted || host.response_cycle < reset_cycle,
                "a write on the bus was answered after reset");
        end
        begin
          repeat (2) @(negedge env.vif.clk);
          env.vif.rst_n = 0;
          env.axi_vif.rst_n = 0;
          reset_cycle = env.axi_vif.cycle;
        end
      join

      // Offer a descriptor in every cycle around the release, with the idle slot that the
      // upstream owes placed well after it.
      saved_load = env.drv.load_percent;
      env.drv.load_percent = 100;
      env.drv.busy_run = 0;
      repeat (3 + round) begin
        @(posedge env.vif.clk);
        #0;
        check(
            env.vif.down_valid === 1'b0 && env.vif.down_tag === '0 && env.vif.down_color === '0 &&
              env.vif.down_drop === 1'b0,
            "verdict outputs not quiet in reset");
      end
      host.random_timing = 0;
      taken_before = env.mon.taken;
      @(negedge env.vif.clk);
      env.vif.rst_n = 1;
      env.axi_vif.rst_n = 1;
      host.mark_edge();

      // Access offered in the first cycle after release, beside the sample of the first
      // descriptor. The readies are low in that cycle, so the access is taken in the second.
      fork
        if (round % 2 == 0) begin
          host.read(host.reg_offset("ID"), data, resp);
          check(resp === JT_HOST_OKAY && data == 32'h4A54434D, $sformatf(
                "first read after reset gave 0x%08h", data));
        end else begin
          host.write(host.reg_offset("SWEEP_INTERVAL"), 7, resp);
          check(resp === JT_HOST_OKAY, {"first write after reset answered ", resp_name(resp)});
        end
        begin
          @(env.vif.monitor_cb);
          valid_first = env.vif.monitor_cb.valid;
          hold_first  = env.vif.monitor_cb.hold;
        end
      join
      env.drv.load_percent = saved_load;
      if (host.request_cycle == env.axi_vif.release_cycle + 1) second_cycle_accesses++;
      check_value("cycle of the first access after reset", host.request_cycle,
                  env.axi_vif.release_cycle + 1);
      if (round % 2 == 1) read_named("SWEEP_INTERVAL", 7);
      if (valid_first && !hold_first) begin
        first_cycle_packets++;
        check(env.mon.taken > taken_before, "descriptor in the first cycle after reset not seen");
      end
      host.random_timing = 1;

      // The first-cycle descriptor passes with its pre-color, and the scoreboard has no
      // verdict left over from before the reset.
      env.drv.enabled = 0;
      env.drain();
      host.wait_init_done();
      read_named("CONTROL", 0);
      read_named("STATUS", 0);
      read_named("COMMAND", 0);
      if (round % 2 == 0) read_named("SWEEP_INTERVAL", interval_max);
      env.set_enable(1);
      env.drv.enabled = 1;
      env.wait_cycles(100);
      finish_traffic();
      env.snapshot_meter(hot);
    end
    $display("%s: descriptor in the first cycle after %0d of 6 resets, %0d accesses in the second",
             env.test_name, first_cycle_packets, second_cycle_accesses);
    check(first_cycle_packets >= 4, "too few resets with a descriptor in their first cycle");
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// HOST OPS UNDER TRAFFIC
class jt_host_under_traffic extends jt_host_test;
  function new(jt_env env);
    super.new(env);
  endfunction

  task run();
    jt_host_event event_item;
    int meters[$];
    int ops = (num_meters > 1024) ? 60 : 150;

    quiet_traffic();
    env.bring_up(interval_max / 8 + 1);
    for (int meter = 0; meter < 8 && meter < num_meters; meter++)
      commit_meter(meter, jt_profile::random(meter % 3), 1, event_item);
    env.set_enable(1);
    meters = '{0, 1, 2, 3 % num_meters};
    full_traffic(meters);
    env.drv.hot_percent = 70;
    env.drv.repeat_percent = 40;
    env.drv.out_of_range_percent = 1;

    for (int op = 0; op < ops; op++) begin
      int meter = ($urandom_range(3) == 0) ? $urandom_range(num_meters - 1) : $urandom_range(3);
      int pick = $urandom_range(5);
      if (op % 30 == 0) env.holder.set_mode(jt_hold_mode_e'($urandom_range(2)));
      if (op % 40 == 20) env.drv.worst_upstream = !env.drv.worst_upstream;

      // Metering switched and the limit moved under traffic now and then
      if (op % 25 == 10) env.write_register("METER_LIMIT", $urandom_range(num_meters, 1));
      if (op % 25 == 12) env.write_register("METER_LIMIT", num_meters);
      if (op % 50 == 30) env.set_enable(0);
      if (op % 50 == 33) env.set_enable(1);
      case (pick)
        0: commit_meter(meter, jt_profile::random(), 1'($urandom_range(1)), event_item);
        1, 2: env.snapshot_meter(meter);
        3: count_meter(meter, 1, event_item);
        default: count_meter(meter, 0, event_item);
      endcase
    end
    finish_traffic();
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// CONCURRENT ACCESSES
// Overlapping reads and writes of the host-owned registers under traffic. The host register
// model checks every response, and the scoreboard checks the traffic they meet.
class jt_host_concurrent extends jt_host_test;
  int unsigned writable_offsets[$];

  function new(jt_env env);
    super.new(env);
  endfunction

  function bit [31:0] random_value(int unsigned offset);
    int unsigned opcodes[$] = '{0, 1, 4, 7, 9, 15};
    case (offset)
      'h008: return $urandom_range(0, 3) == 0 ? 32'($urandom) : 32'($urandom_range(0, 1));
      'h010: return $urandom_range(0, 5) == 0 ? num_meters + $urandom_range(1, 9) : $urandom_range(num_meters, 1);
      'h014: return $urandom_range(0, 5) == 0 ? interval_max + 1 : $urandom_range(interval_max, 0);
      'h020: begin
        int unsigned meter = $urandom_range(0, 7) == 0 ? num_meters : $urandom_range(num_meters - 1);
        return (32'(opcodes[$urandom_range(opcodes.size() - 1)]) << 16) | meter;
      end
      'h040: return $urandom_range(0, 3) == 0 ? 32'($urandom) : (32'($urandom) & 32'h003F_2A1F);
      'h044, 'h048: return $urandom_range(0, 3) == 0 ? 32'($urandom) : (32'($urandom) & 32'h1F03_FFFF);
      default: return $urandom_range(0, 3) == 0 ? 32'($urandom) : (32'($urandom) & 32'h00FF_FFFF);
    endcase
  endfunction

  function int unsigned random_register();
    int unsigned readable[$] = '{'h000, 'h004, 'h00C, 'h018, 'h01C, 'h024, 'h080, 'h094, 'h0A4, 'h0C4};
    if ($urandom_range(0, 2) == 0) return readable[$urandom_range(readable.size() - 1)];
    return writable_offsets[$urandom_range(writable_offsets.size() - 1)];
  endfunction

  // Start a read or a write with the gaps of random timing, or with the given address gap.
  task start_one(bit is_read, int unsigned offset, int gap, output jt_axi_access access);
    if (is_read) host.start_read(offset, access);
    else host.start_write(offset, random_value(offset), access);
    if (gap >= 0) begin
      access.address_gap = gap;
      access.data_gap = gap;
    end
  endtask

  task run();
    jt_axi_access accesses[$];
    int meters[$];
    int same_register = 0;

    writable_offsets = '{'h008, 'h010, 'h014, 'h020, 'h040, 'h044, 'h048, 'h04C, 'h050};
    quiet_traffic();
    env.bring_up();
    env.drv.out_of_range_percent = 2;
    env.drv.enabled = 1;
    host.random_timing = 1;
    host.companion_percent = 50;

    for (int trial = 0; trial < 400; trial++) begin
      jt_axi_access access;
      int unsigned offset = random_register();
      if (trial % 50 == 0) env.holder.set_mode(jt_hold_mode_e'($urandom_range(2)));
      accesses.delete();
      case (trial % 6)
        // A second write while the first is pending
        0: begin
          start_one(0, writable_offsets[$urandom_range(writable_offsets.size() - 1)], -1, access);
          accesses.push_back(access);
          start_one(0, random_register(), -1, access);
          accesses.push_back(access);
        end
        // A read and a write of one register offered in one cycle
        1: begin
          offset = writable_offsets[$urandom_range(writable_offsets.size() - 1)];
          start_one(0, offset, 0, access);
          accesses.push_back(access);
          start_one(1, offset, 0, access);
          accesses.push_back(access);
          same_register++;
        end
        // A write while a read is pending, and the reverse
        2, 3: begin
          bit read_first = (trial % 6 == 2);
          start_one(read_first, offset, -1, access);
          accesses.push_back(access);
          env.wait_cycles($urandom_range(0, 3));
          start_one(!read_first, random_register(), -1, access);
          accesses.push_back(access);
        end
        // Two reads
        4: begin
          start_one(1, offset, -1, access);
          accesses.push_back(access);
          start_one(1, random_register(), -1, access);
          accesses.push_back(access);
        end
        // Four at once
        default: begin
          for (int position = 0; position < 4; position++) begin
            start_one(position % 2, random_register(), -1, access);
            accesses.push_back(access);
          end
        end
      endcase
      foreach (accesses[position]) host.wait_access(accesses[position]);
      if ($urandom_range(0, 3) == 0) env.wait_cycles($urandom_range(0, 20));
    end

    // Writes and reads of TIME with metering off and no traffic
    env.drv.enabled = 0;
    env.holder.set_mode(JT_HOLD_OFF);
    env.drain();
    env.set_enable(0);
    for (int trial = 0; trial < 40; trial++) begin
      jt_axi_access access;
      start_one($urandom_range(0, 1), 'h018, -1, access);
      accesses.push_back(access);
      if (trial % 3 == 0) begin
        host.start_write('h018, $urandom & time_mask, access);
        accesses.push_back(access);
      end
      foreach (accesses[position]) host.wait_access(accesses[position]);
      accesses.delete();
    end

    // The loads may have made a sweep late before the init brought every meter current.
    init_table();
    write_named("STATUS", 32'h4, JT_HOST_OKAY);

    host.report(env.test_name);
    check(host.regs.errors == 0, $sformatf("%0d register model errors", host.regs.errors));
    check(host.second_writes > 0, "no write was offered while another was pending");
    check(host.second_reads > 0, "no read was offered while another was pending");
    check(host.reads_beside_writes > 0, "no read was offered while a write was pending");
    check(host.writes_beside_reads > 0, "no write was offered while a read was pending");
    check(host.same_cycle_offers > 0, "no read and write were offered in one cycle");
    check(host.data_first > 0, "no write data came before its address");
    check(host.ready_stalls > 0, "no response waited on a low ready");
    check(host.regs.exact_reads > 100, "too few reads predicted by the register model");
    env.check_all_meters();
    env.check_late_clear();
  endtask
endclass

// LATE AGAINST ITS CLEAR
// A load of TIME just below a meter's update time makes the meter's next state op see an elapsed
// time close to the wrap, which is late, for the next few hundred clocks. Every other meter
// was updated earlier, so it sees a small elapsed time and stays on time.
class jt_host_late_race extends jt_host_test;
  localparam int unsigned BACKSTEP = 200;
  int meter;
  bit [31:0] load_value;
  longint unsigned load_cycle;
  int visible_low;  // LATE is first seen this many cycles after the op, within low to high
  int visible_high;
  int command_lag_low;  // op cycle less the cycle the command response rises
  int command_lag_high;

  function new(jt_env env);
    super.new(env);
  endfunction

  function longint unsigned cycle_of_time(bit [31:0] value);
    return load_cycle + ((value - load_value) & time_mask);
  endfunction

  // Bring the meter current, clear LATE and move the time base back behind the meter.
  task prepare(int trial);
    bit [31:0] update_time;
    bit [31:0] status;
    env.wait_cycles(BACKSTEP + 50);
    host.run_command(host.const_value("JT_CMD_SNAPSHOT"), meter);
    read_value("COMMAND_TIME", update_time);
    write_named("STATUS", 32'h4, JT_HOST_OKAY);
    read_status(status);
    check(status[2] == 0, $sformatf("trial %0d: LATE still set after the clear with no late op",
                                    trial));
    load_value = (update_time - BACKSTEP) & time_mask;
    write_named("TIME", load_value, JT_HOST_OKAY);
    load_cycle = host.response_cycle;
  endtask

  // The snapshot command, with STATUS reads from the given cycle on
  task measure(int trial, int unsigned delay);
    jt_axi_access command_write;
    jt_axi_access reads[$];
    bit [31:0] op_time;
    longint unsigned op_cycle;
    host.start_write(host.reg_offset("COMMAND"),
                     command_word(host.const_value("JT_CMD_SNAPSHOT"), meter), command_write);
    env.wait_cycles(delay);
    host.mark_edge();
    for (int position = 0; position < 6; position++) begin
      jt_axi_access reader;
      host.start_read(host.reg_offset("STATUS"), reader);
      host.wait_access(reader);
      reads.push_back(reader);
    end
    host.wait_access(command_write);
    check(command_write.resp === JT_HOST_OKAY, "snapshot refused");
    host.wait_command_done();
    read_value("COMMAND_TIME", op_time);
    op_cycle = cycle_of_time(op_time);
    update_lag(int'(op_cycle) - int'(command_write.response_cycle));
    foreach (reads[position]) begin
      int relative = int'(reads[position].response_cycle - 1) - int'(op_cycle);
      if (reads[position].data[2]) visible_high = (relative < visible_high) ? relative : visible_high;
      else visible_low = (relative + 1 > visible_low) ? relative + 1 : visible_low;
    end
  endtask

  function void update_lag(int lag);
    if (lag < command_lag_low) command_lag_low = lag;
    if (lag > command_lag_high) command_lag_high = lag;
  endfunction

  // The STATUS clear offered while the snapshot command is pending. Returns the response cycle
  // of the clear less the first cycle LATE shows.
  task race(int trial, int unsigned delay, output int offset, output bit late);
    jt_axi_access command_write;
    jt_axi_access clear;
    bit [31:0] op_time;
    bit [31:0] status;
    longint unsigned op_cycle;
    host.start_write(host.reg_offset("COMMAND"),
                     command_word(host.const_value("JT_CMD_SNAPSHOT"), meter), command_write);
    env.wait_cycles(delay);
    host.mark_edge();
    host.start_write(host.reg_offset("STATUS"), 32'h4, clear);
    host.wait_access(command_write);
    host.wait_access(clear);
    check(command_write.resp === JT_HOST_OKAY, "snapshot refused");
    check(clear.resp === JT_HOST_OKAY, "STATUS clear refused");
    host.wait_command_done();
    read_value("COMMAND_TIME", op_time);
    op_cycle = cycle_of_time(op_time);
    update_lag(int'(op_cycle) - int'(command_write.response_cycle));
    read_status(status);
    late = status[2];
    offset = int'(clear.response_cycle) - int'(op_cycle + visible_high);
  endtask

  task run();
    int offsets_seen[int];
    int trials = 0;
    int delay;
    jt_profile profile;
    jt_host_event event_item;

    meter = 9 % num_meters;
    quiet_traffic();
    env.bring_up();
    host.random_timing = 0;
    profile = profile_of(JT_MODE_SRTCM, 24'hFF_FFFF, 24'hFF_FFFF, 1, 0, 0, 0);
    commit_meter(meter, profile, 1, event_item);
    host.random_timing = 0;
    visible_low = -1000;
    visible_high = 1000;
    command_lag_low = 1000;
    command_lag_high = -1000;

    // FIRST CYCLE LATE SHOWS
    // Reads without a clear place the cycle LATE first shows against the op's timestamp.
    for (int trial = 0; trial < 12; trial++) begin
      prepare(trial);
      measure(trial, trial % 6);
    end
    $display("%s: LATE first shows %0d to %0d cycles after the op, op %0d to %0d cycles after the command response",
             env.test_name, visible_low, visible_high, command_lag_low, command_lag_high);
    check(visible_low == visible_high, $sformatf(
          "the first cycle LATE shows is not fixed, %0d to %0d cycles after the op", visible_low,
          visible_high));

    // CLEAR AGAINST THE LATE OP
    // The clear must leave LATE set when its response rises no later than the first cycle LATE
    // shows, which is the edge where the late op sets it, and clear it when it rises later.
    delay = 0;
    for (int trial = 0; trial < 40; trial++) begin
      int offset;
      bit late;
      int aim = (trial % 4 == 0) ? 0 : (trial % 4 == 1) ? -1 : (trial % 4 == 2) ? 1 : (trial % 7) - 3;
      prepare(trial);
      race(trial, delay, offset, late);
      trials++;
      offsets_seen[offset] = offsets_seen.exists(offset) ? offsets_seen[offset] + 1 : 1;
      check(late == (offset <= 0), $sformatf(
            "clear response %0d cycles after LATE first shows left LATE %s", offset,
            late ? "set" : "clear"));
      $display("%s: trial %0d clear %0d cycles from the late op's edge, LATE %0d", env.test_name,
               trial, offset, late);
      delay = delay + aim - offset;
      if (delay < 0) delay = 0;
      if (delay > 40) delay = 40;
    end
    foreach (offsets_seen[offset])
      $display("%s: %0d clears %0d cycles from the late op's edge", env.test_name,
               offsets_seen[offset], offset);
    check(offsets_seen.exists(0) && offsets_seen[0] >= 3, "fewer than three clears on the edge of the late op");
    check(offsets_seen.exists(-1) && offsets_seen.exists(1), "no clear one cycle either side of the late op");

    // ORDINARY CLEAR
    begin
      bit [31:0] status;
      prepare(100);
      host.run_command(host.const_value("JT_CMD_SNAPSHOT"), meter);
      read_status(status);
      check(status[2] == 1, "LATE not set by a late snapshot");
      write_named("STATUS", 32'h4, JT_HOST_OKAY);
      read_status(status);
      check(status[2] == 0, "LATE still set after a clear");
    end

    // The model does not follow the time loads, so the table starts again from init.
    init_table();
    host.random_timing = 1;
    host.report(env.test_name);
  endtask
endclass

function automatic jt_test_base jt_host_test_create(string name, jt_env env);
  jt_host_regs_access regs_access;
  jt_host_commands_refused commands_refused;
  jt_host_commit_window commit_window;
  jt_host_commit_staging commit_staging;
  jt_host_count_clear count_clear;
  jt_host_init_under_traffic init_under_traffic;
  jt_host_reset_mid_traffic reset_mid_traffic;
  jt_host_under_traffic host_under_traffic;
  jt_host_concurrent concurrent;
  jt_host_late_race late_race;
  case (name)
    "regs_access": begin
      regs_access = new(env);
      return regs_access;
    end
    "commands_refused": begin
      commands_refused = new(env);
      return commands_refused;
    end
    "host_commit_window": begin
      commit_window = new(env);
      return commit_window;
    end
    "commit_staging": begin
      commit_staging = new(env);
      return commit_staging;
    end
    "count_clear": begin
      count_clear = new(env);
      return count_clear;
    end
    "init_under_traffic": begin
      init_under_traffic = new(env);
      return init_under_traffic;
    end
    "reset_mid_traffic": begin
      reset_mid_traffic = new(env);
      return reset_mid_traffic;
    end
    "host_under_traffic": begin
      host_under_traffic = new(env);
      return host_under_traffic;
    end
    "host_concurrent": begin
      concurrent = new(env);
      return concurrent;
    end
    "late_race": begin
      late_race = new(env);
      return late_race;
    end
    default: return null;
  endcase
endfunction
