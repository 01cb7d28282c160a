// Top-level verification environment: stimulus, monitor, model, scoreboard and host helpers.

class jt_env;
  virtual jt_tb_if  vif;
  virtual jt_axi_if axi_vif;
  jt_axi_host       host;
  jt_model          model;
  jt_scoreboard     sb;
  jt_desc_driver    drv;
  jt_hold_driver    holder;
  jt_monitor        mon;
  jt_coverage       coverage;

  int               num_meters;
  int               time_width;
  int               idle_gap;
  int unsigned      sweep_interval_max;
  string            test_name;
  int               test_errors;
  bit               hold_enabled;
  jt_host_event     last_event;  // of the last host command helper
  bit               restart_pending;
  int unsigned      restart_seed;

  function new(virtual jt_tb_if vif, virtual jt_axi_if axi_vif, int num_meters, int time_width,
               int idle_gap);
    this.vif = vif;
    this.axi_vif = axi_vif;
    this.num_meters = num_meters;
    this.time_width = time_width;
    this.idle_gap = idle_gap;
    sweep_interval_max = (1 << (time_width - 3)) / num_meters - 2 * idle_gap;
    host = new(axi_vif);
    host.num_meters = num_meters;
    host.time_w = time_width;
    host.idle_gap = idle_gap;
    model = new(time_width);
    coverage = new();
    sb = new(model, coverage);
    drv = new(vif, num_meters, idle_gap);
    holder = new(time_width);
    mon = new(vif, sb, num_meters, time_width);
    mon.control_offset = host.reg_offset("CONTROL");
    mon.meter_limit_offset = host.reg_offset("METER_LIMIT");
    mon.time_offset = host.reg_offset("TIME");
    mon.error_count_offset = host.reg_offset("ERROR_COUNT");
    hold_enabled = 1;
  endfunction

  function void fail(string message);
    test_errors++;
    $error("%s: %s", test_name, message);
  endfunction

  function int errors();
    return test_errors + sb.errors;
  endfunction

  // CLOCKED PROCESSES
  task start();
    vif.valid = 0;
    vif.index = 0;
    vif.length = 0;
    vif.precolor = 0;
    vif.tag = 0;
    vif.hold = 0;
    host.reset_outputs();
    fork
      mon.run();
      drive();
    join_none
  endtask

  // Hold and descriptor for the next cycle are set at the falling edge.
  task drive();
    forever begin
      bit hold;
      @(negedge vif.clk);
      if (restart_pending) begin
        process::self().srandom(restart_seed);
        holder.restart();
        drv.restart();
        drv.enabled = 1;
        restart_pending = 0;
      end
      hold = hold_enabled ? holder.next() : 1'b0;
      vif.hold = hold;
      drv.step(hold);
    end
  endtask

  // Starts traffic at the next falling edge from a fixed seed, so that a run can be repeated.
  task start_traffic_seeded(int unsigned seed);
    restart_seed = seed;
    restart_pending = 1;
    @(negedge vif.clk);
    while (restart_pending) @(negedge vif.clk);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  // RESET AND INIT
  task reset_dut(int cycles = 4);
    @(negedge vif.clk);
    vif.rst_n = 0;
    axi_vif.rst_n = 0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
    axi_vif.rst_n = 1;
  endtask

  task wait_init();
    bit [31:0] status;
    int polls = 0;
    do begin
      read_register("STATUS", status);
      polls++;
      if (polls > num_meters + 1000) begin
        fail("INIT_BUSY never cleared");
        return;
      end
    end while (status[0]);
  endtask

  // Reset, init and the settings most tests start from.
  task bring_up(int unsigned sweep_interval = 0);
    reset_dut();
    wait_init();
    if (sweep_interval != 0) write_register("SWEEP_INTERVAL", sweep_interval);
  endtask

  // REGISTER ACCESS
  task write_register(string name, bit [31:0] data, bit expect_okay = 1);
    bit [1:0] response;
    host.write(host.reg_offset(name), data, response);
    if ((response == 2'b00) != expect_okay)
      fail($sformatf("write %s = %h answered %0d", name, data, response));
  endtask

  task read_register(string name, output bit [31:0] data);
    bit [1:0] response;
    host.read(host.reg_offset(name), data, response);
    if (response != 2'b00) fail($sformatf("read %s answered %0d", name, response));
  endtask

  task set_enable(bit on);
    write_register("CONTROL", {31'b0, on});
  endtask

  task check_late_clear();
    bit [31:0] status;
    read_register("STATUS", status);
    if (status[2]) fail("LATE is set");
  endtask

  // HOST COMMANDS
  task run_command(int opcode, int meter, jt_host_event event_item, output bit accepted);
    bit [ 1:0] response;
    bit [31:0] command_time;
    host.command(opcode, meter, response);
    accepted = (response == 2'b00);
    if (!accepted) begin
      fail($sformatf("command %0d on meter %0d answered %0d", opcode, meter, response));
      sb.cancel_event(event_item);
      return;
    end
    host.wait_command_done();
    read_register("COMMAND_TIME", command_time);
    event_item.timestamp = command_time;
  endtask

  task read_snapshot(jt_host_event event_item);
    bit [31:0] words[5];
    bit [31:0] low;
    bit [31:0] high;
    read_register("SNAP_MODE", words[0]);
    read_register("SNAP_CIR", words[1]);
    read_register("SNAP_EIR", words[2]);
    read_register("SNAP_CBS", words[3]);
    read_register("SNAP_EBS", words[4]);
    event_item.snap_profile.set_words(words[0], words[1], words[2], words[3], words[4]);
    read_register("SNAP_COMMITTED_LO", low);
    read_register("SNAP_COMMITTED_HI", high);
    event_item.snap_committed = {high[27:0], low};
    if (high[31:28] != 0) fail($sformatf("SNAP_COMMITTED_HI reserved bits %h", high));
    read_register("SNAP_EXCESS_LO", low);
    read_register("SNAP_EXCESS_HI", high);
    event_item.snap_excess = {high[27:0], low};
    if (high[31:28] != 0) fail($sformatf("SNAP_EXCESS_HI reserved bits %h", high));
    read_register("SNAP_TIME", event_item.snap_time);
  endtask

  task stage_profile(jt_profile profile);
    write_register("PROFILE_MODE", profile.mode_word());
    write_register("PROFILE_CIR", profile.cir_word());
    write_register("PROFILE_EIR", profile.eir_word());
    write_register("PROFILE_CBS", profile.cbs);
    write_register("PROFILE_EBS", profile.ebs);
  endtask

  // Stages and commits a profile, then hands the commit to the model at its reported time.
  task configure_meter(int meter, jt_profile profile, bit init);
    jt_host_event event_item;
    bit accepted;
    stage_profile(profile);
    event_item = sb.open_event(JT_EVENT_COMMIT, meter, mon.cycle);
    last_event = event_item;
    event_item.profile = profile.copy();
    event_item.init = init;
    event_item.check_snapshot = 1;
    run_command(init ? 3 : 2, meter, event_item, accepted);
    if (!accepted) return;
    read_snapshot(event_item);
    sb.resolve_event(event_item, mon.cycle_of(event_item.timestamp), event_item.timestamp);
  endtask

  task snapshot_meter(int meter);
    jt_host_event event_item = sb.open_event(JT_EVENT_SNAPSHOT, meter, mon.cycle);
    bit accepted;
    last_event = event_item;
    run_command(1, meter, event_item, accepted);
    if (!accepted) return;
    read_snapshot(event_item);
    sb.resolve_event(event_item, mon.cycle_of(event_item.timestamp), event_item.timestamp);
  endtask

  static function string color_name(int color);
    return (color == JT_GREEN) ? "GREEN" : (color == JT_YELLOW) ? "YELLOW" : "RED";
  endfunction

  task read_counters(int meter, bit clear);
    jt_host_event event_item = sb.open_event(JT_EVENT_COUNT, meter, mon.cycle);
    bit [31:0] low;
    bit [31:0] high;
    bit accepted;
    last_event = event_item;
    event_item.clear = clear;
    run_command(clear ? 5 : 4, meter, event_item, accepted);
    if (!accepted) return;
    for (int color = 0; color < 3; color++) begin
      string prefix = {"COUNT_", color_name(color)};
      read_register({prefix, "_PACKETS"}, event_item.packets[color]);
      read_register({prefix, "_BYTES_LO"}, low);
      read_register({prefix, "_BYTES_HI"}, high);
      if (high[31:8] != 0) fail($sformatf("%s_BYTES_HI reserved bits %h", prefix, high));
      event_item.bytes[color] = {high[7:0], low};
    end
    sb.resolve_event(event_item, mon.cycle_of(event_item.timestamp), event_item.timestamp);
  endtask

  // Init on command. Packets after ENABLE is cleared are pass ops, so the model may clear every
  // meter once init is done.
  task init_command();
    bit [1:0] response;
    jt_host_event event_item = sb.open_event(JT_EVENT_INIT, 0, mon.cycle);
    last_event = event_item;
    host.command(6, 0, response);
    if (response != 2'b00) begin
      fail($sformatf("init command answered %0d", response));
      sb.cancel_event(event_item);
      return;
    end
    wait_init();
    sb.resolve_event(event_item, mon.cycle, mon.last_time);
  endtask

  // Snapshots and counter reads of every meter.
  task check_all_meters();
    int checked = 0;
    for (int meter = 0; meter < num_meters; meter++) begin
      snapshot_meter(meter);
      read_counters(meter, 0);
      checked++;
    end
    check_error_count();
    $display("%s: checked the state and counters of %0d meters", test_name, checked);
  endtask

  task check_error_count();
    bit [31:0] count;
    read_register("ERROR_COUNT", count);
    if (count != mon.error_count)
      fail($sformatf("ERROR_COUNT %0d, expected %0d", count, mon.error_count));
  endtask

  // TRAFFIC
  task run_traffic(int cycles);
    drv.enabled = 1;
    wait_cycles(cycles);
    drv.enabled = 0;
  endtask

  // Waits until every verdict is out and the scoreboard has applied every op.
  task drain();
    int waited = 0;
    drv.enabled = 0;
    while (!sb.idle()) begin
      @(posedge vif.clk);
      waited++;
      if (waited > 100000) begin
        fail($sformatf(
             "drain: %0d verdicts outstanding, %0d packets and %0d host ops not applied",
             sb.outstanding(),
             sb.pending_packets.size(),
             sb.events.size()
             ));
        return;
      end
    end
  endtask

  function void report();
    $display(
        "%s: %0d cycles, %0d descriptors (%0d metered), %0d verdicts, %0d packets and %0d host ops checked",
        test_name, mon.cycle, mon.taken, mon.taken_metered, sb.verdicts_delivered,
        sb.packets_checked, sb.events_checked);
    $display("%s: meter colors green %0d yellow %0d red %0d", test_name, sb.color_totals[0],
             sb.color_totals[1], sb.color_totals[2]);
    coverage.report();
  endfunction
endclass
