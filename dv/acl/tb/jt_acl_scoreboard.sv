// Expected results of the ACL lookup, checked slot by slot, and the traffic hooks of the env.

// TRAFFIC HOOKS
class jt_acl_key_source;
  tb_build_t build;
  int unsigned range_percent = 0;  // keys of lists at or above the build's count

  function new(tb_build_t build);
    this.build = build;
  endfunction

  virtual function tb_key_t next_key();
    tb_key_t key;
    key.list = 8'($urandom_range(0, build.num_lists - 1));
    if (build.num_lists < 256 && $urandom_range(0, 99) < range_percent)
      key.list = 8'($urandom_range(build.num_lists, 255));
    key.src_addr = $urandom;
    key.dst_addr = $urandom;
    key.src_port = 16'($urandom);
    key.dst_port = 16'($urandom);
    key.protocol = 8'($urandom);
    key.tag = 16'($urandom);
    return key;
  endfunction
endclass

class jt_acl_observer;
  virtual function void key_slotted(tb_key_t key, longint slot);
  endfunction
  virtual function void command_slotted(tb_command_t command, longint slot);
  endfunction
  virtual function void result_seen(tb_key_t key, longint slot, tb_result_t result);
  endfunction
endclass

// RESULT PORT SAMPLE
typedef struct packed {
  logic        valid;
  logic        hit;
  logic [12:0] rule_id;
  logic [15:0] result;
  logic        error;
  logic [15:0] tag;
} tb_port_t;

class jt_acl_pending;
  tb_key_t key;
  longint slot;
  longint cycle;
  tb_expected_t expected;
endclass

