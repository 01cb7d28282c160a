// REFUSED WRITES
// Every writable register is given a value that a write would change, ERROR_COUNT by
// out-of-range keys, and is then written with each partial strobe, idle and under traffic. A
// refused write must leave its register, and every other, as it was.
class jt_acl_refused_writes_test extends jt_acl_limit_base;
  bit [11:0] offsets[$];

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  task refused_write(bit [11:0] offset, bit [31:0] data, bit [3:0] strobe);
    bit [1:0] response;
    env.write_register(offset, data, response, strobe);
    if (response != 2'b10)
      env.fail($sformatf("write to 0x%03h with strobe %b answered %b, expected SLVERR", offset,
                         strobe, response));
  endtask

  task count_range_keys(int cycles);
    env.start_traffic();
    env.wait_cycles(cycles);
    env.stop_traffic();
  endtask

  virtual task run();
    bit [31:0] values[bit [11:0]];
    bit [31:0] data;
    bit [1:0] response;
    tb_command_t command;
    env.wait_released();
    env.host.random_timing = 0;
    require(build.num_lists < 256, "this build has no out-of-range list to count");

    // NONZERO COUNT
    for (int list = build.num_lists; list < 256; list++) source.filler_lists.push_back(list);
    env.valid_percent = 100;
    env.idle_every = 64;
    count_range_keys(200);
    require(observer.range_count > 100, "few out-of-range keys");
    expect_register(REG_ERROR_COUNT, observer.range_count, "count before the refused writes");

    // OTHER WRITABLE REGISTERS
    offsets = '{REG_GLOBAL_DEFAULT};
    for (int word = 0; word < 8; word++) offsets.push_back(REG_STAGE0 + 12'(4 * word));
    foreach (offsets[i]) begin
      values[offsets[i]] = $urandom | 32'h0000_0001;
      if (offsets[i] == REG_GLOBAL_DEFAULT) values[offsets[i]] &= 32'h0000_FFFF;
      env.write_register(offsets[i], values[offsets[i]], response);
      require(response == 2'b00, $sformatf("write to 0x%03h refused", offsets[i]));
    end
    offsets.push_back(REG_ERROR_COUNT);
    values[REG_ERROR_COUNT] = observer.range_count;

    // EVERY PARTIAL STROBE WITHOUT TRAFFIC
    // The data is the complement of the register, so that any byte taken would show.
    foreach (offsets[i]) begin
      for (int strobe = 0; strobe < 15; strobe++) begin
        refused_write(offsets[i], ~values[offsets[i]], 4'(strobe));
        expect_register(offsets[i], values[offsets[i]], $sformatf(
                        "0x%03h after a write with strobe %b", offsets[i], 4'(strobe)));
      end
    end

    // A LEGAL COMMAND WORD WITH A PARTIAL STROBE
    // Refused, it runs nothing, so CMD_BUSY stays clear and COMMAND keeps its reset value.
    command.read = 1;
    command.target = TABLE_RESULT;
    command.index = 16'($urandom_range(0, build.rule_ids - 1));
    command.data = '0;
    refused_write(REG_COMMAND, command_word(command), 4'($urandom_range(0, 14)));
    expect_register(REG_STATUS, 0, "STATUS after a refused command write");
    expect_register(REG_COMMAND, 0, "COMMAND after a refused command write");

    // ERROR_COUNT UNDER TRAFFIC
    // The count only grows, so it is checked against the keys at quiescence.
    env.host.random_timing = 1;
    env.start_traffic();
    repeat (40) begin
      refused_write(REG_ERROR_COUNT, $urandom, 4'($urandom_range(0, 14)));
      env.read_register(REG_ERROR_COUNT, data, response);
      env.wait_cycles($urandom_range(0, 20));
    end
    env.stop_traffic();
    expect_register(REG_ERROR_COUNT, observer.range_count, "count after refused writes under traffic");
    foreach (offsets[i])
    if (offsets[i] != REG_ERROR_COUNT)
      expect_register(offsets[i], values[offsets[i]], $sformatf("0x%03h at the end", offsets[i]));

    // A LEGAL CLEAR STILL WORKS
    env.write_register(REG_ERROR_COUNT, 32'hFFFF_FFFF, response);
    require(response == 2'b00, "ERROR_COUNT clear refused");
    expect_register(REG_ERROR_COUNT, 0, "count after a full-strobe clear");
    $display("%s: %0d out-of-range keys counted, %0d registers probed with every partial strobe",
             env.test_name, observer.range_count, offsets.size());
  endtask
endclass

// STATUS IN EVERY CYCLE
// Every table is written and read with STATUS read back to back through the whole flight, idle
// and under traffic, without holds, with a hold at each unheld cycle of the flight in turn,
// with a hold over the pending cycles and with random holds. The host port takes one read in
// three cycles, so each case runs, shifted by a cycle each time, until its runs together have
// sampled every cycle from the one before acceptance to the one after the first clear cycle.
// A read's entry is fetched from READ0 to READ7 right after the first sample that shows it
// done, and a readback word is also polled on its own across the completion edge.
class jt_acl_status_flight;
  tb_command_t command;
  longint handshake = -1;  // cycle whose closing edge took the command write
  longint accept = -1;  // first cycle of its write response
  longint slot = -1;
  longint done = -1;  // cycle whose closing edge completes the command
endclass

class jt_acl_status_every_cycle_test extends jt_acl_limit_base;
  int tables[$];
  int index_of[int];
  bit [ENTRY_BITS-1:0] image[int];  // entry under test of each table, as last written
  bit [ENTRY_BITS-1:0] readback;  // READ0 to READ7 as the last completed read left them

  // CYCLE LOG
  // Hold and key valid of each cycle, recorded at the edge that closes it
  bit held[longint];
  bit idle[longint];

  // HOST READS
  bit poll_on;
  bit poll_running;
  bit [11:0] poll_address;  // REG_STATUS, or a readback word polled in every read
  bit [11:0] fetch_queue[$];
  bit [31:0] status_at[longint];  // STATUS by the cycle it shows
  bit [31:0] word_at[longint];  // polled readback word by the cycle it shows
  longint last_sample;
  bit [11:0] last_address;
  int gap_min;
  int gap_max;
  longint polled;

  // FLIGHTS
  jt_acl_status_flight flights[$];
  bit fetch_done;
  bit [ENTRY_BITS-1:0] fetch_entry;
  int fetch_target;
  int fetches;
  int waits_checked[int];
  int samples_checked;
  int edges_seen;  // samples on a command's last busy or first clear cycle
  int cases;
  int runs;
  int long_offsets[$] = '{1, 2, 5, 9, 17};  // offsets of a five-cycle hold

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // Unheld edges from slot to completion, from the specification's completion table
  function int edges(int target, bit read);
    int levels = build.levels;
    case (target)
      TABLE_ROOT: return read ? 4 : 1;
      TABLE_SPILL: return 5;
      TABLE_BUCKET: return read ? 4 * levels + 8 : 4 * levels + 5;
      TABLE_RESULT: return read ? 4 * levels + 14 : 4 * levels + 11;
      default: return read ? 4 * target + 4 : 4 * target + 1;
    endcase
  endfunction

  function bit [ENTRY_BITS-1:0] random_entry(int target);
    bit [ENTRY_BITS-1:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom;
    return word & jt_acl_table_model::width_mask(target);
  endfunction

  task record_cycles();
    forever begin
      @(posedge env.vif.clk);
      held[longint'(env.vif.cycle)] = env.vif.hold === 1'b1;
      idle[longint'(env.vif.cycle)] = env.vif.hold === 1'b0 && env.vif.up_valid === 1'b0;
    end
  endtask

  // POLLER
  // ARVALID is raised again at the edge that takes each response, which is the edge where
  // ARREADY rises. A read shows the cycle before its response.
  function bit [11:0] next_address();
    if (fetch_queue.size() != 0) return fetch_queue.pop_front();
    return poll_address;
  endfunction

  task poll();
    virtual jt_acl_axi_if axi = env.axi_vif;
    bit [11:0] address;
    bit offered;
    while (env.host.read_busy) @(posedge axi.clk);
    env.host.read_busy = 1;
    poll_running = 1;
    address = next_address();
    axi.arvalid <= 1'b1;
    axi.araddr  <= address;
    axi.arprot  <= 3'($urandom);
    axi.rready  <= 1'b1;
    offered = 1;
    forever begin
      @(posedge axi.clk);
      if (axi.rst_n !== 1'b1) break;
      if (offered && axi.arready === 1'b1) begin
        offered = 0;
        axi.arvalid <= 1'b0;
      end
      if (axi.rvalid === 1'b1) begin
        sampled(address, axi.rdata, longint'(axi.cycle) - 1);
        if (!poll_on) break;
        address = next_address();
        axi.arvalid <= 1'b1;
        axi.araddr  <= address;
        axi.arprot  <= 3'($urandom);
        offered = 1;
      end
    end
    axi.arvalid <= 1'b0;
    axi.rready  <= 1'b0;
    env.host.read_busy = 0;
    poll_running = 0;
  endtask

  function void sampled(bit [11:0] address, logic [31:0] data, longint cycle);
    bit after_status = last_address == REG_STATUS;
    polled++;
    last_address = address;
    if (address == REG_STATUS) begin
      if (last_sample >= 0 && after_status) begin
        int gap = int'(cycle - last_sample);
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
      end
      last_sample = cycle;
      status_at[cycle] = data;
      fetch_when_done(data, cycle);
    end else if (address == poll_address) word_at[cycle] = data;
    else compare_fetch((address - REG_READ0) >> 2, data);
  endfunction

  // A read command shown done has its entry fetched at once.
  function void fetch_when_done(logic [31:0] data, longint cycle);
    jt_acl_status_flight flight = flight_at(cycle);
    int words;
    if (flight == null || !flight.command.read || fetch_done || data[1:0] !== 2'b00) return;
    fetch_done = 1;
    fetch_target = flight.command.target;
    fetch_entry = image[fetch_target];
    words = (jt_acl_table_model::entry_width(fetch_target) + 31) / 32;
    for (int word = 0; word < 8; word++)
      if (word < words || $urandom_range(0, 3) == 0) fetch_queue.push_back(REG_READ0 + 12'(4 * word));
  endfunction

  function void compare_fetch(int word, logic [31:0] data);
    bit [31:0] mask = jt_acl_table_model::width_mask(fetch_target) >> (32 * word);
    bit [31:0] want = fetch_entry[32*word+:32];
    fetches++;
    if (data !== (want & mask))
      env.fail($sformatf("READ%0d right after STATUS showed the read of table %0d done: 0x%08h, expected 0x%08h",
                         word, fetch_target, data, want & mask));
  endfunction

  function jt_acl_status_flight flight_at(longint cycle);
    jt_acl_status_flight found = null;
    foreach (flights[i]) if (flights[i].accept >= 0 && flights[i].accept <= cycle) found = flights[i];
    return found;
  endfunction

  // TIMELINE
  // The slot is the first idle slot from acceptance on; completion is the k-th unheld edge
  // after it.
  function void place(jt_acl_status_flight flight);
    longint cycle = flight.accept;
    int left = edges(flight.command.target, flight.command.read);
    while (!idle.exists(cycle) || !idle[cycle]) begin
      if (!held.exists(cycle)) return;
      cycle++;
    end
    flight.slot = cycle;
    while (left > 0) begin
      cycle++;
      if (!held.exists(cycle)) return;
      if (!held[cycle]) left--;
    end
    flight.done = cycle;
  endfunction

  function bit [1:0] status_want(longint cycle);
    jt_acl_status_flight flight = flight_at(cycle);
    if (flight == null) return 2'b00;
    return {cycle <= flight.slot, cycle <= flight.done};
  endfunction

  // ONE RUN
  // delay shifts the command by a cycle against the reads. pending_hold holds the key path from
  // before the command write to that many cycles after its acceptance. follow sends a read of
  // the same entry while the command is in flight.
  task run_once(int target, bit read, int hold_offset, int hold_length, int pending_hold,
                int random_hold, bit follow, bit [11:0] address, int delay, ref bit seen[int]);
    jt_acl_status_flight first = new();
    jt_acl_status_flight second;
    bit [1:0] response;
    longint response_cycle;
    bit aborted;
    int index = index_of[target];

    // QUIET START
    // Before a readback word is polled, another table is read, so that the word changes.
    if (address != REG_STATUS) begin
      int other = tables[$urandom_range(0, tables.size() - 1)];
      bit [255:0] data;
      bit slverr;
      if (other == target) other = (target == TABLE_RESULT) ? TABLE_ROOT : TABLE_RESULT;
      env.read_entry(other, index_of[other], data, slverr);
      require(!slverr, "read of another table refused");
      readback = image[other];
    end
    while (env.current != null && (env.current.slot < 0 || env.slot_count < env.current.slot + latency + 4))
      @(posedge env.vif.clk);
    flights.delete();
    status_at.delete();
    word_at.delete();
    fetch_queue.delete();
    fetch_done = 0;
    last_sample = -1;
    poll_address = address;
    first.command.read = read;
    first.command.target = target;
    first.command.index = index;
    first.command.data = read ? '0 : random_entry(target);

    env.lock();
    if (!read) begin
      env.stage_entry(target, first.command.data, aborted);
      require(!aborted, "staging write cut");
    end
    poll_on = 1;
    fork
      poll();
    join_none
    env.wait_cycles(3 + delay);

    // COMMAND
    if (pending_hold > 0) env.hold_percent = 100;
    if (hold_offset > 0) begin
      env.flight_hold_offset = hold_offset;
      env.flight_hold_length = hold_length;
    end
    if (random_hold > 0) begin
      env.hold_percent = random_hold;
      env.hold_length_max = 3;
    end
    flights.push_back(first);
    env.host.write(REG_COMMAND, command_word(first.command), 4'hF, response, response_cycle,
                   first.handshake, aborted);
    require(response == 2'b00 && !aborted, $sformatf("command to table %0d refused", target));
    first.accept = response_cycle;
    if (!read) image[target] = first.command.data;
    if (pending_hold > 0) begin
      env.wait_cycles(pending_hold);
      env.hold_percent = 0;
      env.hold_left = 0;
    end

    // FOLLOWING READ
    if (follow) begin
      second = new();
      second.command.read = 1;
      second.command.target = target;
      second.command.index = index;
      second.command.data = '0;
      flights.push_back(second);
      env.host.write(REG_COMMAND, command_word(second.command), 4'hF, response, response_cycle,
                     second.handshake, aborted);
      require(response == 2'b00 && !aborted, "following read refused");
      second.accept = response_cycle;
    end
    env.unlock();

    // END OF THE LAST FLIGHT
    while (env.current.slot < 0 || env.slot_count <= env.current.slot + edges(env.current.command.target, env.current.command.read) + 2)
      @(posedge env.vif.clk);
    env.wait_cycles(4);
    while (fetch_queue.size() != 0) @(posedge env.vif.clk);
    env.hold_percent = 0;
    env.hold_left = 0;
    env.flight_hold_offset = -1;
    poll_on = 0;
    while (poll_running) @(posedge env.vif.clk);

    // CHECKS
    foreach (flights[i]) begin
      place(flights[i]);
      require(flights[i].done >= 0, "flight not placed in the cycle log");
    end
    if (first.slot != env.current.slot_cycle && !follow)
      env.fail($sformatf("slot of cycle %0d by the log, %0d by the environment", first.slot,
                         env.current.slot_cycle));
    if (follow) begin
      // A command write taken before the earlier command completes is accepted at the edge
      // after that completion.
      if (second.handshake <= first.done) begin
        waits_checked[target]++;
        if (second.accept != first.done + 2)
          env.fail($sformatf("read waiting on table %0d: response in cycle %0d, expected %0d (completion at the edge closing cycle %0d)",
                             target, second.accept, first.done + 2, first.done));
      end
    end
    foreach (status_at[cycle]) begin
      bit [1:0] want = status_want(cycle);
      samples_checked++;
      if (status_at[cycle] !== 32'(want))
        env.fail($sformatf("STATUS 0x%08h in cycle %0d, expected %b: table %0d %s, accepted in cycle %0d, slot %0d, completes at the edge closing cycle %0d",
                           status_at[cycle], cycle, want, target, read ? "read" : "write",
                           first.accept, first.slot, first.done));
      if (cycle == first.done || cycle == first.done + 1) edges_seen++;
    end

    // POLLED READBACK WORD
    foreach (word_at[cycle]) begin
      bit [ENTRY_BITS-1:0] entry = (cycle > first.done) ? image[target] : readback;
      int word = (address - REG_READ0) >> 2;
      bit [31:0] want = entry[32*word+:32];
      samples_checked++;
      if (word_at[cycle] !== want)
        env.fail($sformatf("READ%0d 0x%08h in cycle %0d, expected 0x%08h: read of table %0d completes at the edge closing cycle %0d",
                           word, word_at[cycle], cycle, want, target, first.done));
      if (cycle == first.done || cycle == first.done + 1) edges_seen++;
    end
    if (read || follow) readback = image[target];

    // CYCLES SAMPLED
    // Cycles from the slot on are counted by their offset from it, cycles before it by their
    // offset from acceptance, less 1000.
    if (address == REG_STATUS) begin
      foreach (status_at[cycle])
      if (cycle >= first.accept - 1 && cycle <= first.done + 1)
        seen[(cycle >= first.slot) ? int'(cycle - first.slot) : int'(cycle - first.accept) - 1000] = 1;
    end else begin
      foreach (word_at[cycle])
      if (cycle >= first.slot && cycle <= first.done + 1) seen[int'(cycle-first.slot)] = 1;
    end
    runs++;
  endtask

  // Window of a case: every cycle from the one before acceptance to the one after the first
  // clear cycle. Under traffic the slot's distance from acceptance varies, so only the cycles
  // around acceptance are required before it. A polled readback word needs the cycles around
  // completion.
  function bit covered(bit seen[int], bit [11:0] address);
    jt_acl_status_flight first = flights[0];
    longint pending_end = env.traffic_on ? first.accept : first.slot - 1;
    if (address != REG_STATUS)
      return seen.exists(int'(first.done - first.slot)) && seen.exists(int'(first.done - first.slot + 1));
    for (longint cycle = first.accept - 1; cycle <= pending_end; cycle++)
      if (!seen.exists(int'(cycle - first.accept) - 1000)) return 0;
    for (longint cycle = first.slot; cycle <= first.done + 1; cycle++)
      if (!seen.exists(int'(cycle - first.slot))) return 0;
    return 1;
  endfunction

  task run_case(int target, bit read, int hold_offset, int hold_length, int pending_hold,
                int random_hold, bit [11:0] address = REG_STATUS);
    bit seen[int];
    bit follow;
    int attempt = 0;
    cases++;
    do begin
      // A hold placed past completion would land on the following read.
      follow = (hold_offset <= edges(target, read)) &&
          address == REG_STATUS && $urandom_range(0, 1);
      run_once(target, read, hold_offset, hold_length, pending_hold, random_hold, follow, address,
               attempt % 3, seen);
      attempt++;
    end while (random_hold == 0 && !covered(seen, address) && attempt < 24);
    if (random_hold == 0 && !covered(seen, address))
      env.fail($sformatf("table %0d %s, hold at %0d for %0d, pending hold %0d: cycles of the flight never sampled in %0d runs",
                         target, read ? "read" : "write", hold_offset, hold_length, pending_hold,
                         attempt));
  endtask

  task run_table(int target, bit read);
    int k = edges(target, read);
    run_case(target, read, 0, 0, 0, 0);
    for (int offset = 1; offset <= k + 2; offset++) run_case(target, read, offset, 1, 0, 0);
    foreach (long_offsets[i]) if (long_offsets[i] <= k + 1) run_case(target, read, long_offsets[i], 5, 0, 0);
    for (int cycles = 1; cycles <= 3; cycles++) run_case(target, read, 0, 0, cycles, 0);
    repeat (6) run_case(target, read, 0, 0, 0, 30);
    if (read) begin
      int word = $urandom_range(0, (jt_acl_table_model::entry_width(target) - 1) / 32);
      run_case(target, read, 0, 0, 0, 0, REG_READ0 + 12'(4 * word));
      for (int offset = k - 1; offset <= k + 1; offset++)
        if (offset > 0) run_case(target, read, offset, 1, 0, 0, REG_READ0 + 12'(4 * word));
    end
  endtask

  virtual task run();
    bit [73:0] root_node;
    int all_ways = (1 << build.ways) - 1;
    env.wait_released();
    env.host.random_timing = 0;
    fork
      record_cycles();
    join_none
    gap_min = 1 << 30;
    gap_max = 0;
    for (int target = 0; target <= 7; target++)
      if (target == 0 || target > 4 || target <= build.levels) tables.push_back(target);

    // LIST 0
    // Every level passes the walk on to a leaf of row 0, whose catch-all rules meet spill entry 0.
    chain_to(build.levels, root_node);
    write_level(build.levels, path_entry, leaf_word(0, all_ways));
    for (int way = 0; way < build.ways; way++) begin
      write_result(8 + way, 16'($urandom));
      write_rule(TABLE_BUCKET, bucket_index(0, way), catch_all($urandom_range(0, 200), 8 + way));
    end
    write_result(2, 16'($urandom));
    write_rule(TABLE_SPILL, 0, catch_all(100, 2));
    write_root(0, root_node, 16'($urandom), 1);
    source.filler_lists = '{0};

    // ENTRIES UNDER TEST
    // Apart from list 0's, so that their content never reaches a lookup.
    foreach (tables[i]) begin
      int target = tables[i];
      case (target)
        TABLE_ROOT: index_of[target] = build.num_lists - 1;
        TABLE_BUCKET: index_of[target] = bucket_index(build.rows - 1, build.ways - 1);
        TABLE_SPILL: index_of[target] = build.spill_entries - 1;
        TABLE_RESULT: index_of[target] = build.rule_ids - 1;
        default: index_of[target] = 0;
      endcase
      image[target] = random_entry(target);
      env.write_entry(target, index_of[target], image[target]);
    end

    // IDLE, THEN UNDER TRAFFIC
    foreach (tables[i]) begin
      run_table(tables[i], 0);
      run_table(tables[i], 1);
    end
    env.valid_percent = 70;
    env.idle_every = 8;
    env.start_traffic();
    foreach (tables[i]) begin
      run_table(tables[i], 0);
      run_table(tables[i], 1);
    end
    finish();
    foreach (waits_checked[target])
      $display("%s: table %0d, %0d following reads accepted at the edge after completion",
               env.test_name, target, waits_checked[target]);
    $display("%s: %0d cases in %0d runs, %0d STATUS samples checked, %0d on a last busy or first clear cycle, %0d readback words fetched",
             env.test_name, cases, runs, samples_checked, edges_seen, fetches);
    $display("%s: %0d host reads, back-to-back STATUS reads %0d to %0d cycles apart", env.test_name,
             polled, gap_min, gap_max);
    require(samples_checked > 0 && fetches > 0, "nothing sampled");
  endtask
endclass

function automatic jt_acl_test_base jt_acl_probe_test_create(string name, jt_acl_env env);
  case (name)
    "refused_writes": begin
      jt_acl_refused_writes_test test = new(env);
      return test;
    end
    "status_every_cycle": begin
      jt_acl_status_every_cycle_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
