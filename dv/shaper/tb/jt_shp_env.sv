// Shaper testbench environment: clocked stimulus, register expectations and host helpers.

class jt_shp_env;
  virtual jt_shp_tb_if vif;
  virtual jt_shp_axi_if axi_vif;
  int num_queues;
  int num_nodes;
  int cal_slots;
  string test_name = "test";
  int unsigned test_errors;

  jt_shp_model model;
  jt_shp_coverage coverage;
  jt_shp_scoreboard sb;
  jt_shp_qm qm;
  jt_shp_axi_host host;

  // PAUSE
  int pause_force = 0;  // -1 random, 0 low, 1 high
  int unsigned pause_permille = 5;  // chance a random pause starts in a cycle
  int unsigned pause_length_max = 40;
  int unsigned pause_left;

  // RESET
  bit reset_request;
  bit in_reset;
  int unsigned reset_left;
  int first_access;
  bit first_access_done;
  event released;

  // REGISTER EXPECTATIONS
  bit [31:0] staged_words[4];  // interval, tolerance low and high, control
  bit [31:0] command_word;
  jt_shp_readback_s last_results;
  bit results_known;
  bit [31:0] time_hi_latched;
  bit count_uncertain;
  jt_shp_host_op command_op;  // last accepted command
  longint command_busy_seen;  // last STATUS sample with CMD_BUSY set for it
  longint command_clear_seen;  // first STATUS sample with CMD_BUSY clear for it

  // HOST TRAFFIC
  bit host_traffic_on;
  bit host_traffic_running;
  int unsigned host_commit_percent = 40;
  int queue_kind[];
  int node_kind[];
  int port_kind = JT_SHP_RATE_UNSHAPED;

  function new(virtual jt_shp_tb_if vif, virtual jt_shp_axi_if axi_vif, int num_queues,
               int cal_slots);
    this.vif = vif;
    this.axi_vif = axi_vif;
    this.num_queues = num_queues;
    this.num_nodes = num_queues / 16;
    this.cal_slots = cal_slots;
    model = new(num_queues);
    coverage = new();
    sb = new(model, coverage, num_queues);
    sb.calendar_span = 32 * longint'(cal_slots);
    qm = new(num_queues);
    host = new(axi_vif);
    queue_kind = new[num_queues];
    node_kind = new[num_nodes];
    in_reset = 1;
    reset_left = 4;
    clear_expectations();
  endfunction

  function void fail(string message);
    test_errors++;
    $error("%s: %s", test_name, message);
  endfunction

  function int errors();
    return test_errors + sb.errors + qm.errors + host.errors;
  endfunction

  function longint cycle();
    return longint'(vif.cycle);
  endfunction

  function longint now();
    return longint'(vif.cycle) - sb.epoch;
  endfunction

  function void clear_expectations();
    foreach (staged_words[position]) staged_words[position] = 0;
    command_word = 0;
    last_results = '{default: 0};
    results_known = 1;
    time_hi_latched = 0;
    count_uncertain = 0;
    command_op = null;
    command_busy_seen = -1;
    command_clear_seen = -1;
  endfunction

  // CLOCKED STIMULUS
  task start();
    vif.head_valid = 0;
    vif.head_queue = 0;
    vif.head_length = 0;
    vif.pause = 0;
    fork
      clock_loop();
    join_none
  endtask

  function bit next_pause();
    if (pause_force >= 0) return pause_force[0];
    if (pause_left > 0) begin
      pause_left--;
      return 1;
    end
    if (pause_permille != 0 && $urandom_range(0, 999) < pause_permille) begin
      pause_left = $urandom_range(0, pause_length_max - 1);
      return 1;
    end
    return 0;
  endfunction

  // Everything of one cycle happens at its falling edge: the outputs of the cycle are seen, then
  // the inputs of the cycle are driven.
  task clock_loop();
    forever begin
      longint now_cycle;
      bit head_valid;
      int head_queue;
      int head_length;
      bit pause;
      @(negedge vif.clk);
      now_cycle = vif.cycle;

      // RESET
      if (reset_request && !in_reset) begin
        vif.rst_n = 0;
        in_reset = 1;
        reset_request = 0;
        sb.on_reset_start(now_cycle);
        vif.head_valid = 0;
        vif.head_queue = 0;
        vif.head_length = 0;
        vif.pause = 0;
        continue;
      end
      if (in_reset) begin
        vif.head_valid = 0;
        vif.head_queue = 0;
        vif.head_length = 0;
        vif.pause = 0;
        if (reset_left > 1) begin
          reset_left--;
          continue;
        end
        vif.rst_n = 1;
        in_reset = 0;
        sb.on_reset_end(now_cycle);
        qm.on_reset();
        clear_expectations();
        pause_left = 0;
        if (first_access != 0) begin
          fork
            run_first_access(first_access);
          join_none
        end
        ->released;
      end

      // OUTPUTS OF THIS CYCLE
      sb.observe_dequeue(now_cycle, vif.deq_valid === 1'b1, int'(vif.deq_queue), int'(
                         vif.deq_length));
      if (vif.deq_valid === 1'b1) qm.on_dequeue(int'(vif.deq_queue), int'(vif.deq_length),
                                                now_cycle);

      // INPUTS OF THIS CYCLE
      pause = next_pause();
      vif.pause = pause;
      sb.observe_pause(now_cycle, pause);
      qm.arrive(now_cycle);
      qm.next_head(now_cycle, head_valid, head_queue, head_length);
      vif.head_valid = head_valid;
      vif.head_queue = 12'(head_queue);
      vif.head_length = 14'(head_length);
      sb.observe_head(now_cycle, head_valid, head_queue, head_length);

      sb.advance(now_cycle);
    end
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  // RESET AND INIT
  // Host traffic stops and the last command finishes first, since its slot cannot be told once
  // the reset has cleared everything.
  task reset_dut(int cycles = 4, int first_access = 0);
    stop_host_traffic();
    while (sb.host_busy()) @(posedge vif.clk);
    this.first_access = first_access;
    first_access_done = (first_access == 0);
    reset_left = (cycles < 1) ? 1 : cycles;
    reset_request = 1;
    @(released);
    while (!first_access_done) @(posedge vif.clk);
  endtask

  // An access offered in the first cycle after reset is accepted at the second edge after it.
  task run_first_access(int kind);
    bit [31:0] data;
    bit [1:0] resp;
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    longint epoch = sb.epoch;
    if (kind == 1) begin
      host.read(12'(JT_SHP_REG_STATUS), data, resp, response_cycle, accept_cycle, aborted, 1);
      if (!aborted) begin
        if (resp != 2'b00 || data[0] != 1'b1)
          fail($sformatf("STATUS read in the first cycle after reset gave 0x%08h, response %0d",
                         data, resp));
      end
    end else begin
      host.write(12'(JT_SHP_REG_PROFILE_CONTROL), 32'h0000_1501, 4'hF, resp, response_cycle,
                 accept_cycle, aborted, 1);
      if (!aborted) begin
        if (resp != 2'b00) fail($sformatf("PROFILE_CONTROL write after reset answered %0d", resp));
        else staged_words[3] = 32'h0000_1501;
      end
    end
    if (!aborted && accept_cycle != epoch + 1)
      fail($sformatf("access offered at t=0 accepted at the edge closing t=%0d, not t=1",
                     accept_cycle - epoch));
    first_access_done = 1;
  endtask

  task wait_init();
    bit [31:0] status;
    bit [1:0] resp;
    longint start_cycle = cycle();
    do begin
      read_reg(JT_SHP_REG_STATUS, status, resp);
      if (cycle() - start_cycle > num_queues + 500) begin
        fail("INIT_BUSY still set");
        return;
      end
    end while (status[0]);
  endtask

  task bring_up();
    while (in_reset) @(posedge vif.clk);
    wait_init();
  endtask

  // REGISTER MAP
  static function bit mapped(int offset);
    case (offset)
      JT_SHP_REG_ID, JT_SHP_REG_BUILD, JT_SHP_REG_STATUS, JT_SHP_REG_TIME_LO, JT_SHP_REG_TIME_HI,
      JT_SHP_REG_DUPLICATE_COUNT, JT_SHP_REG_RANGE_COUNT, JT_SHP_REG_COMMAND,
      JT_SHP_REG_PROFILE_INTERVAL, JT_SHP_REG_PROFILE_TOLERANCE_LO,
      JT_SHP_REG_PROFILE_TOLERANCE_HI, JT_SHP_REG_PROFILE_CONTROL, JT_SHP_REG_READ_INTERVAL,
      JT_SHP_REG_READ_TOLERANCE_LO, JT_SHP_REG_READ_TOLERANCE_HI, JT_SHP_REG_READ_CONTROL,
      JT_SHP_REG_READ_TAT_FRAC, JT_SHP_REG_READ_TAT_LO, JT_SHP_REG_READ_TAT_HI,
      JT_SHP_REG_READ_FLAGS:
      return 1;
      default: return 0;
    endcase
  endfunction

  static function bit writable(int offset);
    case (offset)
      JT_SHP_REG_DUPLICATE_COUNT, JT_SHP_REG_RANGE_COUNT, JT_SHP_REG_COMMAND,
      JT_SHP_REG_PROFILE_INTERVAL, JT_SHP_REG_PROFILE_TOLERANCE_LO,
      JT_SHP_REG_PROFILE_TOLERANCE_HI, JT_SHP_REG_PROFILE_CONTROL:
      return 1;
      default: return 0;
    endcase
  endfunction

  function int log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // Whether a command taking effect at the edge that closes the cycle is certainly refused (2),
  // certainly free to run (0) or either (3), going by init and the last command.
  function int command_busy(longint effect_cycle);
    longint time_value = effect_cycle - sb.epoch;
    if (time_value < num_queues - 2) return 2;
    if (time_value <= num_queues + 8) return 3;
    if (command_op == null) return 0;
    if (effect_cycle < command_op.accept_cycle + 6) return 2;
    if (command_op.resolved && effect_cycle > command_op.slot + 9) return 0;
    if (!command_op.resolved && command_clear_seen >= 0 && effect_cycle > command_clear_seen)
      return 0;
    return 3;
  endfunction

  // Expected write response: 0 OKAY, 2 SLVERR, 3 either.
  function int expect_write(int offset, bit [31:0] data, bit [3:0] strobe, longint effect_cycle);
    if (!mapped(offset) || !writable(offset) || strobe != 4'hF) return 2;
    case (offset)
      JT_SHP_REG_PROFILE_INTERVAL: return ((data & ~JT_SHP_INTERVAL_MASK) != 0) ? 2 : 0;
      JT_SHP_REG_PROFILE_TOLERANCE_HI: return ((data & ~JT_SHP_TOLERANCE_HI_MASK) != 0) ? 2 : 0;
      JT_SHP_REG_PROFILE_CONTROL: return ((data & ~JT_SHP_CONTROL_MASK) != 0) ? 2 : 0;
      JT_SHP_REG_COMMAND: begin
        int opcode = data[22:20];
        int target = data[17:16];
        int index = data[11:0];
        if (opcode < 1 || opcode > 3 || target > 2) return 2;
        if (target == JT_SHP_TARGET_QUEUE && index >= num_queues) return 2;
        if (target == JT_SHP_TARGET_NODE && index >= num_nodes) return 2;
        return command_busy(effect_cycle);
      end
      default: return 0;
    endcase
  endfunction

  function jt_shp_profile_s staged_profile();
    return jt_shp_profile_of_words(staged_words[0], staged_words[1], staged_words[2],
                                   staged_words[3]);
  endfunction

  // Register write with the response checked against the access rules. A command write that is
  // accepted must be followed by finish_command().
  task write_reg(int offset, bit [31:0] data, bit [3:0] strobe, output bit [1:0] resp);
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    int expected;
    bit is_command = (offset == JT_SHP_REG_COMMAND);
    if (is_command) sb.hold_model(cycle());
    host.write(12'(offset), data, strobe, resp, response_cycle, accept_cycle, aborted);
    if (aborted) begin
      if (is_command) sb.release_model();
      return;
    end
    expected = expect_write(offset, data, strobe, response_cycle - 1);
    if (expected != 3 && resp != 2'(expected))
      fail($sformatf("write 0x%08h (strobe %b) to 0x%03h at t=%0d answered %0d, expected %0d",
                     data, strobe, offset, response_cycle - sb.epoch, resp, expected));
    if (resp == 2'b00) begin
      case (offset)
        JT_SHP_REG_PROFILE_INTERVAL: staged_words[0] = data;
        JT_SHP_REG_PROFILE_TOLERANCE_LO: staged_words[1] = data;
        JT_SHP_REG_PROFILE_TOLERANCE_HI: staged_words[2] = data;
        JT_SHP_REG_PROFILE_CONTROL: staged_words[3] = data;
        JT_SHP_REG_DUPLICATE_COUNT, JT_SHP_REG_RANGE_COUNT: begin
          if (sb.last_illegal_cycle >= response_cycle - 16) count_uncertain = 1;
          else count_uncertain = 0;
          if (offset == JT_SHP_REG_DUPLICATE_COUNT) sb.duplicate_expected = 0;
          else sb.range_expected = 0;
        end
        JT_SHP_REG_COMMAND: begin
          int opcode = data[22:20];
          int target = data[17:16];
          int index = (target == JT_SHP_TARGET_PORT) ? 0 : int'(data[11:0]);
          if (mapped(offset) && strobe == 4'hF && opcode >= 1 && opcode <= 3 && target <= 2) begin
            command_word = data & JT_SHP_COMMAND_MASK;
            command_op = sb.add_op(opcode, target, index, staged_profile(), response_cycle);
            command_busy_seen = -1;
            command_clear_seen = -1;
            results_known = 0;
          end
        end
        default: ;
      endcase
    end
    if (is_command) sb.release_model();
  endtask

  // Register read with the response and, where the testbench knows it, the data checked.
  task read_reg(int offset, output bit [31:0] data, output bit [1:0] resp);
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    longint sample;
    longint time_value;
    bit known = 1;
    bit [31:0] expected = 0;
    host.read(12'(offset), data, resp, response_cycle, accept_cycle, aborted);
    if (aborted) return;
    sample = response_cycle - 1;
    time_value = sample - sb.epoch;
    if (!mapped(offset)) begin
      if (resp != 2'b10 || data != 0)
        fail($sformatf("read of unmapped 0x%03h gave 0x%08h, response %0d", offset, data, resp));
      return;
    end
    if (resp != 2'b00) begin
      fail($sformatf("read of 0x%03h answered %0d", offset, resp));
      return;
    end
    case (offset)
      JT_SHP_REG_ID: expected = JT_SHP_ID_VALUE;
      JT_SHP_REG_BUILD: expected = (32'(log2(cal_slots)) << 8) | 32'(log2(num_queues));
      JT_SHP_REG_STATUS: begin
        int busy;
        known = 0;
        if (data[31:2] != 0) fail($sformatf("STATUS reserved bits set: 0x%08h", data));
        if (time_value < num_queues - 2 && !data[0])
          fail($sformatf("INIT_BUSY clear at t=%0d", time_value));
        if (time_value > num_queues + 8 && data[0])
          fail($sformatf("INIT_BUSY still set at t=%0d", time_value));
        if (command_op != null) begin
          if (data[1]) command_busy_seen = sample;
          else if (command_clear_seen < 0) command_clear_seen = sample;
          if (sample >= command_op.accept_cycle && sample < command_op.accept_cycle + 6 &&
              !data[1])
            fail($sformatf("CMD_BUSY clear at t=%0d, %0d cycles after the command", time_value,
                           sample - command_op.accept_cycle));
          if (command_op.resolved && sample > command_op.slot + 9 && data[1])
            fail($sformatf("CMD_BUSY set at t=%0d, slot was t=%0d", time_value, time_of_cycle(
                           command_op.slot)));
        end
      end
      JT_SHP_REG_TIME_LO: begin
        expected = 32'(time_value);
        time_hi_latched = 32'(time_value >> 32);
      end
      JT_SHP_REG_TIME_HI: expected = time_hi_latched;
      JT_SHP_REG_DUPLICATE_COUNT, JT_SHP_REG_RANGE_COUNT: begin
        known = !count_uncertain && sb.last_illegal_cycle < sample - 16;
        expected = (offset == JT_SHP_REG_DUPLICATE_COUNT) ? 32'(sb.duplicate_expected) :
            32'(sb.range_expected);
      end
      JT_SHP_REG_COMMAND: expected = command_word;
      JT_SHP_REG_PROFILE_INTERVAL: expected = staged_words[0];
      JT_SHP_REG_PROFILE_TOLERANCE_LO: expected = staged_words[1];
      JT_SHP_REG_PROFILE_TOLERANCE_HI: expected = staged_words[2];
      JT_SHP_REG_PROFILE_CONTROL: expected = staged_words[3];
      JT_SHP_REG_READ_INTERVAL: begin
        known = results_known;
        expected = last_results.interval;
      end
      JT_SHP_REG_READ_TOLERANCE_LO: begin
        known = results_known;
        expected = last_results.tolerance_lo;
      end
      JT_SHP_REG_READ_TOLERANCE_HI: begin
        known = results_known;
        expected = last_results.tolerance_hi;
      end
      JT_SHP_REG_READ_CONTROL: begin
        known = results_known;
        expected = last_results.control;
      end
      JT_SHP_REG_READ_TAT_FRAC: begin
        known = results_known;
        expected = last_results.tat_frac;
      end
      JT_SHP_REG_READ_TAT_LO: begin
        known = results_known;
        expected = last_results.tat_lo;
      end
      JT_SHP_REG_READ_TAT_HI: begin
        known = results_known;
        expected = last_results.tat_hi;
      end
      JT_SHP_REG_READ_FLAGS: begin
        known = results_known;
        expected = last_results.flags;
      end
      default: known = 0;
    endcase
    if (known && data != expected)
      fail($sformatf("read of 0x%03h at t=%0d gave 0x%08h, expected 0x%08h", offset, time_value,
                     data, expected));
  endtask

  function longint time_of_cycle(longint value);
    return value - sb.epoch;
  endfunction

  // Register write that must be accepted.
  task poke(int offset, bit [31:0] data);
    bit [1:0] resp;
    write_reg(offset, data, 4'hF, resp);
    if (resp != 2'b00) fail($sformatf("write of 0x%08h to 0x%03h refused", data, offset));
  endtask

  task peek(int offset, output bit [31:0] data);
    bit [1:0] resp;
    read_reg(offset, data, resp);
  endtask

  // COMMANDS
  task stage(jt_shp_profile_s profile);
    bit [31:0] words[4];
    int offsets[4] = '{JT_SHP_REG_PROFILE_INTERVAL, JT_SHP_REG_PROFILE_TOLERANCE_LO,
                       JT_SHP_REG_PROFILE_TOLERANCE_HI, JT_SHP_REG_PROFILE_CONTROL};
    words[0] = jt_shp_interval_word(profile);
    words[1] = 32'(profile.tolerance);
    words[2] = 32'(profile.tolerance >> 32) & JT_SHP_TOLERANCE_HI_MASK;
    words[3] = jt_shp_control_word(profile);
    foreach (words[position])
    if (words[position] != staged_words[position] || $urandom_range(0, 9) == 0)
      poke(offsets[position], words[position]);
  endtask

  // Waits for the accepted command, then reads its results and hands them to the scoreboard.
  task finish_command();
    bit [31:0] status;
    bit [31:0] words[8];
    int offsets[8] = '{JT_SHP_REG_READ_INTERVAL, JT_SHP_REG_READ_TOLERANCE_LO,
                       JT_SHP_REG_READ_TOLERANCE_HI, JT_SHP_REG_READ_CONTROL,
                       JT_SHP_REG_READ_TAT_FRAC, JT_SHP_REG_READ_TAT_LO, JT_SHP_REG_READ_TAT_HI,
                       JT_SHP_REG_READ_FLAGS};
    jt_shp_readback_s results;
    jt_shp_host_op op = command_op;
    longint start_cycle = cycle();
    if (op == null || op.results_valid) return;
    wait_cycles($urandom_range(4, 10));
    forever begin
      peek(JT_SHP_REG_STATUS, status);
      if (in_reset) return;
      if (!status[1]) break;
      if (cycle() - start_cycle > sb.host_wait_bound + 200) begin
        fail($sformatf("CMD_BUSY still set %0d cycles after %s", cycle() - start_cycle,
                       op.text()));
        return;
      end
    end
    foreach (offsets[position]) peek(offsets[position], words[position]);
    results.interval = words[0];
    results.tolerance_lo = words[1];
    results.tolerance_hi = words[2];
    results.control = words[3];
    results.tat_frac = words[4];
    results.tat_lo = words[5];
    results.tat_hi = words[6];
    results.flags = words[7];
    last_results = results;
    results_known = 1;
    sb.attach_results(op, results);
    fork
      check_busy_window(op, command_busy_seen, command_clear_seen);
    join_none
  endtask

  // CMD_BUSY clears at the write-back at the end of cycle slot + 7.
  task check_busy_window(jt_shp_host_op op, longint busy_seen, longint clear_seen);
    while (!op.resolved && !in_reset && sb.ops.size() != 0) @(posedge vif.clk);
    if (!op.resolved) return;
    if (busy_seen >= 0 && busy_seen > op.slot + 8)
      fail($sformatf("%s: CMD_BUSY still set at t=%0d, slot t=%0d", op.text(), time_of_cycle(
                     busy_seen), time_of_cycle(op.slot)));
    if (clear_seen >= 0 && clear_seen < op.slot + 7)
      fail($sformatf("%s: CMD_BUSY clear at t=%0d, slot t=%0d", op.text(), time_of_cycle(
                     clear_seen), time_of_cycle(op.slot)));
  endtask

  static function bit [31:0] command_data(int opcode, int target, int index);
    return (32'(opcode) << 20) | (32'(target) << 16) | 32'(index & 'hFFF);
  endfunction

  task command(int opcode, int target, int index, output bit okay);
    bit [1:0] resp;
    write_reg(JT_SHP_REG_COMMAND, command_data(opcode, target, index), 4'hF, resp);
    okay = (resp == 2'b00);
    if (okay) finish_command();
  endtask

  task commit(int target, int index, jt_shp_profile_s profile, bit refill = 1);
    bit okay;
    stage(profile);
    if (target == JT_SHP_TARGET_PORT) index = $urandom_range(0, 4095);
    command(refill ? JT_SHP_OP_COMMIT_REFILL : JT_SHP_OP_COMMIT, target, index, okay);
    if (!okay)
      fail($sformatf("commit to %s %0d refused", jt_shp_target_name(target), index));
  endtask

  task read_entity(int target, int index, output jt_shp_readback_s result);
    bit okay;
    if (target == JT_SHP_TARGET_PORT) index = $urandom_range(0, 4095);
    command(JT_SHP_OP_READ, target, index, okay);
    if (!okay) fail($sformatf("read of %s %0d refused", jt_shp_target_name(target), index));
    result = last_results;
  endtask

  // PROFILES
  function jt_shp_profile_s profile_unshaped(bit enable = 1);
    jt_shp_profile_s profile = jt_shp_model::zero_profile();
    profile.enable = enable;
    profile.tolerance = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 1 << 20);
    profile.adjust = $urandom_range(0, 63) - 32;
    return profile;
  endfunction

  // Interval of the given rate, rounded as firmware would.
  function jt_shp_profile_s profile_rate(real bytes_per_clock, longint unsigned tolerance,
                                        int adjust, bit enable = 1);
    jt_shp_profile_s profile = jt_shp_model::zero_profile();
    real interval = (2.0 ** 24) / bytes_per_clock;
    int unsigned exponent = 0;
    longint mantissa;
    while (interval / (2.0 ** exponent) >= 262143.5 && exponent < 31) exponent++;
    mantissa = longint'(interval / (2.0 ** exponent));
    if (mantissa < 1) mantissa = 1;
    if (mantissa > 262143) mantissa = 262143;
    profile.enable = enable;
    profile.adjust = adjust;
    profile.tolerance = tolerance & 44'hFFF_FFFF_FFFF;
    profile.mant = int'(mantissa);
    profile.expo = exponent;
    return profile;
  endfunction

  function longint unsigned random_tolerance();
    case ($urandom_range(0, 7))
      0: return $urandom_range(0, 64);
      1, 2: return $urandom_range(64, sb.queue_lateness);
      3, 4: return $urandom_range(sb.queue_lateness, 20000);
      5, 6: return $urandom_range(20000, 2000000);
      default: return (longint'($urandom) << 12) | $urandom_range(0, 4095);
    endcase
  endfunction

  // Scale raises the rate, for nodes and the port that carry many queues.
  function jt_shp_profile_s profile_random(int kind, real scale = 1.0);
    real rate;
    if (kind == JT_SHP_RATE_MIXED) begin
      int unsigned roll = $urandom_range(0, 9);
      kind = (roll < 3) ? JT_SHP_RATE_UNSHAPED : (roll < 7) ? JT_SHP_RATE_FAST : JT_SHP_RATE_SLOW;
    end
    if (kind == JT_SHP_RATE_UNSHAPED) return profile_unshaped();
    if (kind == JT_SHP_RATE_FAST) rate = 0.2 * (100.0 ** ($urandom_range(0, 1000) / 1000.0));
    else rate = 0.002 * (100.0 ** ($urandom_range(0, 1000) / 1000.0));
    return profile_rate(rate * scale, random_tolerance(), $urandom_range(0, 63) - 32);
  endfunction

  // Commits the port, every node and the first queue_count queues, each of the given kind.
  task configure_all(int kind, int queue_count = -1);
    if (queue_count < 0 || queue_count > num_queues) queue_count = num_queues;
    port_kind = (kind == JT_SHP_RATE_UNSHAPED) ? kind : ($urandom_range(0, 1) ?
        JT_SHP_RATE_UNSHAPED : JT_SHP_RATE_FAST);
    commit(JT_SHP_TARGET_PORT, 0, profile_random(port_kind, 20.0));
    for (int node = 0; node < num_nodes; node++) begin
      node_kind[node] = kind;
      commit(JT_SHP_TARGET_NODE, node, profile_random(kind, 4.0));
    end
    for (int queue = 0; queue < queue_count; queue++) begin
      queue_kind[queue] = kind;
      commit(JT_SHP_TARGET_QUEUE, queue, profile_random(kind));
    end
  endtask

  // HOST TRAFFIC
  task start_host_traffic(int unsigned commit_percent = 40);
    host_commit_percent = commit_percent;
    if (host_traffic_on) return;
    host_traffic_on = 1;
    host_traffic_running = 1;
    fork
      host_traffic();
    join_none
  endtask

  task stop_host_traffic();
    host_traffic_on = 0;
    while (host_traffic_running) @(posedge vif.clk);
  endtask

  function int pick_queue();
    if (qm.hot_queues.size() != 0 && $urandom_range(0, 1) == 0)
      return qm.hot_queues[$urandom_range(0, qm.hot_queues.size() - 1)];
    if (qm.active_queues.size() != 0 && $urandom_range(0, 1) == 0)
      return qm.active_queues[$urandom_range(0, qm.active_queues.size() - 1)];
    return $urandom_range(0, num_queues - 1);
  endfunction

  task host_traffic();
    while (host_traffic_on) begin
      int unsigned roll = $urandom_range(0, 99);
      int target = (roll < 70) ? JT_SHP_TARGET_QUEUE : (roll < 95) ? JT_SHP_TARGET_NODE :
          JT_SHP_TARGET_PORT;
      int index = pick_queue();
      jt_shp_readback_s result;
      if (target == JT_SHP_TARGET_NODE) index = index / 16;
      wait_cycles($urandom_range(10, 300));
      if (!host_traffic_on) break;
      if ($urandom_range(0, 99) < host_commit_percent) begin
        jt_shp_profile_s profile;
        case (target)
          JT_SHP_TARGET_QUEUE: profile = profile_random(queue_kind[index]);
          JT_SHP_TARGET_NODE: profile = profile_random(node_kind[index], 4.0);
          default: profile = profile_random(port_kind, 20.0);
        endcase
        if ($urandom_range(0, 19) == 0) profile.enable = 0;
        commit(target, index, profile, $urandom_range(0, 1));
      end else read_entity(target, index, result);
    end
    host_traffic_running = 0;
  endtask

  // CHECKS
  // Illegal heads stop for a while, so that the counts are settled when read.
  task check_counts(bit clear);
    bit [31:0] data;
    bit [1:0] resp;
    qm.illegal_hold = 1;
    wait_cycles(24);
    peek(JT_SHP_REG_DUPLICATE_COUNT, data);
    peek(JT_SHP_REG_RANGE_COUNT, data);
    if (clear) begin
      write_reg(JT_SHP_REG_DUPLICATE_COUNT, $urandom, 4'hF, resp);
      write_reg(JT_SHP_REG_RANGE_COUNT, $urandom, 4'hF, resp);
      peek(JT_SHP_REG_DUPLICATE_COUNT, data);
      peek(JT_SHP_REG_RANGE_COUNT, data);
    end
    qm.illegal_hold = 0;
  endtask

  // Reads back the port, every node and every queue, then checks what is left.
  task final_check();
    jt_shp_readback_s result;
    stop_host_traffic();
    qm.enabled = 0;
    read_entity(JT_SHP_TARGET_PORT, 0, result);
    for (int node = 0; node < num_nodes; node++) read_entity(JT_SHP_TARGET_NODE, node, result);
    for (int queue = 0; queue < num_queues; queue++)
    read_entity(JT_SHP_TARGET_QUEUE, queue, result);
    check_counts(0);
    wait_cycles(16);
    sb.final_check(cycle());
  endtask

  function void report();
    sb.report();
    coverage.report();
    $display("%s: %0d arrivals, %0d heads, %0d duplicate and %0d range heads sent, %0d queued",
             qm.name, qm.arrivals, qm.heads_sent, qm.duplicates_sent, qm.ranges_sent,
             qm.backlog());
    $display("host: %0d writes, %0d reads", host.writes, host.reads);
  endfunction
endclass
