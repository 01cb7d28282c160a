// RESET IN A WRITE CYCLE
// A table's write cycle is the one its completion edge closes, k unheld cycles after the slot, so
// a reset in that cycle falls while the memory's write is driven.
class jt_acl_reset_write_test extends jt_acl_reset_base;
  int targets[$];
  int target_index[8];
  int check_set[8][$];  // entries read back after each reset in the table's writes
  int sweep_set[8][$];  // entries read back at the end
  int ones;  // one bits of a target index in a table read in part
  int whole_limit;  // tables of at most this many entries are read whole

  // MEASURES
  int cuts[8][64];  // by unheld offset of the reset from the slot
  int held_cuts[8][4];  // by hold variant
  int write_cycle_cuts[8];
  int old_seen[8];
  int new_seen[8];
  string sides[8];
  string held_sides[8];
  longint table_reads[8];
  longint entries_read;
  int planned;
  int fired;
  int case_number;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // TABLE GEOMETRY
  function int index_bits(int target);
    case (target)
      TABLE_ROOT: return jt_acl_table_model::log2(build.num_lists);
      TABLE_BUCKET: return 3 + jt_acl_table_model::log2(build.rows);
      TABLE_SPILL: return jt_acl_table_model::log2(build.spill_entries);
      TABLE_RESULT: return jt_acl_table_model::log2(build.rule_ids);
      default: return jt_acl_table_model::log2(build.level_size);
    endcase
  endfunction

  function bit legal(int target, int index);
    return index >= 0 && index < (1 << index_bits(target)) &&
        env.model.command_legal(target, index);
  endfunction

  function int write_edges(int target);
    tb_command_t command;
    command.read = 0;
    command.target = target;
    command.index = 0;
    command.data = '0;
    return env.completion_edges(command);
  endfunction

  // Entries that the lists of the reset tests use.
  function bit reserved(int target, int index);
    case (target)
      TABLE_ROOT: return index < 2;
      TABLE_BUCKET: return (index >> 3) == rows[0] || (index >> 3) == rows[1];
      TABLE_SPILL: return index == spill_of[0] || index == spill_of[1];
      TABLE_RESULT: begin
        int ids[$] = '{1, id_tcp[0], id_tcp[1], id_udp[0], id_udp[1], id_any[0], id_any[1],
                       id_spill[0], id_spill[1]};
        foreach (ids[i]) if (index == ids[i] % build.rule_ids) return 1;
        return 0;
      end
      default: return index == path_entry || index == path_entry + 1;
    endcase
  endfunction

  // TARGETS
  // A table read whole takes its highest legal index. Otherwise the index has ones one bits at
  // random positions among those a legal index may use.
  function int pick_index(int target);
    int positions[$];
    int index;
    if (env.model.table_size(target) <= whole_limit) begin
      for (index = (1 << index_bits(target)) - 1; index > 0; index--)
      if (legal(target, index) && !reserved(target, index)) return index;
      return -1;
    end
    for (int position = 0; position < index_bits(target); position++)
    if (legal(target, 1 << position)) positions.push_back(position);
    repeat (1000) begin
      int chosen[$] = positions;
      chosen.shuffle();
      index = 0;
      for (int i = 0; i < ones && i < chosen.size(); i++) index |= 1 << chosen[i];
      if (legal(target, index) && !reserved(target, index)) return index;
    end
    return -1;
  endfunction

  function void add_check(int target, int index);
    for (int i = 0; i < check_set[target].size(); i++) if (check_set[target][i] == index) return;
    check_set[target].push_back(index);
  endfunction

  function void add_sweep(int target, int index);
    for (int i = 0; i < sweep_set[target].size(); i++) if (sweep_set[target][i] == index) return;
    sweep_set[target].push_back(index);
  endfunction

  // The subsets of the target's one bits, its neighbours above and below, and the indexes one
  // zero bit above it, or the whole table.
  function void collect(int target);
    int index = target_index[target];
    int one_bits[$];
    if (env.model.table_size(target) <= whole_limit) begin
      for (int entry = 0; entry < env.model.table_size(target); entry++)
      if (legal(target, entry)) check_set[target].push_back(entry);
      return;
    end
    for (int position = 0; position < index_bits(target); position++)
    if (index[position]) one_bits.push_back(position);
    for (int subset = 0; subset < (1 << one_bits.size()); subset++) begin
      int entry = 0;
      foreach (one_bits[i]) if (subset[i]) entry |= 1 << one_bits[i];
      add_check(target, entry);
    end
    if (legal(target, index - 1)) add_check(target, index - 1);
    if (legal(target, index + 1)) add_check(target, index + 1);
    for (int position = 0; position < index_bits(target); position++)
    if (!index[position] && legal(target, index | (1 << position)))
      add_check(target, index | (1 << position));
  endfunction

  // PROGRAMMING
  function bit [ENTRY_BITS-1:0] random_entry(int target);
    bit [ENTRY_BITS-1:0] value;
    for (int word = 0; word < 8; word++) value[32*word+:32] = $urandom;
    value &= jt_acl_table_model::width_mask(target);
    if (target == TABLE_ROOT) value[122] = 0;
    return value;
  endfunction

  task program_tables();
    foreach (targets[t]) begin
      int target = targets[t];
      for (int position = 0; position < check_set[target].size(); position++)
      env.write_entry(target, check_set[target][position], random_entry(target));
    end
  endtask

  // Every entry the test wrote: the check sets and the entries of the two lists.
  function void collect_sweep();
    foreach (targets[t]) sweep_set[targets[t]] = check_set[targets[t]];
    for (int list = 0; list < 2; list++) begin
      add_sweep(TABLE_ROOT, list);
      for (int level = 1; level <= build.levels; level++)
      add_sweep(level, path_entry + list);
      for (int way = 0; way < 4; way++)
      add_sweep(TABLE_BUCKET, bucket_index(rows[list], way));
      add_sweep(TABLE_SPILL, spill_of[list]);
      add_sweep(TABLE_RESULT, id_tcp[list]);
      add_sweep(TABLE_RESULT, id_udp[list]);
      add_sweep(TABLE_RESULT, id_any[list]);
      add_sweep(TABLE_RESULT, id_spill[list]);
    end
  endfunction

  // READBACK
  // Only the words of the entry's width are read.
  task read_table(int target, int index, output bit [255:0] data, output bit ok);
    tb_command_t command;
    bit slverr;
    bit done;
    bit [1:0] response;
    int words = (jt_acl_table_model::entry_width(target) + 31) / 32;
    data = '0;
    ok = 0;
    command.read = 1;
    command.target = target;
    command.index = index;
    command.data = '0;
    env.lock();
    env.command_unlocked(command, slverr);
    if (!slverr) begin
      env.wait_command_done(done);
      if (done) begin
        ok = 1;
        for (int word = 0; word < words; word++) begin
          bit [31:0] value;
          env.read_register(REG_READ0 + 12'(4 * word), value, response);
          if (response != 2'b00) ok = 0;
          data[32*word+:32] = value;
        end
      end
    end
    env.unlock();
    entries_read++;
    table_reads[target]++;
  endtask

  // The entry must be fully known to the model and read back exactly.
  task check_entry(int target, int index, string what);
    tb_entry_t want = env.model.get(target, index);
    bit [ENTRY_BITS-1:0] mask = jt_acl_table_model::width_mask(target);
    bit [255:0] data;
    bit ok;
    if ((want.known & mask) != mask) begin
      env.fail($sformatf("%s: table %0d index %0d was never written, so it checks nothing", what,
                         target, index));
      return;
    end
    read_table(target, index, data, ok);
    if (!ok) env.fail($sformatf("%s: read of table %0d index %0d failed", what, target, index));
    else if (((data ^ want.value) & mask) != 0)
      env.fail($sformatf("%s: table %0d index %0d read 0x%064h, expected 0x%064h", what, target,
                         index, data & mask, want.value & mask));
  endtask

  // ONE CUT WRITE
  // Variant 0 places the reset offset unheld cycles after the slot. Variants 1 to 3 hold the
  // write cycle and place the reset in the hold, in the write cycle after it, and one later.
  task cut_write(int target, int offset, int variant);
    int index = target_index[target];
    int k = write_edges(target);
    bit held = variant == 1;
    bit [ENTRY_BITS-1:0] mask = jt_acl_table_model::width_mask(target);
    bit [ENTRY_BITS-1:0] compare = mask;
    tb_entry_t prior = env.model.get(target, index);
    bit [ENTRY_BITS-1:0] old_value = prior.value & mask;
    bit [ENTRY_BITS-1:0] new_value = ~prior.value & mask;
    tb_entry_t spill_before[$];
    tb_entry_t seen;
    jt_acl_command_record record;
    longint resets_before = env.flight_resets;
    longint start;
    bit [255:0] data;
    bit ok;
    bit is_old;
    bit is_new;
    string label;

    if (variant != 0) offset = (variant == 3) ? k + 1 : k;
    label = $sformatf("table %0d index %0d, reset %0d unheld cycles after the slot%s", target,
                      index, offset, variant == 1 ? " in a hold" : variant > 1 ? " after a hold" : "");
    if ((prior.known & mask) != mask) begin
      env.fail({label, ": the entry was never written"});
      return;
    end
    for (int entry = 0; entry < build.spill_entries; entry++)
      spill_before.push_back(env.model.get(TABLE_SPILL, entry));

    // Random holds and host timing in every other case
    case_number++;
    env.hold_percent = (case_number % 2) ? 8 : 0;
    env.host.random_timing = case_number % 4 == 3;
    env.flight_hold_offset = (variant != 0) ? k : -1;
    env.flight_hold_length = $urandom_range(1, 3);
    env.arm_flight_reset(offset, held, $urandom_range(1, 3));
    planned++;
    env.write_entry(target, index, new_value);
    start = env.cycle;
    while ((env.flight_resets == resets_before || env.in_reset) && env.cycle - start < 4000)
      @(posedge env.vif.clk);
    env.disarm_flight_reset();
    env.flight_hold_offset = -1;
    env.hold_percent = 0;
    env.host.random_timing = 0;
    if (env.flight_resets == resets_before) begin
      env.fail({label, ": the reset was never placed"});
      env.write_entry(target, index, old_value);
      return;
    end
    record = env.flight_reset_cut;
    fired++;
    if (record.command.read || record.command.target != target || record.command.index != index ||
        record.slot < 0)
      env.fail({label, ": the reset was placed against another command"});
    if (env.flight_reset_cycle - record.slot_cycle < offset)
      env.fail($sformatf("%s: reset in cycle %0d, slot in cycle %0d", label,
                         env.flight_reset_cycle, record.slot_cycle));
    if (variant == 0 && offset == k) write_cycle_cuts[target]++;

    // Spill entries keep every field but the valid bit.
    foreach (spill_before[entry])
    if (!(target == TABLE_SPILL && entry == index)) begin
      tb_entry_t kept = spill_before[entry];
      kept.value[0] = 1'b0;
      kept.known[0] = 1'b1;
      env.model.put(TABLE_SPILL, entry, kept);
    end
    expect_register(REG_STATUS, 0, {label, ", STATUS"});

    // TARGET ENTRY
    read_table(target, index, data, ok);
    if (target == TABLE_ROOT) begin
      compare[122] = 1'b0;
      if (data[122]) env.fail({label, ": list enable set after reset"});
    end
    if (target == TABLE_SPILL) begin
      compare[0] = 1'b0;
      if (data[0]) env.fail({label, ": spill valid bit set after reset"});
    end
    is_old = ((data ^ old_value) & compare) == 0;
    is_new = ((data ^ new_value) & compare) == 0;
    if (!ok) env.fail({label, ": readback failed"});
    else if (!is_old && !is_new)
      env.fail($sformatf("%s: read 0x%064h, neither the old 0x%064h nor the new 0x%064h", label,
                         data & compare, old_value & compare, new_value & compare));
    else if (offset > k && !is_new)
      env.fail($sformatf("%s: the write completes %0d unheld edges after its slot, but the old entry is left",
                         label, k));
    seen.value = is_new ? new_value : old_value;
    seen.known = '1;
    if (target == TABLE_ROOT) seen.value[122] = 1'b0;
    if (target == TABLE_SPILL) seen.value[0] = 1'b0;
    env.model.put(target, index, seen);
    if (is_new) new_seen[target]++;
    else old_seen[target]++;
    if (variant == 0) begin
      cuts[target][offset]++;
      sides[target] = {sides[target], is_new ? "n" : "o"};
    end else begin
      held_cuts[target][variant]++;
      held_sides[target] = {held_sides[target], is_new ? "n" : "o"};
    end

    // NEIGHBOURS AND SUBSETS
    for (int position = 0; position < check_set[target].size(); position++)
    if (check_set[target][position] != index) check_entry(target, check_set[target][position], label);

    // LISTS AGAIN
    env.write_entry(target, index, old_value);
    write_spill();
    enable_lists();
    settle();
    probe_lists(10, 1, {label, ", lists enabled again"});
    wait_sent();
    env.wait_cycles(latency + 2);
  endtask

  virtual task run();
    ones = plusarg("ONES", 9);
    whole_limit = plusarg("WHOLE_LIMIT", 64);
    env.wait_released();
    env.host.random_timing = 0;
    env.valid_percent = 90;
    env.idle_every = 8;
    source.filler_lists = '{0, 1, build.num_lists};
    env.start_traffic();

    // TARGETS AND CONTENTS
    targets.push_back(TABLE_ROOT);
    for (int level = 1; level <= build.levels; level++) targets.push_back(level);
    targets.push_back(TABLE_SPILL);
    targets.push_back(TABLE_BUCKET);
    targets.push_back(TABLE_RESULT);
    foreach (targets[t]) begin
      target_index[targets[t]] = pick_index(targets[t]);
      if (target_index[targets[t]] < 0) begin
        env.fail($sformatf("no target index in table %0d", targets[t]));
        return;
      end
      collect(targets[t]);
      $display("%s: table %0d target index 0x%0h, %0d entries read back after each reset",
               env.test_name, targets[t], target_index[targets[t]], check_set[targets[t]].size());
    end
    program_tables();
    program_lists();
    collect_sweep();
    write_global(16'($urandom_range(1, 65535)));
    settle();
    probe_lists(30, 1, "programmed");
    wait_sent();

    // CUT WRITES
    foreach (targets[t]) begin
      int k = write_edges(targets[t]);
      for (int offset = 0; offset <= k + 1; offset++) cut_write(targets[t], offset, 0);
      for (int variant = 1; variant <= 3; variant++) cut_write(targets[t], 0, variant);
    end

    // EVERY ENTRY WRITTEN
    foreach (targets[t]) begin
      int target = targets[t];
      for (int position = 0; position < sweep_set[target].size(); position++)
      check_entry(target, sweep_set[target][position], "last sweep");
    end
    finish();

    // SUMMARY
    foreach (targets[t]) begin
      int target = targets[t];
      int k = write_edges(target);
      string counts = "";
      for (int offset = 0; offset <= k + 1; offset++)
      counts = {counts, $sformatf(" %0d", cuts[target][offset])};
      $display("%s: table %0d, write cycle %0d: resets by offset 0 to %0d:%s, sides %s, in and after a hold %s (o old, n new), %0d entries read",
               env.test_name, target, k, k + 1, counts, sides[target], held_sides[target],
               table_reads[target]);
      require(write_cycle_cuts[target] > 0, $sformatf(
              "table %0d had no reset in its write cycle with the slot seen", target));
      for (int variant = 1; variant <= 3; variant++)
      require(held_cuts[target][variant] > 0, $sformatf(
              "table %0d had no reset of hold variant %0d", target, variant));
      require(old_seen[target] > 0 && new_seen[target] > 0, $sformatf(
              "table %0d: every cut write read back on one side", target));
    end
    $display("%s: %0d resets placed in write flights of %0d planned, %0d entries read back",
             env.test_name, fired, planned, entries_read);
    require(fired == planned && planned > 0, "a planned reset was not placed");
  endtask
endclass

function automatic jt_acl_test_base jt_acl_reset_test_create(string name, jt_acl_env env);
  case (name)
    "reset_write": begin
      jt_acl_reset_write_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