class jt_acl_scoreboard;
  string name = "scoreboard";
  tb_build_t build;
  int latency;
  jt_acl_table_model model;
  jt_acl_coverage coverage;
  int unsigned errors;
  int unsigned error_limit = 20;

  jt_acl_pending pending[$];

  // RECENT SLOTS
  localparam int RECENT = 9;
  typedef struct {
    longint slot;
    int target;
    int index;
  } recent_command_t;
  recent_command_t recent_commands[$];
  jt_acl_pending recent_lookups[$];

  // STATISTICS
  longint unsigned keys;
  longint unsigned results;
  longint unsigned unknown_results;
  longint unsigned range_keys;
  longint unsigned command_slots;
  longint unsigned dropped_by_reset;
  longint unsigned hits;
  longint unsigned on_time;  // results valid in exactly their slot

  function new(tb_build_t build, jt_acl_table_model model, jt_acl_coverage coverage);
    this.build = build;
    this.latency = latency_of(build);
    this.model = model;
    this.coverage = coverage;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= error_limit) $error("%s: %s", name, message);
    if (errors == error_limit) $display("%s: further errors are counted only", name);
  endfunction

  // SLOTS
  function jt_acl_pending key_slotted(tb_key_t key, longint slot);
    jt_acl_pending entry = new();
    entry.key = key;
    entry.slot = slot;
    entry.expected = model.lookup(key);
    keys++;
    if (entry.expected.result.error) range_keys++;
    coverage.sample_lookup(entry.expected);
    foreach (recent_commands[position]) begin
      recent_command_t command = recent_commands[position];
      if (slot - command.slot - 1 < RECENT && touches(entry.expected, command.target, command.index))
        coverage.sample_meeting(1, int'(slot - command.slot - 1), command.target);
    end
    pending.push_back(entry);
    recent_lookups.push_back(entry);
    while (recent_lookups.size() > RECENT) void'(recent_lookups.pop_front());
    return entry;
  endfunction

  // Applies the command to the model; a read returns the entry it reads.
  function tb_entry_t command_slotted(tb_command_t command, longint slot);
    tb_entry_t entry = '{value: '0, known: '1};
    command_slots++;
    coverage.sample_command(command.read, command.target);
    foreach (recent_lookups[position]) begin
      jt_acl_pending lookup = recent_lookups[position];
      if (slot - lookup.slot - 1 < RECENT && touches(lookup.expected, command.target, command.index))
        coverage.sample_meeting(0, int'(slot - lookup.slot - 1), command.target);
    end
    recent_commands.push_back('{slot: slot, target: command.target, index: command.index});
    while (recent_commands.size() > RECENT) void'(recent_commands.pop_front());
    if (command.read) entry = model.read(command.target, command.index);
    else model.write(command.target, command.index, command.data);
    return entry;
  endfunction

  static function bit touches(tb_expected_t expected, int target, int index);
    foreach (expected.touched_tables[position])
    if (expected.touched_tables[position] == target && expected.touched_indexes[position] == index)
      return 1;
    return 0;
  endfunction

  // RESULT PORT
  // Checks the ports in unheld cycle number slot and returns the pending lookup they deliver,
  // or null. global_default is the register's value in the unheld cycle before.
  function jt_acl_pending check_unheld(longint slot, tb_port_t port, bit [15:0] global_default);
    jt_acl_pending entry;
    while (pending.size() != 0 && pending[0].slot + latency < slot) begin
      entry = pending.pop_front();
      error($sformatf("no result in slot %0d for the key of slot %0d (tag 0x%04h)",
                      entry.slot + latency, entry.slot, entry.key.tag));
    end
    if (pending.size() == 0 || pending[0].slot + latency != slot) begin
      if (port.valid !== 1'b0) error($sformatf("result valid %b in slot %0d with none due", port.valid, slot));
      return null;
    end
    entry = pending.pop_front();
    results++;
    if (port.valid !== 1'b1) begin
      error($sformatf("slot %0d: no result for the key of slot %0d (tag 0x%04h, list %0d)", slot,
                      entry.slot, entry.key.tag, entry.key.list));
      return entry;
    end
    on_time++;
    compare(entry, port, global_default);
    return entry;
  endfunction

  function void compare(jt_acl_pending entry, tb_port_t port, bit [15:0] global_default);
    tb_expected_t expected = entry.expected;
    tb_result_t want = expected.result;
    bit bad = 0;
    if (expected.uses_global) want.result = global_default;
    if (port.tag !== want.tag || port.error !== want.error) bad = 1;
    if (expected.decision_known && (port.hit !== want.hit || port.rule_id !== want.rule_id))
      bad = 1;
    if (expected.word_known && port.result !== want.result) bad = 1;
    if (!expected.decision_known || !expected.word_known) unknown_results++;
    if (expected.decision_known && want.hit) hits++;
    if (bad)
      error($sformatf(
            "slot %0d: list %0d tag 0x%04h gave hit %b id %0d result 0x%04h error %b tag 0x%04h, expected hit %b id %0d result 0x%04h error %b%s; %s",
            entry.slot + latency, entry.key.list, entry.key.tag, port.hit, port.rule_id,
            port.result, port.error, port.tag, want.hit, want.rule_id, want.result, want.error,
            expected.decision_known && expected.word_known ? "" : " (partly unknown)",
            walk_text(expected)));
  endfunction

  static function string walk_text(tb_expected_t expected);
    string text = "walk";
    string names[4] = '{"empty", "node", "leaf", "kind 3"};
    foreach (expected.kinds[depth])
    if (expected.kinds[depth] >= 0) text = {text, $sformatf(" %0d:%s", depth, names[expected.kinds[depth]])};
    text = {text, $sformatf(", %0d matches in the row, winner %s", expected.row_matches,
                            expected.winner.name())};
    return text;
  endfunction

  // RESET
  function void on_reset();
    dropped_by_reset += pending.size();
    pending.delete();
    recent_commands.delete();
    recent_lookups.delete();
    model.reset();
  endfunction

  function void report();
    $display("%s: %0d keys, %0d results, %0d hits, %0d out-of-range keys, %0d command slots",
             name, keys, results, hits, range_keys, command_slots);
    $display("%s: %0d results partly unknown (walk met an unwritten entry), %0d dropped by reset",
             name, unknown_results, dropped_by_reset);
    $display("%s: %0d of %0d keys got their result at exactly %0d unheld cycles", name, on_time,
             keys - pending.size() - dropped_by_reset, latency);
  endfunction
endclass
