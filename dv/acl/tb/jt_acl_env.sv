// ACL testbench environment: clocked traffic, the host port monitor and register model, and
// the command helpers.

class jt_acl_command_record;
  tb_command_t command;
  longint accept_cycle;
  longint accept_slot;  // unheld cycles before acceptance
  longint slot = -1;
  longint slot_cycle = -1;
  longint done_cycle = -1;  // acceptance of the next command
  longint clear_seen = -1;  // first sample that showed CMD_BUSY clear
  tb_entry_t read_entry;  // what a read command finds, from its slot on
  tb_entry_t old_entry;   // what a write command replaces, from its slot on
endclass

class jt_acl_env;
  virtual jt_acl_tb_if vif;
  virtual jt_acl_axi_if axi_vif;
  tb_build_t build;
  int latency;
  string test_name = "test";
  int unsigned test_errors;
  longint cycle;

  jt_acl_table_model model;
  jt_acl_coverage coverage;
  jt_acl_scoreboard sb;
  jt_acl_axi_host host;
  jt_acl_key_source key_source;
  jt_acl_observer observers[$];

  // TRAFFIC
  int valid_percent = 90;
  int hold_percent = 0;  // chance a hold starts in a cycle
  int hold_length_max = 4;
  int idle_every = 64;  // an idle slot at least every idle_every unheld cycles
  bit idle_on_demand;  // a waiting command gets the next unheld cycle as its idle slot
  bit number_tags = 1;  // tags count up, so that a log names each key
  bit traffic_on;
  int flight_hold_offset = -1;  // a hold this many unheld cycles after the command's slot
  int flight_hold_length = 1;

  int unsigned hold_left;
  int unsigned since_idle;
  bit [15:0] next_tag;
  longint slot_count;  // unheld cycles since time zero
  bit last_held;
  tb_port_t last_port;

  // RESET
  bit reset_request;
  bit in_reset;
  int unsigned reset_left;
  int first_access;
  bit first_access_done;
  bit key_on_release = 1;
  longint release_cycle;
  longint resets;
  jt_acl_command_record cut_command;  // write that the last reset may have cut short
  event released;

  // RESET IN A COMMAND'S FLIGHT
  // Armed before a command is written, bound to it at acceptance, and dropped at the falling edge
  // of the cycle flight_reset_offset unheld cycles after its slot (a held cycle there if
  // flight_reset_held), after that cycle's inputs are driven.
  bit flight_reset_armed;
  int flight_reset_offset;
  bit flight_reset_held;
  int flight_reset_length = 1;
  jt_acl_command_record flight_reset_record;
  jt_acl_command_record flight_reset_cut;  // command of the last flight reset
  longint flight_reset_cycle = -1;
  longint flight_resets;

  // REGISTER MODEL
  // Values of the current cycle; reads are checked before the writes of the cycle apply.
  bit [31:0] stage_words[8];
  bit [31:0] command_register;
  bit [31:0] error_count;
  bit [15:0] global_default;
  bit [15:0] global_default_last_unheld;
  bit range_key_last;  // out-of-range key taken in the cycle before
  tb_entry_t readback_old;
  tb_entry_t readback_new;
  int readback_phase;  // 0 settled, 1 read accepted, 2 read slotted
  jt_acl_command_record current;  // last accepted command
  jt_acl_command_record previous;
  bit command_lock;
  int unsigned busy_bound;
  localparam int SLOT_RING = 256;
  longint slot_ring[SLOT_RING];  // unheld cycles before each recent cycle

  // HOST PORT MONITOR
  bit monitor_aw;
  bit monitor_w;
  bit monitor_ar;
  bit [11:0] monitor_aw_address;
  bit [31:0] monitor_w_data;
  bit [3:0] monitor_w_strobe;
  bit [11:0] monitor_ar_address;
  bit write_answered;
  bit read_answered;

  // MEASURES
  longint longest_command_wait;
  longint commands_accepted;
  longint commands_refused;
  longint results_seen;
  longint idle_slots;
  longint held_cycles;
  longint latency_cycles_min = -1;
  longint latency_cycles_max;
  longint range_keys_taken;
  longint writes_checked;
  longint reads_checked;

  function new(virtual jt_acl_tb_if vif, virtual jt_acl_axi_if axi_vif, tb_build_t build);
    this.vif = vif;
    this.axi_vif = axi_vif;
    this.build = build;
    latency = latency_of(build);
    busy_bound = 2 * latency + 16;
    model = new(build);
    coverage = new();
    sb = new(build, model, coverage);
    host = new(axi_vif);
    key_source = new(build);
    in_reset = 1;
    reset_left = 4;
    clear_registers();
  endfunction

  function void fail(string message);
    test_errors++;
    if (test_errors <= 20) $error("%s: %s", test_name, message);
  endfunction

  function int errors();
    return test_errors + sb.errors + host.errors;
  endfunction

  function void clear_registers();
    foreach (stage_words[word]) stage_words[word] = 0;
    command_register = 0;
    error_count = 0;
    global_default = 0;
    global_default_last_unheld = 0;
    range_key_last = 0;
    readback_old = '{value: '0, known: '1};
    readback_new = readback_old;
    readback_phase = 0;
    current = null;
    previous = null;
    monitor_aw = 0;
    monitor_w = 0;
    monitor_ar = 0;
    write_answered = 0;
    read_answered = 0;
  endfunction

  // BUILD REGISTER
  function bit [31:0] build_word();
    bit [31:0] word = 0;
    word[3:0]   = 4'(jt_acl_table_model::log2(build.num_lists));
    word[7:4]   = 4'(build.levels);
    word[11:8]  = 4'(jt_acl_table_model::log2(build.level_size));
    word[15:12] = 4'(jt_acl_table_model::log2(build.rows));
    word[19:16] = 4'(build.ways);
    word[23:20] = 4'(jt_acl_table_model::log2(build.rule_ids));
    word[29:24] = 6'(build.spill_entries);
    return word;
  endfunction

  // CLOCKED STIMULUS
  task start();
    drive_idle();
    fork
      clock_loop();
    join_none
  endtask

  function void drive_idle();
    vif.up_valid = 0;
    vif.up_list = 0;
    vif.up_src_addr = 0;
    vif.up_dst_addr = 0;
    vif.up_src_port = 0;
    vif.up_dst_port = 0;
    vif.up_protocol = 0;
    vif.up_tag = 0;
    vif.hold = 0;
  endfunction

  function void drive_key(bit valid, tb_key_t key);
    vif.up_valid = valid;
    vif.up_list = key.list;
    vif.up_src_addr = key.src_addr;
    vif.up_dst_addr = key.dst_addr;
    vif.up_src_port = key.src_port;
    vif.up_dst_port = key.dst_port;
    vif.up_protocol = key.protocol;
    vif.up_tag = key.tag;
  endfunction

  function tb_port_t sample_port();
    tb_port_t port;
    port.valid = vif.down_valid;
    port.hit = vif.down_hit;
    port.rule_id = vif.down_rule_id;
    port.result = vif.down_result;
    port.error = vif.down_error;
    port.tag = vif.down_tag;
    return port;
  endfunction

  static function tb_key_t junk_key();
    tb_key_t key;
    key.list = 8'($urandom);
    key.src_addr = $urandom;
    key.dst_addr = $urandom;
    key.src_port = 16'($urandom);
    key.dst_port = 16'($urandom);
    key.protocol = 8'($urandom);
    key.tag = 16'($urandom);
    return key;
  endfunction

  function bit command_waiting();
    return current != null && current.slot < 0;
  endfunction

  // Every event of a cycle is handled at its falling edge: the outputs of the cycle are seen,
  // the host port is monitored, then the inputs of the cycle are driven.
  task clock_loop();
    forever begin
      tb_port_t port;
      @(negedge vif.clk);
      cycle = longint'(vif.cycle);
      port = sample_port();

      // RESET
      if (reset_request && !in_reset) begin
        vif.rst_n = 0;
        in_reset = 1;
        reset_request = 0;
        enter_reset();
        drive_idle();
        continue;
      end
      if (in_reset) begin
        drive_idle();
        if (vif.rst_n === 1'b0 && cycle > 0 && port !== '0)
          fail("result ports not zero in reset");
        if (reset_left > 1) begin
          reset_left--;
          continue;
        end
        vif.rst_n = 1;
        in_reset = 0;
        release_cycle = cycle;
        last_held = 0;
        hold_left = 0;
        since_idle = 0;
        if (first_access != 0) begin
          fork
            run_first_access(first_access);
          join_none
        end
        ->released;
      end

      // HOST PORT
      slot_ring[cycle%SLOT_RING] = slot_count;
      monitor_host();

      // RESULT PORTS AND INPUTS
      drive_cycle(port);

      // RESET IN A COMMAND'S FLIGHT
      if (flight_reset_due()) begin
        flight_reset_cut = flight_reset_record;
        flight_reset_record = null;
        flight_reset_cycle = cycle;
        flight_resets++;
        vif.rst_n = 0;
        in_reset = 1;
        reset_left = flight_reset_length;
        first_access = 0;
        enter_reset();
        drive_idle();
      end
    end
  endtask

  // Unheld cycles before this one count from zero at the command's slot; a held cycle carries
  // the count of the unheld cycle it delays.
  function bit flight_reset_due();
    longint unheld;
    if (flight_reset_record == null || flight_reset_record.slot < 0) return 0;
    unheld = last_held ? slot_count : slot_count - 1;
    return last_held == flight_reset_held &&
        unheld == flight_reset_record.slot + flight_reset_offset;
  endfunction

  function void arm_flight_reset(int offset, bit held, int cycles);
    flight_reset_offset = offset;
    flight_reset_held = held;
    flight_reset_length = (cycles < 1) ? 1 : cycles;
    flight_reset_record = null;
    flight_reset_armed = 1;
  endfunction

  function void disarm_flight_reset();
    flight_reset_armed = 0;
    flight_reset_record = null;
  endfunction

  function void enter_reset();
    resets++;
    host.resets++;
    cut_command = null;
    if (current != null && current.clear_seen < 0 && !current.command.read) begin
      bit surely_done = current.slot >= 0 && slot_count - current.slot > busy_bound;
      if (!surely_done) begin
        // A write that took its slot is already in the model, so the entry
        // is blurred against what it replaced.
        if (current.slot >= 0) model.put(current.command.target, current.command.index, current.old_entry);
        model.blur(current.command.target, current.command.index, current.command.data);
        cut_command = current;
      end
    end
    sb.on_reset();
    clear_registers();
  endfunction

  function bit next_hold();
    if (hold_left > 0) begin
      hold_left--;
      return 1;
    end
    if (flight_hold_offset >= 0 && current != null && current.slot >= 0 &&
        slot_count == current.slot + flight_hold_offset) begin
      hold_left = flight_hold_length - 1;
      flight_hold_offset = -1;
      coverage.sample_hold(1, int'(slot_count - current.slot));
      return 1;
    end
    if (hold_percent > 0 && $urandom_range(0, 99) < hold_percent) begin
      hold_left = $urandom_range(0, hold_length_max - 1);
      if (current != null && current.slot >= 0 && slot_count - current.slot <= latency)
        coverage.sample_hold(1, int'(slot_count - current.slot));
      else coverage.sample_hold(0, 0);
      return 1;
    end
    return 0;
  endfunction

  function void drive_cycle(tb_port_t port);
    bit first = (cycle == release_cycle);
    bit hold = first ? 0 : next_hold();
    bit valid;
    tb_key_t key;

    // HELD OUTPUTS
    if (last_held && port !== last_port)
      fail($sformatf("result ports changed under the hold in cycle %0d", cycle));
    last_port = port;
    last_held = hold;

    if (hold) begin
      held_cycles++;
      valid = $urandom_range(0, 1);
      drive_key(valid, junk_key());
      vif.hold = 1;
      range_key_last = 0;
      return;
    end

    // KEY OR IDLE SLOT
    if (first && key_on_release) valid = 1;
    else if (!traffic_on || since_idle + 1 >= idle_every || (idle_on_demand && command_waiting()))
      valid = 0;
    else valid = $urandom_range(0, 99) < valid_percent;
    if (valid) begin
      key = key_source.next_key();
      if (number_tags) key.tag = next_tag++;
    end else key = '{default: 0};
    drive_key(valid, key);
    vif.hold = 0;

    // RESULT OF THIS SLOT
    begin
      jt_acl_pending delivered = sb.check_unheld(slot_count, port, global_default_last_unheld);
      if (delivered != null) begin
        tb_result_t result;
        longint taken = cycle - delivered.cycle;
        results_seen++;
        if (latency_cycles_min < 0 || taken < latency_cycles_min) latency_cycles_min = taken;
        if (taken > latency_cycles_max) latency_cycles_max = taken;
        result.hit = port.hit === 1'b1;
        result.rule_id = 13'(port.rule_id);
        result.result = 16'(port.result);
        result.error = port.error === 1'b1;
        result.tag = 16'(port.tag);
        foreach (observers[i]) observers[i].result_seen(delivered.key, delivered.slot, result);
      end
    end
    global_default_last_unheld = global_default;

    // SLOT
    range_key_last = 0;
    if (valid) begin
      jt_acl_pending taken = sb.key_slotted(key, slot_count);
      taken.cycle = cycle;
      if (key.list >= build.num_lists) begin
        range_key_last = 1;
        range_keys_taken++;
      end
      since_idle++;
      foreach (observers[i]) observers[i].key_slotted(key, slot_count);
    end else begin
      since_idle = 0;
      idle_slots++;
      if (command_waiting()) command_takes_slot();
    end
    slot_count++;
  endfunction

  function void command_takes_slot();
    tb_entry_t entry;
    current.slot = slot_count;
    current.slot_cycle = cycle;
    if (!current.command.read) current.old_entry = model.get(current.command.target, current.command.index);
    if (slot_count - current.accept_slot > longest_command_wait)
      longest_command_wait = slot_count - current.accept_slot;
    entry = sb.command_slotted(current.command, slot_count);
    if (current.command.read) begin
      current.read_entry = entry;
      readback_new = entry;
      readback_phase = 2;
    end
    foreach (observers[i]) observers[i].command_slotted(current.command, slot_count);
  endfunction

  // HOST PORT MONITOR
  // Requests are seen in the cycle whose closing edge takes them, responses in the first cycle
  // they are offered.
  function void monitor_host();
    bit count_cleared = 0;
    if (axi_vif.awvalid === 1'b1 && axi_vif.awready === 1'b1) begin
      monitor_aw = 1;
      monitor_aw_address = axi_vif.awaddr;
    end
    if (axi_vif.wvalid === 1'b1 && axi_vif.wready === 1'b1) begin
      monitor_w = 1;
      monitor_w_data = axi_vif.wdata;
      monitor_w_strobe = axi_vif.wstrb;
    end
    if (axi_vif.arvalid === 1'b1 && axi_vif.arready === 1'b1) begin
      monitor_ar = 1;
      monitor_ar_address = axi_vif.araddr;
    end

    // READ RESPONSE, against the values of the cycle before
    if (axi_vif.rvalid === 1'b1 && !read_answered) begin
      read_answered = 1;
      if (!monitor_ar) fail("read response without a request");
      else check_read(monitor_ar_address, axi_vif.rdata, axi_vif.rresp);
    end
    if (axi_vif.rvalid === 1'b1 && axi_vif.rready === 1'b1) begin
      read_answered = 0;
      monitor_ar = 0;
    end

    // COUNT OF THIS CYCLE
    if (range_key_last && error_count != 32'hFFFF_FFFF) error_count++;

    // WRITE RESPONSE, taking effect in this cycle
    if (axi_vif.bvalid === 1'b1 && !write_answered) begin
      write_answered = 1;
      if (!monitor_aw || !monitor_w) fail("write response without a request");
      else apply_write(monitor_aw_address, monitor_w_data, monitor_w_strobe, axi_vif.bresp);
    end
    if (axi_vif.bvalid === 1'b1 && axi_vif.bready === 1'b1) begin
      write_answered = 0;
      monitor_aw = 0;
      monitor_w = 0;
    end
  endfunction

  // REGISTER RULES
  static function bit mapped(bit [11:0] offset);
    if (offset[1:0] != 0) return 0;
    if (offset <= REG_GLOBAL_DEFAULT) return 1;
    return offset >= REG_STAGE0 && offset <= REG_READ0 + 12'h1C;
  endfunction

  static function bit writable(bit [11:0] offset);
    if (!mapped(offset)) return 0;
    return offset == REG_COMMAND || offset == REG_ERROR_COUNT || offset == REG_GLOBAL_DEFAULT ||
        (offset >= REG_STAGE0 && offset < REG_READ0);
  endfunction

  function bit [1:0] expected_write_response(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe);
    if (!writable(offset) || strobe != 4'hF) return 2'b10;
    if (offset == REG_COMMAND && !model.command_legal(data[19:16], data[15:0])) return 2'b10;
    return 2'b00;
  endfunction

  function void apply_write(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe, logic [1:0] resp);
    bit [1:0] expected = expected_write_response(offset, data, strobe);
    writes_checked++;
    if (resp !== expected) begin
      fail($sformatf("write of 0x%08h to 0x%03h strobe %b answered %b, expected %b", data, offset,
                     strobe, resp, expected));
      return;
    end
    if (expected != 2'b00) begin
      if (offset == REG_COMMAND) commands_refused++;
      return;
    end
    case (offset)
      REG_COMMAND: accept_command(data);
      REG_ERROR_COUNT: error_count = range_key_last;
      REG_GLOBAL_DEFAULT: global_default = data[15:0];
      default: stage_words[(offset-REG_STAGE0)>>2] = data;
    endcase
  endfunction

  function void accept_command(bit [31:0] data);
    jt_acl_command_record record = new();
    bit [ENTRY_BITS-1:0] staged;
    foreach (stage_words[word]) staged[32*word+:32] = stage_words[word];
    command_register = data & 32'h010F_FFFF;
    record.command.read = data[24];
    record.command.target = data[19:16];
    record.command.index = data[15:0];
    record.command.data = data[24] ? '0 : staged & jt_acl_table_model::width_mask(data[19:16]);
    record.accept_cycle = cycle;
    record.accept_slot = slot_count;
    commands_accepted++;
    if (flight_reset_armed) begin
      flight_reset_record = record;
      flight_reset_armed = 0;
    end
    if (current != null) begin
      if (current.slot < 0)
        fail($sformatf("command accepted in cycle %0d while the one of cycle %0d waits for its slot",
                       cycle, current.accept_cycle));
      if (current.done_cycle < 0) current.done_cycle = cycle;
      settle_readback(current);
    end
    previous = current;
    current = record;
    if (record.command.read) begin
      readback_phase = 1;
    end
  endfunction

  // A completed read leaves its entry in READ0 to READ7.
  function void settle_readback(jt_acl_command_record record);
    if (record == null || !record.command.read || record.slot < 0) return;
    if (record != current && readback_phase == 0) return;
    readback_old = record.read_entry;
    readback_phase = 0;
  endfunction

  function void check_read(bit [11:0] offset, logic [31:0] data, logic [1:0] resp);
    bit [31:0] expected = 0;
    bit [31:0] known = '1;
    reads_checked++;
    if (!mapped(offset)) begin
      if (resp !== 2'b10 || data !== 0)
        fail($sformatf("read of unmapped 0x%03h gave 0x%08h, response %b", offset, data, resp));
      return;
    end
    if (resp !== 2'b00) begin
      fail($sformatf("read of 0x%03h answered %b", offset, resp));
      return;
    end
    case (offset)
      REG_ID: expected = ID_VALUE;
      REG_BUILD: expected = build_word();
      REG_STATUS: begin
        check_status(data);
        return;
      end
      REG_COMMAND: expected = command_register;
      REG_ERROR_COUNT: expected = error_count;
      REG_GLOBAL_DEFAULT: expected = 32'(global_default);
      default:
      if (offset < REG_READ0) expected = stage_words[(offset-REG_STAGE0)>>2];
      else begin
        check_readback((offset - REG_READ0) >> 2, data);
        return;
      end
    endcase
    if (data !== expected)
      fail($sformatf("read of 0x%03h in cycle %0d gave 0x%08h, expected 0x%08h", offset,
                     cycle - 1, data, expected));
  endfunction

  function void check_readback(int word, logic [31:0] data);
    bit [31:0] old_value = readback_old.value[32*word+:32];
    bit [31:0] old_known = readback_old.known[32*word+:32];
    bit [31:0] new_value = readback_new.value[32*word+:32];
    bit [31:0] new_known = readback_new.known[32*word+:32];
    bit old_fits = ((data ^ old_value) & old_known) === 0;
    bit new_fits = ((data ^ new_value) & new_known) === 0;
    // A slotted read's entry is due exactly at its completion edge.
    if (readback_phase == 2 && current != null && current.command.read) begin
      bit done = slot_ring[(cycle-1)%SLOT_RING] > current.slot + completion_edges(current.command);
      if (done ? new_fits : old_fits) return;
      fail($sformatf("READ%0d gave 0x%08h in cycle %0d, expected 0x%08h (known 0x%08h) %s completion",
                     word, data, cycle - 1, done ? new_value : old_value,
                     done ? new_known : old_known, done ? "after" : "before"));
      return;
    end
    if (old_fits || (readback_phase == 2 && new_fits)) return;
    fail($sformatf("READ%0d gave 0x%08h, expected 0x%08h (known 0x%08h)%s", word, data,
                   readback_phase == 2 ? new_value : old_value,
                   readback_phase == 2 ? new_known : old_known,
                   readback_phase == 0 ? "" : " or the entry before"));
  endfunction

  // Unheld edges from a command's slot to its completion, by the specification's table
  function int completion_edges(tb_command_t command);
    int levels = build.levels;
    case (command.target)
      TABLE_ROOT: return command.read ? 4 : 1;
      1, 2, 3, 4: return command.read ? 4 * command.target + 4 : 4 * command.target + 1;
      TABLE_SPILL: return 5;
      TABLE_BUCKET: return command.read ? 4 * levels + 8 : 4 * levels + 5;
      default: return command.read ? 4 * levels + 14 : 4 * levels + 11;
    endcase
  endfunction

  // STATUS of the cycle before: pending up to the command's slot cycle, busy from acceptance
  // until the edge that completes the command, counted in unheld edges after its slot.
  function void check_status(logic [31:0] data);
    longint sample = cycle - 1;
    jt_acl_command_record record = current;
    bit pending_must;
    bit pending_may;
    bit busy_must;
    bit busy_may;
    if (data[31:2] !== 0) fail($sformatf("STATUS reserved bits set: 0x%08h", data));
    if (record != null && record.accept_cycle > sample) record = previous;
    if (record == null) begin
      if (data[1:0] !== 2'b00) fail($sformatf("STATUS 0x%08h with no command", data));
      return;
    end
    pending_must = record.slot < 0 || sample <= record.slot_cycle;
    pending_may = pending_must;
    busy_must = record.slot < 0 || sample <= record.slot_cycle ||
        slot_ring[sample%SLOT_RING] <= record.slot + completion_edges(record.command);
    busy_may = busy_must;
    if (data[1] !== pending_must && !(pending_may && data[1] === 1'b1))
      fail($sformatf("STATUS CMD_PENDING %b in cycle %0d, command accepted in cycle %0d, slot in cycle %0d",
                     data[1], sample, record.accept_cycle, record.slot_cycle));
    if (data[0] !== busy_must && !(busy_may && data[0] === 1'b1))
      fail($sformatf("STATUS CMD_BUSY %b in cycle %0d, command accepted in cycle %0d, slot in cycle %0d",
                     data[0], sample, record.accept_cycle, record.slot_cycle));
    if (data[0] === 1'b0 && record.slot >= 0 && sample > record.slot_cycle) begin
      if (record.clear_seen < 0) record.clear_seen = sample;
      settle_readback(record);
    end
  endfunction

  // FIRST ACCESS AFTER RESET
  // An access offered in the first cycle after reset is taken at the end of the second.
  task run_first_access(int kind);
    bit [31:0] data;
    bit [1:0] response;
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    longint start = release_cycle;
    if (kind == 1) host.read(REG_ID, data, response, response_cycle, accept_cycle, aborted, 1);
    else
      host.write(REG_GLOBAL_DEFAULT, $urandom, 4'hF, response, response_cycle, accept_cycle,
                 aborted, 1);
    if (!aborted && accept_cycle != start + 1)
      fail($sformatf("access offered in cycle %0d, the first after reset, taken in cycle %0d",
                     start, accept_cycle));
    if (!aborted && response != 2'b00) fail("access after reset refused");
    first_access_done = 1;
  endtask

  // RESET
  task reset_dut(int cycles = 4, int first_access = 0);
    this.first_access = first_access;
    first_access_done = (first_access == 0);
    reset_left = (cycles < 1) ? 1 : cycles;
    reset_request = 1;
    @(released);
    while (!first_access_done) @(posedge vif.clk);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task wait_released();
    while (in_reset) @(posedge vif.clk);
  endtask

  // TRAFFIC
  task start_traffic();
    traffic_on = 1;
  endtask

  // Waits until every taken key has its result.
  task stop_traffic();
    traffic_on = 0;
    while (sb.pending.size() != 0) @(posedge vif.clk);
    @(negedge vif.clk);
  endtask

  // REGISTER ACCESS
  task write_register(bit [11:0] offset, bit [31:0] data, output bit [1:0] response,
                      input bit [3:0] strobe = 4'hF);
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    host.write(offset, data, strobe, response, response_cycle, accept_cycle, aborted);
    if (aborted) response = 2'b11;
  endtask

  task read_register(bit [11:0] offset, output bit [31:0] data, output bit [1:0] response);
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    host.read(offset, data, response, response_cycle, accept_cycle, aborted);
    if (aborted) response = 2'b11;
  endtask

  // COMMANDS
  task lock();
    while (command_lock) @(posedge vif.clk);
    command_lock = 1;
  endtask

  task unlock();
    command_lock = 0;
  endtask

  // Writes the staging words the entry needs that do not already hold its bits.
  task stage_entry(int unsigned target, bit [ENTRY_BITS-1:0] data, output bit aborted);
    int words = (jt_acl_table_model::entry_width(target) + 31) / 32;
    bit [1:0] response;
    aborted = 0;
    for (int word = 0; word < words; word++)
    if (stage_words[word] != data[32*word+:32] || $urandom_range(0, 9) == 0) begin
      write_register(REG_STAGE0 + 12'(4 * word), data[32*word+:32], response);
      if (response == 2'b11) begin
        aborted = 1;
        return;
      end
    end
  endtask

  task command(tb_command_t command, output bit slverr);
    lock();
    command_unlocked(command, slverr);
    unlock();
  endtask

  task command_unlocked(tb_command_t command, output bit slverr);
    bit [1:0] response;
    bit aborted = 0;
    slverr = 1;
    if (!command.read) stage_entry(command.target, command.data, aborted);
    if (aborted) return;
    write_register(REG_COMMAND, command_word(command), response);
    slverr = response != 2'b00;
  endtask

  // Polls STATUS until CMD_BUSY is clear; false on a reset or a time-out.
  task wait_command_done(output bit done);
    bit [31:0] status;
    bit [1:0] response;
    longint start = cycle;
    done = 0;
    forever begin
      read_register(REG_STATUS, status, response);
      if (response != 2'b00) return;
      if (!status[0]) break;
      if (cycle - start > 20000) begin
        fail("CMD_BUSY still set 20000 cycles after a command");
        return;
      end
    end
    done = 1;
  endtask

  task read_entry(int unsigned target, int unsigned index, output bit [255:0] data,
                  output bit slverr);
    tb_command_t command;
    bit done;
    bit [1:0] response;
    data = '0;
    command.read = 1;
    command.target = target;
    command.index = index;
    command.data = '0;
    lock();
    command_unlocked(command, slverr);
    if (!slverr) begin
      wait_command_done(done);
      if (done)
        for (int word = 0; word < 8; word++) begin
          bit [31:0] value;
          read_register(REG_READ0 + 12'(4 * word), value, response);
          data[32*word+:32] = value;
        end
    end
    unlock();
  endtask

  // Write command that must be accepted.
  task write_entry(int unsigned target, int unsigned index, bit [ENTRY_BITS-1:0] data);
    tb_command_t command;
    bit slverr;
    command.read = 0;
    command.target = target;
    command.index = index;
    command.data = data;
    this.command(command, slverr);
    if (slverr && !in_reset)
      fail($sformatf("write command to table %0d index %0d refused", target, index));
  endtask

  // Waits for the last command to take its slot.
  task wait_command_slotted();
    while (command_waiting()) @(posedge vif.clk);
  endtask

  function void report();
    sb.report();
    coverage.report(build);
    $display("%s: results %0d to %0d clock cycles after their keys, holds included", test_name,
             latency_cycles_min, latency_cycles_max);
    $display("%s: %0d commands accepted, %0d refused, longest wait for a slot %0d unheld cycles",
             test_name, commands_accepted, commands_refused, longest_command_wait);
    $display("%s: %0d idle slots, %0d held cycles, %0d resets, %0d out-of-range keys, %0d unknown lookups",
             test_name, idle_slots, held_cycles, resets, range_keys_taken, model.unknown_lookups);
    $display("host: %0d writes, %0d reads, %0d responses checked", host.writes, host.reads,
             writes_checked + reads_checked);
  endfunction
endclass
