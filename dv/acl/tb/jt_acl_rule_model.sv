import jt_acl_tb_pkg::*;

// RANKED LIST
// One access list as firmware means it: its rules in rank order with their result words.
class jt_acl_rule_list;
  bit enabled;
  bit [15:0] default_result;
  tb_rule_t rules[$];
  bit [15:0] actions[$];

  function jt_acl_rule_list copy();
    jt_acl_rule_list other = new();
    other.enabled = enabled;
    other.default_result = default_result;
    other.rules = rules;
    other.actions = actions;
    return other;
  endfunction

  function int find(bit [12:0] rule_id);
    foreach (rules[i]) if (rules[i].rule_id == rule_id) return i;
    return -1;
  endfunction

  function void insert(tb_rule_t rule, bit [15:0] action);
    int position = rules.size();
    rule.valid = 1;
    foreach (rules[i])
    if (rule_better(rule, rules[i])) begin
      position = i;
      break;
    end
    rules.insert(position, rule);
    actions.insert(position, action);
  endfunction

  function void remove(bit [12:0] rule_id);
    int position = find(rule_id);
    if (position < 0) return;
    rules.delete(position);
    actions.delete(position);
  endfunction

  // Linear search in rank order, so the first match is the best
  function int best(tb_key_t key);
    foreach (rules[i]) if (rule_matches(rules[i], key)) return i;
    return -1;
  endfunction

  function tb_result_t expect_result(tb_key_t key, bit [15:0] global_default);
    tb_result_t result;
    int position;
    result.hit = 0;
    result.rule_id = 0;
    result.result = global_default;
    result.error = 0;
    result.tag = key.tag;
    if (!enabled) return result;
    position = best(key);
    if (position < 0) begin
      result.result = default_result;
      return result;
    end
    result.hit = 1;
    result.rule_id = rules[position].rule_id;
    result.result = actions[position];
    return result;
  endfunction

  function string difference(jt_acl_rule_list other);
    if (enabled != other.enabled)
      return $sformatf("enable %0d against %0d", enabled, other.enabled);
    if (default_result != other.default_result) return "default result";
    if (rules.size() != other.rules.size())
      return $sformatf("%0d rules against %0d", rules.size(), other.rules.size());
    foreach (rules[i]) begin
      if (pack_rule(rules[i]) != pack_rule(other.rules[i]))
        return $sformatf("rule %0d is ID %0d against ID %0d", i, rules[i].rule_id,
                         other.rules[i].rule_id);
      if (actions[i] != other.actions[i])
        return $sformatf("rule ID %0d action 0x%04h against 0x%04h", rules[i].rule_id, actions[i],
                         other.actions[i]);
    end
    return "none";
  endfunction

  function bit same(jt_acl_rule_list other);
    if (enabled != other.enabled || default_result != other.default_result) return 0;
    if (rules.size() != other.rules.size()) return 0;
    foreach (rules[i])
    if (pack_rule(rules[i]) != pack_rule(other.rules[i]) || actions[i] != other.actions[i])
      return 0;
    return 1;
  endfunction
endclass

// EDIT
// The commands of one edit of one list, with the list before and after it. cut names the one
// write that switches every key from the old list to the new one, where the edit has one.
class jt_acl_edit;
  string kind;
  int list;
  jt_acl_rule_list old_list;
  jt_acl_rule_list new_list;
  tb_command_t commands[$];
  int cut = -1;
  tb_rule_t focus[$];  // rules added, removed or changed
endclass

class jt_acl_edit_window;
  jt_acl_edit edit;
  int slotted;
  longint first_slot = -1;
  longint cut_slot = -1;
  longint last_slot = -1;
  bit switched[bit [KEY_BITS+7:0]];  // key values already answered by the new list

  function new(jt_acl_edit edit);
    this.edit = edit;
  endfunction
endclass

// RULE MODEL
// Checks every result against the lists by linear search. Keys that enter while an edit's
// commands are going in may get the old or the new best, and each key value may change from
// old to new once. Keys after the edit's last command, or after its cut, get the new best.
class jt_acl_rule_model extends jt_acl_observer;
  tb_build_t build;
  string name = "rule model";
  bit [15:0] global_default;
  jt_acl_rule_list settled[];  // per list, as of the slots before every open window
  jt_acl_rule_list latest[];  // per list, after every registered edit
  jt_acl_edit_window windows[$];
  longint newest_slot = -1;

  longint checked;
  longint checked_in_window;
  longint new_in_window;
  longint switches;
  longint edits_closed;
  int errors;

  function new(tb_build_t build);
    this.build = build;
    settled = new[build.num_lists];
    latest = new[build.num_lists];
    foreach (settled[list]) begin
      settled[list] = new();
      latest[list] = settled[list];
    end
  endfunction

  function void error(string message);
    errors++;
    if (errors <= 20) $error("%s: %s", name, message);
  endfunction

  function void register(jt_acl_edit edit);
    jt_acl_edit_window window;
    if (!edit.old_list.same(latest[edit.list]))
      error($sformatf("%s edit of list %0d starts from a list the model does not hold: %s",
                      edit.kind, edit.list, edit.old_list.difference(latest[edit.list])));

    // An edit with no write changes a rule no key could see, so the old and new lists give
    // every key the same answer and the new one stands from here on.
    if (edit.commands.size() == 0) begin
      latest[edit.list] = edit.new_list.copy();
      return;
    end
    window = new(edit);
    windows.push_back(window);
    latest[edit.list] = edit.new_list.copy();
  endfunction

  // Every registered command has gone in
  function bit quiet();
    return windows.size() == 0 || windows[$].last_slot >= 0;
  endfunction

  static function bit [ENTRY_BITS-1:0] width_mask(int unsigned target);
    int width = target == TABLE_ROOT ? 123 : target < TABLE_BUCKET ? 74 :
        target == TABLE_RESULT ? 16 : 238;
    return (ENTRY_BITS'(1) << width) - 1;
  endfunction

  virtual function void command_slotted(tb_command_t command, longint slot);
    jt_acl_edit_window window;
    tb_command_t wanted;
    bit [ENTRY_BITS-1:0] mask = width_mask(command.target);
    if (command.read) return;
    if (slot <= newest_slot)
      error($sformatf("command slotted at %0d, behind a result already checked at %0d", slot,
                      newest_slot));
    foreach (windows[i])
    if (windows[i].slotted < windows[i].edit.commands.size()) begin
      window = windows[i];
      break;
    end
    if (window == null) begin
      error($sformatf("write to table %0d index %0d at slot %0d belongs to no edit",
                      command.target, command.index, slot));
      return;
    end
    wanted = window.edit.commands[window.slotted];
    if (command.target != wanted.target || command.index != wanted.index ||
        (command.data & mask) != (wanted.data & mask))
      error($sformatf("%s edit of list %0d: write %0d went in as table %0d index %0d, expected table %0d index %0d",
                      window.edit.kind, window.edit.list, window.slotted, command.target,
                      command.index, wanted.target, wanted.index));
    if (window.slotted == 0) window.first_slot = slot;
    if (window.slotted == window.edit.cut) window.cut_slot = slot;
    window.slotted++;
    if (window.slotted == window.edit.commands.size()) window.last_slot = slot;
  endfunction

  static function bit same_result(tb_result_t a, tb_result_t b);
    return a.hit == b.hit && a.rule_id == b.rule_id && a.result == b.result &&
        a.error == b.error && a.tag == b.tag;
  endfunction

  static function string show(tb_result_t result);
    return $sformatf("hit %0d id %0d result 0x%04h error %0d tag 0x%04h", result.hit,
                     result.rule_id, result.result, result.error, result.tag);
  endfunction

  static function string show_key(tb_key_t key);
    return $sformatf("list %0d %0d.%0d.%0d.%0d:%0d > %0d.%0d.%0d.%0d:%0d proto %0d", key.list,
                     key.src_addr[31:24], key.src_addr[23:16], key.src_addr[15:8],
                     key.src_addr[7:0], key.src_port, key.dst_addr[31:24], key.dst_addr[23:16],
                     key.dst_addr[15:8], key.dst_addr[7:0], key.dst_port, key.protocol);
  endfunction

  virtual function void result_seen(tb_key_t key, longint slot, tb_result_t result);
    jt_acl_edit_window window;
    tb_result_t old_result;
    tb_result_t new_result;
    bit [KEY_BITS+7:0] value = {key.list, key_vector(key)};

    if (slot <= newest_slot)
      error($sformatf("result of slot %0d seen after that of slot %0d", slot, newest_slot));
    newest_slot = slot;
    while (windows.size() > 0 && windows[0].last_slot >= 0 && windows[0].last_slot < slot) begin
      settled[windows[0].edit.list] = windows[0].edit.new_list;
      windows.pop_front();
      edits_closed++;
    end
    checked++;

    // OUT OF RANGE
    if (key.list >= build.num_lists) begin
      new_result = '{hit: 0, rule_id: 0, result: global_default, error: 1, tag: key.tag};
      if (!same_result(result, new_result))
        error($sformatf("slot %0d %s: %s, expected %s", slot, show_key(key), show(result),
                        show(new_result)));
      return;
    end

    // NEWEST EDIT OF THE LIST BEGUN BEFORE THE KEY
    for (int i = windows.size() - 1; i >= 0; i--)
    if (windows[i].edit.list == key.list && windows[i].first_slot >= 0 &&
        windows[i].first_slot < slot) begin
      window = windows[i];
      break;
    end
    if (window == null) begin
      new_result = settled[key.list].expect_result(key, global_default);
      if (!same_result(result, new_result))
        error($sformatf("slot %0d %s: %s, expected %s", slot, show_key(key), show(result),
                        show(new_result)));
      return;
    end

    old_result = window.edit.old_list.expect_result(key, global_default);
    new_result = window.edit.new_list.expect_result(key, global_default);
    if (window.edit.cut >= 0 || (window.last_slot >= 0 && slot > window.last_slot)) begin
      bit later = window.edit.cut >= 0 ? (window.cut_slot >= 0 && slot > window.cut_slot) : 1;
      tb_result_t wanted = later ? new_result : old_result;
      if (window.last_slot < 0 || slot < window.last_slot) begin
        checked_in_window++;
        if (later) new_in_window++;
      end
      if (!same_result(result, wanted))
        error($sformatf("slot %0d %s, %s of list %0d, %s the cut: %s, expected %s", slot,
                        show_key(key), window.edit.kind, window.edit.list,
                        later ? "after" : "before", show(result), show(wanted)));
      return;
    end

    // IN THE WINDOW
    checked_in_window++;
    if (same_result(result, new_result)) begin
      new_in_window++;
      if (!same_result(result, old_result) && !window.switched.exists(value)) begin
        window.switched[value] = 1;
        switches++;
      end
    end else if (same_result(result, old_result)) begin
      if (window.switched.exists(value))
        error($sformatf("slot %0d %s, %s of list %0d: old answer %s after the new one %s", slot,
                        show_key(key), window.edit.kind, window.edit.list, show(result),
                        show(new_result)));
    end else
      error($sformatf("slot %0d %s, %s of list %0d: %s is neither the old %s nor the new %s",
                      slot, show_key(key), window.edit.kind, window.edit.list, show(result),
                      show(old_result), show(new_result)));
  endfunction

  function void report(string test_name);
    $display("%s: rule model checked %0d results, %0d of them during an edit (%0d already new), %0d key changes, %0d edits closed, %0d errors",
             test_name, checked, checked_in_window, new_in_window, switches, edits_closed, errors);
  endfunction
endclass
