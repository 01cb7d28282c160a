import jt_acl_tb_pkg::*;

// KEYS UNDER EDIT
// Keys of the rules an edit touches, at the edges of their fields and across the tree's cut
// bits, with a pool of hot key values that come back so that a key's change is seen.
class jt_acl_edit_key_source extends jt_acl_key_source;
  jt_acl_firmware firmware;
  jt_acl_rule_gen gen;
  int lists[$];
  int focus_list = -1;
  tb_rule_t focus[$];
  int focus_positions[$];
  tb_key_t hot[$];
  int focus_percent = 70;
  int hot_percent = 45;
  int disabled_lists[$];  // lists never loaded, so disabled from reset on
  int disabled_percent;
  longint stale_keys;  // keys whose row holds a matching valid way outside the leaf's mask

  function new(tb_build_t build, jt_acl_firmware firmware, jt_acl_rule_gen gen);
    super.new(build);
    this.firmware = firmware;
    this.gen = gen;
  endfunction

  // A key of one rule, inside it or just past it, sometimes moved across a cut bit
  function tb_key_t rule_key(tb_rule_t rule, int list, bit across);
    tb_key_t key = $urandom_range(0, 3) ? jt_acl_rule_gen::key_in_rule(rule, 8'(list),
                                                                        $urandom_range(0, 1)) :
        jt_acl_rule_gen::key_past_rule(rule, 8'(list));
    if (across && focus_positions.size() > 0) begin
      bit [KEY_BITS-1:0] vector = key_vector(key);
      vector[focus_positions[$urandom_range(0, focus_positions.size()-1)]] ^= 1'b1;
      key.src_addr = vector[31:0];
      key.dst_addr = vector[63:32];
      key.src_port = vector[79:64];
      key.dst_port = vector[95:80];
      key.protocol = vector[103:96];
    end
    return key;
  endfunction

  function tb_key_t list_key(int list);
    jt_acl_rule_list rules = firmware.lists[list];
    if (rules.rules.size() == 0 || $urandom_range(0, 9) == 0) return gen.random_key(8'(list));
    return rule_key(rules.rules[$urandom_range(0, rules.rules.size() - 1)], list,
                    list == focus_list && $urandom_range(0, 2) == 0);
  endfunction

  function void set_focus(jt_acl_edit edit);
    focus_list = edit.list;
    focus = edit.focus;
    firmware.tree_positions(edit.list, focus_positions);
    hot.delete();
    foreach (focus[i]) begin
      if (i >= 8) break;
      repeat (3) hot.push_back(rule_key(focus[i], edit.list, 0));
      hot.push_back(rule_key(focus[i], edit.list, 1));
    end
    while (hot.size() < 24) hot.push_back(list_key(edit.list));
  endfunction

  virtual function tb_key_t next_key();
    tb_key_t key;
    int list;
    if (build.num_lists < 256 && $urandom_range(0, 99) < range_percent) begin
      key = gen.random_key(8'($urandom_range(build.num_lists, 255)));
      return key;
    end
    if (disabled_lists.size() > 0 && $urandom_range(0, 99) < disabled_percent)
      return gen.random_key(8'(disabled_lists[$urandom_range(0, disabled_lists.size() - 1)]));
    list = (focus_list >= 0 && $urandom_range(0, 99) < focus_percent) ? focus_list :
        lists[$urandom_range(0, lists.size() - 1)];
    if (list == focus_list && hot.size() > 0 && $urandom_range(0, 99) < hot_percent)
      key = hot[$urandom_range(0, hot.size() - 1)];
    else if (list == focus_list && focus.size() > 0 && $urandom_range(0, 2) == 0)
      key = rule_key(focus[$urandom_range(0, focus.size() - 1)], list, $urandom_range(0, 1));
    else key = list_key(list);
    if (stale_match(key)) stale_keys++;
    return key;
  endfunction

  // The key's row, in firmware's image, holds a valid way outside the leaf's mask that matches
  function bit stale_match(tb_key_t key);
    jt_acl_image image = firmware.image;
    tb_node_t node;
    int row;
    if (key.list >= build.num_lists || !image.roots[key.list].enable) return 0;
    node = unpack_node(image.roots[key.list].node_word);
    for (int level = 1; level <= build.levels && node.kind == KIND_NODE; level++) begin
      int index = jt_acl_image::gather(node, key);
      int address = (int'(node.base) + index) % build.level_size;
      node = unpack_node(image.levels[(level-1)*build.level_size+address]);
    end
    if (node.kind != KIND_LEAF) return 0;
    row = int'(node.row) % build.rows;
    for (int way = 0; way < build.ways; way++) begin
      tb_rule_t rule = image.ways[row*build.ways+way];
      if (!node.way_mask[way] && image.way_written[row*build.ways+way] && rule.valid &&
          rule_matches(rule, key))
        return 1;
    end
    return 0;
  endfunction
endclass

// Keys of a fixed set, each once per pass
class jt_acl_set_key_source extends jt_acl_key_source;
  tb_key_t keys[$];
  int next;

  function new(tb_build_t build);
    super.new(build);
  endfunction

  virtual function tb_key_t next_key();
    tb_key_t key = keys[next];
    next = (next + 1) % keys.size();
    return key;
  endfunction
endclass

// Results of keys slotted after a given slot against fixed expectations
class jt_acl_exact_observer extends jt_acl_observer;
  tb_result_t expected[bit [KEY_BITS+7:0]];
  longint from_slot;
  longint keys_slotted;
  longint checked;
  int errors;

  virtual function void key_slotted(tb_key_t key, longint slot);
    if (slot >= from_slot) keys_slotted++;
  endfunction

  virtual function void result_seen(tb_key_t key, longint slot, tb_result_t result);
    bit [KEY_BITS+7:0] value = {key.list, key_vector(key)};
    tb_result_t wanted;
    if (slot < from_slot || !expected.exists(value)) return;
    wanted = expected[value];
    wanted.tag = key.tag;
    checked++;
    if (!jt_acl_rule_model::same_result(result, wanted)) begin
      errors++;
      if (errors <= 20)
        $error("slot %0d %s: %s, the image after the last write gives %s", slot,
               jt_acl_rule_model::show_key(key), jt_acl_rule_model::show(result),
               jt_acl_rule_model::show(wanted));
    end
  endfunction
endclass

// RULE MODEL OF THE EDITS UNDER TRAFFIC
// Each result is checked against the GLOBAL_DEFAULT value that the register model gives it,
// because the value may change while keys are in flight. After a reset the model starts again
// from the reset state, with every list disabled and no edit open.
class jt_acl_edit_rule_model extends jt_acl_rule_model;
  jt_acl_env env;
  int disabled_lists[$];
  longint change_slots[$];  // unheld cycles before each GLOBAL_DEFAULT change
  longint across_range;  // out-of-range keys in flight across a change
  longint across_disabled;  // keys of disabled lists in flight across a change

  function new(jt_acl_env env);
    super.new(env.build);
    this.env = env;
  endfunction

  virtual function void result_seen(tb_key_t key, longint slot, tb_result_t result);
    global_default = env.global_default_last_unheld;
    while (change_slots.size() > 0 && change_slots[0] <= slot) void'(change_slots.pop_front());
    if (change_slots.size() > 0 && change_slots[0] < env.slot_count) begin
      if (key.list >= build.num_lists) across_range++;
      else if (int'(key.list) inside {disabled_lists}) across_disabled++;
    end
    super.result_seen(key, slot, result);
  endfunction

  function void restart();
    windows.delete();
    foreach (settled[list]) begin
      settled[list] = new();
      latest[list]  = settled[list];
    end
  endfunction
endclass

// EDIT TEST BASE
virtual class jt_acl_edit_test extends jt_acl_test_base;
  string name;
  jt_acl_firmware firmware;
  jt_acl_rule_gen gen;
  jt_acl_rule_model model;
  jt_acl_edit_key_source source;
  jt_acl_image shadow;  // the image before the edit under way
  bit [15:0] global_default;
  int lists_used;
  int base_rules;
  string traffic = "under full traffic";
  int done[string];
  longint edits;
  longint empty_edits;
  longint writes;
  int order_errors;

  // RESETS AND GLOBAL DEFAULT CHANGES
  jt_acl_edit_rule_model edit_model;
  jt_acl_firmware retired[$];  // firmware models of the lists before each reset
  int reset_every;  // one edit in reset_every is cut by a reset, none if zero
  int global_gap;  // mean cycles between GLOBAL_DEFAULT writes, none if zero
  bit global_on;
  bit global_due;
  longint global_writes;
  longint edits_cut;
  int lists_reloaded;
  int lists_dropped;  // lists that did not fit as whole lists after a reset

  function new(string name, jt_acl_env env);
    super.new(env);
    this.name = name;
  endfunction

  // FIRMWARE, MODELS AND THE FIRST LISTS
  // The lists go in with each command given the next slot, which the specification allows
  // whatever the traffic.
  task setup(int lists_used, int base_rules, int spill_lists);
    bit [1:0] response;
    this.lists_used = lists_used > env.build.num_lists ? env.build.num_lists : lists_used;
    this.base_rules = base_rules;
    firmware = new(env.build);
    gen = new();
    edit_model = new(env);
    model = edit_model;
    shadow = new(env.build);
    source = new(env.build, firmware, gen);
    firmware.spill_quota = env.build.spill_entries / spill_lists;
    if (firmware.spill_quota < 1) firmware.spill_quota = 1;
    model.name = {name, " rule model"};
    firmware.name = {name, " firmware"};
    env.observers.push_back(model);
    env.key_source = source;
    for (int list = 0; list < this.lists_used; list++) source.lists.push_back(list);
    for (int list = this.lists_used; list < env.build.num_lists && list < this.lists_used + 2; list++)
      source.disabled_lists.push_back(list);
    edit_model.disabled_lists = source.disabled_lists;
    env.wait_released();

    global_default = 16'($urandom);
    env.write_register(REG_GLOBAL_DEFAULT, 32'(global_default), response);
    require(response == 2'b00, "GLOBAL_DEFAULT write refused");
    model.global_default = global_default;

    env.valid_percent = 100;
    env.idle_on_demand = 1;
    env.start_traffic();
    for (int list = 0; list < this.lists_used; list++) begin
      tb_rule_t rules[$];
      bit [15:0] actions[$];
      gen.make_list(base_rules, rules);
      foreach (rules[i]) actions.push_back(16'($urandom));
      issue(firmware.load_list(list, rules, actions, 16'($urandom)));
    end
  endtask

  // A key in every unheld cycle but the idle slots, one in 1,024 unless told otherwise
  function void full_traffic();
    env.idle_on_demand = 0;
    env.idle_every = plusarg("IDLE_EVERY", 1024);
    env.hold_percent = plusarg("HOLD", 0);
    traffic = $sformatf("under full traffic (an idle slot in %0d, holds starting in %0d%%)",
                        env.idle_every, env.hold_percent);
    reset_every = plusarg("RESET_EVERY", 0);
    global_gap = plusarg("GLOBAL_GAP", 0);
    source.disabled_percent = plusarg("DISABLED", 0);
    if (global_gap > 0) begin
      global_on = 1;
      fork
        global_timer();
      join_none
    end
  endfunction

  // GLOBAL_DEFAULT CHANGES
  // The host port takes one write at a time and the edits keep it busy, so a change falls due
  // at a random time and goes in before the next write command of the edit under way.
  task global_timer();
    while (global_on) begin
      env.wait_cycles($urandom_range(global_gap / 2, 3 * global_gap / 2));
      global_due = 1;
      while (global_due && global_on) @(posedge env.vif.clk);
    end
  endtask

  task global_write();
    bit [1:0] response;
    global_due = 0;
    env.write_register(REG_GLOBAL_DEFAULT, $urandom, response);
    if (response == 2'b11) return;
    require(response == 2'b00, "GLOBAL_DEFAULT write refused");
    edit_model.change_slots.push_back(env.slot_count);
    global_writes++;
  endtask

  // RESET IN AN EDIT
  // A fresh firmware model of the same policy, for the tables as a reset leaves them.
  function jt_acl_firmware fresh_firmware();
    jt_acl_firmware next = new(env.build);
    next.name = firmware.name;
    next.spill_quota = firmware.spill_quota;
    next.spill_specificity = firmware.spill_specificity;
    next.prune_limit = firmware.prune_limit;
    next.upper_bits = firmware.upper_bits;
    next.copied_spill = firmware.copied_spill;
    next.refine_rounds = firmware.refine_rounds;
    return next;
  endfunction

  // After a reset every list is disabled, spill entries are invalid and the memories keep
  // their contents. Both models start again from there, and the lists are loaded anew as whole
  // lists under traffic.
  task recover();
    jt_acl_firmware old = firmware;
    bit [255:0] data;
    bit slverr;
    env.wait_released();
    edit_model.restart();
    retired.push_back(old);
    firmware = fresh_firmware();
    shadow = new(env.build);
    source.firmware = firmware;

    // STATE AFTER RESET
    for (int list = 0; list < lists_used; list++) begin
      env.read_entry(TABLE_ROOT, list, data, slverr);
      require(!slverr && data[122] == 1'b0, $sformatf("list %0d enabled after reset", list));
    end
    for (int entry = 0; entry < env.build.spill_entries; entry++) begin
      env.read_entry(TABLE_SPILL, entry, data, slverr);
      require(!slverr && data[0] == 1'b0, $sformatf("spill entry %0d valid after reset", entry));
    end

    // RELOAD
    for (int list = 0; list < lists_used; list++) begin
      jt_acl_rule_list rules = old.lists[list];
      jt_acl_edit edit;
      if (rules.rules.size() == 0 && !rules.enabled) continue;
      // A list that no longer fits as a whole stays disabled and empty, and the edits go on
      // from there.
      edit = firmware.load_list(list, rules.rules, rules.actions, rules.default_result, "reload");
      if (edit == null) begin
        $display("%s: list %0d of %0d rules not loaded again after reset: %s", name, list,
                 rules.rules.size(), firmware.failure);
        lists_dropped++;
        continue;
      end
      lists_reloaded++;
      issue(edit, 0, 0);
      if (!rules.enabled) issue(firmware.set_enable(list, 0), 0, 0);
    end
  endtask

  // ONE EDIT
  // The image after the edit is checked against the new list, every write is replayed on a
  // copy of the image before it to check the order, and then the writes go to the device.
  // With a reset armed, the reset falls at a random point from the acceptance of a random
  // write on, and the writes after it are not sent.
  task issue(jt_acl_edit edit, bit counted = 0, bit may_reset = 1);
    bit slverr;
    longint resets = env.resets;
    int cut_after = -1;
    bit reset_done = 0;
    if (edit == null) return;
    check_image(edit);
    source.set_focus(edit);
    check_order(edit, source.hot);
    model.register(edit);
    if (may_reset && reset_every > 0 && edit.commands.size() > 0 &&
        $urandom_range(1, reset_every) == 1)
      cut_after = $urandom_range(0, edit.commands.size() - 1);
    foreach (edit.commands[i]) begin
      if (global_due) global_write();
      if (env.resets != resets) break;
      env.command(edit.commands[i], slverr);
      if (slverr && env.resets == resets)
        env.fail($sformatf("%s edit of list %0d: write %0d refused", edit.kind, edit.list, i));
      if (i == cut_after)
        fork
          begin
            env.wait_cycles($urandom_range(0, 3 * env.latency));
            env.reset_dut($urandom_range(1, 8));
            reset_done = 1;
          end
        join_none
    end
    if (cut_after >= 0) begin
      while (!reset_done) @(posedge env.vif.clk);
      edits_cut++;
      recover();
      return;
    end
    if (!counted) return;
    if (done.exists(edit.kind)) done[edit.kind]++;
    else done[edit.kind] = 1;
    edits++;
    writes += edit.commands.size();
    if (edit.commands.size() == 0) empty_edits++;
  endtask

  function void check_image(jt_acl_edit edit);
    tb_key_t keys[$];
    jt_acl_rule_list rules = edit.new_list;
    void'(firmware.check_structure(edit.list));
    foreach (edit.focus[i]) repeat (4) keys.push_back(source.rule_key(edit.focus[i], edit.list, 0));
    repeat (64) begin
      if (rules.rules.size() == 0) break;
      keys.push_back(source.rule_key(rules.rules[$urandom_range(0, rules.rules.size() - 1)],
                                     edit.list, 0));
    end
    void'(firmware.check_keys(edit.list, keys, global_default, rules));
  endfunction

  // Replays every write of the edit on the image as it stood before it
  function void check_order(jt_acl_edit edit, tb_key_t keys[$]);
    bit switched[int];
    foreach (edit.commands[c]) begin
      shadow.apply(edit.commands[c]);
      foreach (keys[k]) begin
        tb_key_t key = keys[k];
        key.list = 8'(edit.list);
        void'(order_check(edit, c, key, switched.exists(k)));
        if (!jt_acl_rule_model::same_result(shadow.lookup(key, global_default),
                                            edit.old_list.expect_result(key, global_default)))
          switched[k] = 1;
      end
    end
  endfunction

  // After write c the image must give the key the old list's answer or the new one's, the new
  // one once it has given it, and nothing but the new one after the last write or the cut.
  // Returns the image's answer.
  function tb_result_t order_check(jt_acl_edit edit, int c, tb_key_t key, bit switched);
    tb_result_t seen = shadow.lookup(key, global_default);
    tb_result_t old_result = edit.old_list.expect_result(key, global_default);
    tb_result_t new_result = edit.new_list.expect_result(key, global_default);
    bit old_seen = jt_acl_rule_model::same_result(seen, old_result);
    bit new_seen = jt_acl_rule_model::same_result(seen, new_result);
    bit good;
    if (edit.cut >= 0) good = c >= edit.cut ? new_seen : old_seen;
    else if (c == edit.commands.size() - 1 || switched) good = new_seen;
    else good = new_seen || old_seen;
    if (shadow.fault != "" || !good) begin
      order_errors++;
      if (order_errors <= 20)
        $error("%s: %s edit of list %0d, after write %0d of %0d %s: image %s, old %s, new %s %s",
               name, edit.kind, edit.list, c, edit.commands.size(),
               jt_acl_rule_model::show_key(key), jt_acl_rule_model::show(seen),
               jt_acl_rule_model::show(old_result), jt_acl_rule_model::show(new_result),
               shadow.fault);
      shadow.fault = "";
    end
    return seen;
  endfunction

  // RULES FOR EDITS
  // New rules are often drawn from a rule of the list with a longer or shorter prefix, so that
  // they shadow it or are shadowed by it.
  function tb_rule_t new_rule(int list, tb_rule_t others[$]);
    jt_acl_rule_list rules = firmware.lists[list];
    tb_rule_t rule = gen.random_rule();
    if (rules.rules.size() > 0 && $urandom_range(0, 1)) begin
      tb_rule_t near = rules.rules[$urandom_range(0, rules.rules.size() - 1)];
      int length = $countones(near.dst_mask) + $urandom_range(0, 16) - 8;
      rule = near;
      rule.dst_mask = jt_acl_region::prefix_mask(length < 0 ? 0 : length);
      rule.dst_value = (near.dst_value | $urandom) & rule.dst_mask;
      if ($urandom_range(0, 2) == 0) rule = gen.change_fields(rule);
      rule.rule_priority = near.rule_priority;
    end else if ($urandom_range(0, 19) == 0) rule = gen.wildcard_rule();
    foreach (rules.rules[i]) others.push_back(rules.rules[i]);
    if (rule.rule_priority == 0 || $urandom_range(0, 1)) begin
      int value = jt_acl_rule_gen::free_priority(others);
      rule.rule_priority = value < 0 ? 16'hFFFF : 16'(value);
    end else begin
      // Just above or below the rule it came from
      bit used = 1;
      for (int step = 1; step < 64 && used; step++) begin
        int value = int'(rule.rule_priority) + ($urandom_range(0, 1) ? step : -step);
        used = value < 0 || value > 16'hFFFF;
        foreach (others[i]) if (int'(others[i].rule_priority) == value) used = 1;
        if (!used) rule.rule_priority = 16'(value);
      end
    end
    return rule;
  endfunction

  // Rules of the list that a key of the first one also matches come with it
  function void pick_overlapping(int list, int count, output bit [12:0] ids[$]);
    jt_acl_rule_list rules = firmware.lists[list];
    tb_rule_t first;
    tb_key_t key;
    ids.delete();
    if (rules.rules.size() == 0) return;
    first = rules.rules[$urandom_range(0, rules.rules.size() - 1)];
    ids.push_back(first.rule_id);
    key = jt_acl_rule_gen::key_in_rule(first, 8'(list));
    foreach (rules.rules[i]) begin
      if (ids.size() >= count) break;
      if (rules.rules[i].rule_id != first.rule_id && rule_matches(rules.rules[i], key))
        ids.push_back(rules.rules[i].rule_id);
    end
  endfunction

  // EDIT KINDS
  function jt_acl_edit random_edit(int list);
    jt_acl_rule_list rules = firmware.lists[list];
    int size = rules.rules.size();
    int roll = $urandom_range(0, 99);
    int pick = size > 0 ? $urandom_range(0, size - 1) : -1;
    tb_rule_t added[$];
    bit [15:0] actions[$];
    bit [12:0] removed[$];
    bit spilled[bit [12:0]];

    if (size < base_rules / 2 && roll >= 40) roll = $urandom_range(0, 39);
    if (size > 2 * base_rules && roll < 40) roll = $urandom_range(40, 99);
    if (pick < 0 && roll >= 40) roll = 0;
    if (roll < 25) begin
      repeat ($urandom_range(0, 2) == 0 ? $urandom_range(2, 4) : 1) begin
        added.push_back(new_rule(list, added));
        actions.push_back(16'($urandom));
      end
      return firmware.add_rules(list, added, actions);
    end
    if (roll < 40) begin
      pick_overlapping(list, $urandom_range(1, 2), removed);
      repeat ($urandom_range(1, 2)) begin
        added.push_back(new_rule(list, added));
        actions.push_back(16'($urandom));
      end
      return firmware.replace_rules(list, removed, added, actions);
    end
    if (roll < 55) begin
      pick_overlapping(list, $urandom_range(0, 1) ? 1 : $urandom_range(2, 3), removed);
      return firmware.delete_rules(list, removed);
    end
    if (roll < 65) return firmware.change_action(list, rules.rules[pick].rule_id, 16'($urandom));
    if (roll < 75)
      return firmware.change_fields(list, rules.rules[pick].rule_id,
                                    gen.change_fields(rules.rules[pick]));
    if (roll < 80) return firmware.move_spill(list, rules.rules[pick].rule_id, 1);
    if (roll < 85) begin
      firmware.spilled_ids(list, spilled);
      foreach (spilled[id])
      if ($urandom_range(0, 1) || spilled.size() == 1) return firmware.move_spill(list, id, 0);
      return null;
    end
    if (roll < 88) begin
      int other = $urandom_range(0, lists_used - 1);
      if (other == list) return null;
      firmware.spilled_ids(other, spilled);
      foreach (spilled[id]) return firmware.share_rule(list, other, id);
      return null;
    end
    if (roll < 95) return swap(list, $urandom_range(0, 3) == 0);
    return firmware.set_enable(list, !rules.enabled);
  endfunction

  // A new version of the list: most rules kept under their IDs, some dropped, some new, and
  // now and then a fresh default result and spill rules
  function jt_acl_edit swap(int list, bit wildcards);
    jt_acl_rule_list rules = firmware.lists[list];
    tb_rule_t next[$];
    bit [15:0] actions[$];
    foreach (rules.rules[i])
    if ($urandom_range(0, 4)) begin
      next.push_back(rules.rules[i]);
      actions.push_back(rules.actions[i]);
    end
    repeat ($urandom_range(1, 1 + base_rules / 4)) begin
      tb_rule_t rule = new_rule(list, next);
      if (wildcards && $urandom_range(0, 1)) begin
        int value = jt_acl_rule_gen::free_priority(next);
        rule = gen.wildcard_rule();
        rule.rule_priority = value < 0 ? 16'hFFFF : 16'(value);
      end
      next.push_back(rule);
      actions.push_back(16'($urandom));
    end
    return firmware.load_list(list, next, actions,
                              $urandom_range(0, 3) ? rules.default_result : 16'($urandom), "swap");
  endfunction

  // CHECKS AND COUNTS
  function void final_checks();
    for (int list = 0; list < lists_used; list++) void'(firmware.check_structure(list));
    require(model.quiet(), "commands registered with the rule model never took their slots");
    require(model.errors == 0, $sformatf("%0d rule model errors", model.errors));
    require(firmware.errors == 0, $sformatf("%0d firmware model errors", firmware.errors));
    foreach (retired[i])
      require(retired[i].errors == 0, $sformatf("%0d firmware model errors before reset %0d",
                                                retired[i].errors, i + 1));
    require(order_errors == 0, $sformatf("%0d write-order errors in the image", order_errors));
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
  endfunction

  function void report();
    string kinds = "";
    string refused = "";
    foreach (done[kind]) kinds = {kinds, $sformatf(" %s %0d,", kind, done[kind])};
    foreach (firmware.refused[kind])
      refused = {refused, $sformatf(" %s %0d,", kind, firmware.refused[kind])};
    $display("%s: %0d edits %s, %0d writes, and %0d edits that needed no write; by kind:%s",
             name, edits - empty_edits, traffic, writes, empty_edits, kinds);
    $display("%s: firmware refused%s %0d relocations, %0d leaf splits, %0d whole-list fallbacks, %0d rule IDs reused",
             name, refused, firmware.relocations, firmware.splits, firmware.fallbacks,
             firmware.id_reuses);
    model.report(name);
    if (reset_every > 0)
      $display("%s: %0d edits cut by a reset, %0d lists loaded again after them and %0d left disabled because they no longer fit as whole lists",
               name, edits_cut, lists_reloaded, lists_dropped);
    if (global_gap > 0)
      $display("%s: %0d GLOBAL_DEFAULT writes, %0d out-of-range and %0d disabled-list keys in flight across one",
               name, global_writes, edit_model.across_range, edit_model.across_disabled);
  endfunction

  // Counts of the options, once the traffic has stopped
  function void option_checks();
    if (reset_every > 0) begin
      require(edits_cut > 0, "no edit was cut by a reset");
      require(lists_dropped * 10 <= lists_reloaded, $sformatf(
              "%0d lists left disabled after resets, %0d loaded again", lists_dropped,
              lists_reloaded));
    end
    if (global_gap > 0) begin
      require(global_writes > 0, "no GLOBAL_DEFAULT write");
      if (env.build.num_lists < 256)
        require(edit_model.across_range > 0,
                "no out-of-range key in flight across a GLOBAL_DEFAULT change");
      if (source.disabled_percent > 0)
        require(edit_model.across_disabled > 0,
                "no key of a disabled list in flight across a GLOBAL_DEFAULT change");
    end
  endfunction
endclass

// RANDOM EDITS UNDER FULL TRAFFIC
// A key in every slot but one in 1,024 (the specification's limit, by default), edits of every
// kind back to back, and both models checking every result.
class jt_acl_edit_random_test extends jt_acl_edit_test;
  function new(string name, jt_acl_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    bit compact = env.build.rows * env.build.ways <= 64;
    int count = plusarg("EDITS", 300);
    setup(plusarg("LISTS", compact ? 3 : 6), plusarg("RULES", compact ? 5 : 40), compact ? 2 : 8);
    source.range_percent = 1;
    full_traffic();
    repeat (count) begin
      jt_acl_edit edit = null;
      int list = $urandom_range(0, lists_used - 1);
      repeat (8) begin
        edit = random_edit(list);
        if (edit != null) break;
      end
      issue(edit, 1);
    end
    global_on = 0;
    env.stop_traffic();
    final_checks();
    report();
    option_checks();
    require(edits >= count / 2, $sformatf("only %0d of %0d edits could be placed", edits, count));
    require(model.checked_in_window > 0, "no result was checked during an edit");
  endtask
endclass

// EVERY EDIT ON SMALL CASES
// One list of at most a bucket row of rules from a small set, a few of them spill rules. Every
// edit kind is made from every start, and after every single write each key of a small set is
// looked up and compared with the image as written so far, which must give the old or the new
// answer.
class jt_acl_edit_exhaustive_test extends jt_acl_edit_test;
  tb_rule_t universe[$];
  bit [12:0] ids[];  // universe position to the rule's ID in the list, or 0
  tb_key_t keys[$];
  jt_acl_set_key_source set_source;
  jt_acl_exact_observer exact;
  int spill_swaps;

  function new(string name, jt_acl_env env);
    super.new(name, env);
  endfunction

  static function tb_rule_t make_rule(bit [31:0] dst, int length, int protocol, bit [15:0] low,
                                      bit [15:0] high, bit [31:0] src = 0, int src_length = 0);
    tb_rule_t rule;
    rule.valid = 1;
    rule.src_mask = jt_acl_region::prefix_mask(src_length);
    rule.src_value = src & rule.src_mask;
    rule.dst_mask = jt_acl_region::prefix_mask(length);
    rule.dst_value = dst & rule.dst_mask;
    rule.src_port_low = 0;
    rule.src_port_high = 16'hFFFF;
    rule.dst_port_low = low;
    rule.dst_port_high = high;
    jt_acl_rule_gen::set_protocol(rule, protocol);
    rule.rule_priority = 0;
    rule.rule_id = 0;
    return rule;
  endfunction

  // Nested prefixes, a port range, two rules for the spill and one beside them
  function void make_universe();
    universe.delete();
    universe.push_back(make_rule(32'h0A00_0000, 8, -1, 0, 16'hFFFF));
    universe.push_back(make_rule(32'h0A01_0000, 16, 6, 443, 443));
    universe.push_back(make_rule(32'h0A01_0200, 24, -1, 0, 16'hFFFF));
    universe.push_back(make_rule(32'h0A01_0203, 32, 6, 1024, 16'hFFFF));
    universe.push_back(make_rule(0, 0, 17, 53, 53));
    universe.push_back(make_rule(0, 0, 6, 22, 22, 32'hC0A8_0000, 4));
    universe.push_back(make_rule(32'h0A00_0000, 8, 1, 0, 16'hFFFF, 32'hC0A8_0000, 16));
  endfunction

  function void make_keys();
    bit [31:0] addresses[] = '{32'h0A01_0203, 32'h0A01_0204, 32'h0A01_0300, 32'h0A02_0001,
                               32'h0AFF_FFFF, 32'h0B00_0000, 32'h09FF_FFFF};
    bit [7:0] protocols[] = '{6, 17, 1};
    bit [15:0] ports[] = '{443, 53, 22, 1023, 1024};
    keys.delete();
    foreach (addresses[a])
    foreach (protocols[p]) begin
      tb_key_t key;
      key.list = 0;
      key.src_addr = $urandom_range(0, 1) ? 32'hC0A8_0101 : 32'h5000_0001;
      key.dst_addr = addresses[a];
      key.src_port = 16'($urandom);
      key.dst_port = ports[$urandom_range(0, ports.size() - 1)];
      key.protocol = protocols[p];
      key.tag = 0;
      keys.push_back(key);
    end
    foreach (universe[i]) begin
      keys.push_back(jt_acl_rule_gen::key_in_rule(universe[i], 0, 1));
      keys.push_back(jt_acl_rule_gen::key_past_rule(universe[i], 0));
    end
  endfunction

  // Priorities for the universe in one of several orders
  function void order_universe(int order);
    int values[$];
    foreach (universe[i]) values.push_back(10 * (i + 1));
    case (order)
      0: ;
      1: values.reverse();
      default: values.shuffle();
    endcase
    foreach (universe[i]) universe[i].rule_priority = 16'(values[i]);
  endfunction

  // Each write, then every key of the set in the slots after it
  task issue_checked(jt_acl_edit edit);
    bit slverr;
    bit switched[int];
    if (edit == null) return;
    check_image(edit);
    source.set_focus(edit);
    model.register(edit);
    foreach (edit.commands[c]) begin
      env.command(edit.commands[c], slverr);
      if (slverr) env.fail($sformatf("%s edit: write %0d refused", edit.kind, c));
      env.wait_command_slotted();
      shadow.apply(edit.commands[c]);
      exact.expected.delete();
      foreach (keys[k]) begin
        tb_result_t seen = order_check(edit, c, keys[k], switched.exists(k));
        tb_result_t old_result = edit.old_list.expect_result(keys[k], global_default);
        if (!jt_acl_rule_model::same_result(seen, old_result)) switched[k] = 1;
        exact.expected[{keys[k].list, key_vector(keys[k])}] = seen;
      end
      exact.from_slot = env.slot_count;
      exact.keys_slotted = 0;
      set_source.next = 0;
      env.start_traffic();
      while (exact.keys_slotted < keys.size()) env.wait_cycles(1);
      env.stop_traffic();
    end
    if (done.exists(edit.kind)) done[edit.kind]++;
    else done[edit.kind] = 1;
    edits++;
    writes += edit.commands.size();
    if (edit.commands.size() == 0) empty_edits++;
  endtask

  // The list becomes the universe rules named by members, under their IDs where it holds them
  task load(bit [31:0] members);
    tb_rule_t rules[$];
    bit [15:0] actions[$];
    jt_acl_edit edit;
    bit [31:0] old_spill = firmware.spill_masks[0];
    foreach (universe[i])
    if (members[i]) begin
      tb_rule_t rule = universe[i];
      rule.rule_id = ids[i];
      rules.push_back(rule);
      actions.push_back(16'($urandom));
    end
    edit = firmware.load_list(0, rules, actions, 16'h0D0D, "swap");
    if (edit == null) begin
      env.fail($sformatf("load of set %b refused: %s", members, firmware.failure));
      return;
    end
    issue_checked(edit);
    if (firmware.spill_masks[0] & ~old_spill && old_spill & ~firmware.spill_masks[0]) spill_swaps++;
    remember();
  endtask

  // Universe positions to the list's IDs, matched by fields and priority
  function void remember();
    foreach (universe[i]) begin
      ids[i] = 0;
      foreach (firmware.lists[0].rules[r])
      if (jt_acl_region::same_fields(firmware.lists[0].rules[r], universe[i]) &&
          firmware.lists[0].rules[r].rule_priority == universe[i].rule_priority)
        ids[i] = firmware.lists[0].rules[r].rule_id;
    end
  endfunction

  function int position(bit [12:0] rule_id);
    foreach (ids[i]) if (ids[i] == rule_id && rule_id != 0) return i;
    return -1;
  endfunction

  virtual task run();
    int orders = plusarg("ORDERS", 3);
    int most = plusarg("MOST", env.build.ways);
    bit [1:0] response;
    make_universe();
    if (most > universe.size()) most = universe.size();
    firmware = new(env.build);
    gen = new();
    model = new(env.build);
    shadow = new(env.build);
    source = new(env.build, firmware, gen);
    set_source = new(env.build);
    exact = new();
    exact.from_slot = longint'(1) << 62;
    firmware.spill_quota = env.build.spill_entries > 3 ? 3 : env.build.spill_entries;
    firmware.spill_specificity = 8;
    model.name = {name, " rule model"};
    firmware.name = {name, " firmware"};
    lists_used = 1;
    base_rules = most;
    traffic = "with every key looked up after each write";
    source.lists.push_back(0);
    env.observers.push_back(model);
    env.observers.push_back(exact);
    env.key_source = set_source;
    env.valid_percent = 100;
    env.idle_every = 1 << 30;
    env.idle_on_demand = 1;
    env.wait_released();
    global_default = 16'($urandom);
    env.write_register(REG_GLOBAL_DEFAULT, 32'(global_default), response);
    model.global_default = global_default;
    make_keys();
    set_source.keys = keys;
    ids = new[universe.size()];
    foreach (ids[i]) ids[i] = 0;

    for (int order = 0; order < orders; order++) begin
      order_universe(order);
      foreach (ids[i]) ids[i] = 0;
      for (bit [31:0] members = 1; members < (1 << universe.size()); members++) begin
        int count = $countones(members);
        if (count > most) continue;
        run_start(members);
      end
    end
    final_checks();
    report();
    $display("%s: %0d exact results after single writes, %0d swaps that added and removed spill entries",
             name, exact.checked, spill_swaps);
    require(exact.errors == 0, $sformatf("%0d results differ from the image after the write",
                                         exact.errors));
    if (most >= env.build.ways && universe.size() > env.build.ways)
      require(firmware.splits > 0, "no edit split a leaf");
    require(firmware.id_reuses > 0, "no freed rule ID was used again");
    require(spill_swaps > 0, "no swap both added and removed spill entries");
    begin
      string kinds[] = '{"add", "delete", "replace", "fields", "action", "to spill", "from spill",
                         "swap"};
      foreach (kinds[i]) require(done.exists(kinds[i]), {"no ", kinds[i], " edit was made"});
    end
  endtask

  // Every edit from one start: the set members is loaded again before each
  task run_start(bit [31:0] members);
    bit spilled[bit [12:0]];
    tb_rule_t added[$];
    bit [15:0] actions[$];
    bit [12:0] removed[$];
    foreach (universe[i]) begin
      // ADD
      if (!members[i]) begin
        load(members);
        added = '{universe[i]};
        actions = '{16'($urandom)};
        issue_checked(firmware.add_rules(0, added, actions));
        remember();
        continue;
      end

      // DELETE, FIELDS, ACTION, SPILL MOVES
      load(members);
      removed = '{ids[i]};
      issue_checked(firmware.delete_rules(0, removed));
      remember();
      load(members);
      issue_checked(firmware.change_action(0, ids[i], 16'($urandom)));
      load(members);
      begin
        tb_rule_t fields = universe[(i + 1) % universe.size()];
        fields.rule_priority = universe[i].rule_priority;
        issue_checked(firmware.change_fields(0, ids[i], fields));
      end
      remember();
      load(members);
      firmware.spilled_ids(0, spilled);
      issue_checked(firmware.move_spill(0, ids[i], !spilled.exists(ids[i])));

      // REPLACE: this rule out, the next absent one in at a priority next to it
      for (int j = 1; j < universe.size(); j++) begin
        int other = (i + j) % universe.size();
        if (members[other]) continue;
        load(members);
        removed = '{ids[i]};
        added = '{universe[other]};
        added[0].rule_priority = universe[i].rule_priority + 16'(j % 2 ? 5 : -5);
        actions = '{16'($urandom)};
        issue_checked(firmware.replace_rules(0, removed, added, actions));
        remember();
        break;
      end
    end

    // SWAP to the complement within the size limit, spill rules changing with it
    load(members);
    begin
      bit [31:0] other = ~members & ((1 << universe.size()) - 1);
      while ($countones(other) > base_rules) other &= other - 1;
      if (other != 0) load(other);
    end
  endtask
endclass

// WHOLE-LIST SWAPS WITH SPILL CHANGES
// Each swap keeps some spill rules, drops some and brings new ones, under full traffic, and
// the rule model requires every key to change at the one root write.
class jt_acl_swap_spill_test extends jt_acl_edit_test;
  function new(string name, jt_acl_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    bit compact = env.build.rows * env.build.ways <= 64;
    int swaps = plusarg("SWAPS", 60);
    int both = 0;
    setup(2, plusarg("RULES", compact ? 3 : 16), 1);
    // Each list keeps at most a quarter of the spill, so that a swap always finds its new
    // entries free while the old ones are still live
    firmware.spill_quota = env.build.spill_entries / 4;
    firmware.spill_specificity = 8;
    full_traffic();
    for (int i = 0; i < swaps; i++) begin
      int list = i % 4 == 3 ? 1 : 0;
      bit [31:0] old_mask = firmware.spill_masks[list];
      bit [31:0] new_mask;
      jt_acl_edit edit = spill_swap(list);
      if (edit == null) continue;
      require(edit.cut >= 0, "a swap without a single cut");
      issue(edit, 1);
      new_mask = firmware.spill_masks[list];
      if ((new_mask & ~old_mask) != 0 && (old_mask & ~new_mask) != 0) both++;
    end
    env.stop_traffic();
    final_checks();
    report();
    $display("%s: %0d swaps added and removed spill entries at once", name, both);
    require(both >= swaps / 4, $sformatf("only %0d swaps changed the spill both ways", both));
  endtask

  // The tree rules of the list mostly kept, fewer once the list has grown past its first size,
  // its spill rules half kept and half new
  function jt_acl_edit spill_swap(int list);
    jt_acl_rule_list rules = firmware.lists[list];
    bit spilled[bit [12:0]];
    tb_rule_t next[$];
    bit [15:0] actions[$];
    int fresh = $urandom_range(1, firmware.spill_quota);
    firmware.spilled_ids(list, spilled);
    foreach (rules.rules[i]) begin
      bit keep = spilled.exists(rules.rules[i].rule_id) ? $urandom_range(0, 1) :
          $urandom_range(0, 5) != 0 && $urandom_range(1, rules.rules.size()) <= base_rules + 2;
      if (!keep) continue;
      next.push_back(rules.rules[i]);
      actions.push_back(rules.actions[i]);
    end
    repeat ($urandom_range(0, 2)) begin
      next.push_back(new_rule(list, next));
      actions.push_back(16'($urandom));
    end
    repeat (fresh) begin
      tb_rule_t rule = gen.wildcard_rule();
      int value = jt_acl_rule_gen::free_priority(next);
      rule.rule_priority = value < 0 ? 16'hFFFF : 16'(value);
      next.push_back(rule);
      actions.push_back(16'($urandom));
    end
    return firmware.load_list(list, next, actions, 16'($urandom), "swap");
  endfunction
endclass

// A FREED ROW FOR ANOTHER LIST
// List 0 fills a whole row, then moves off it, leaving every way valid. List 1 takes the row
// with fewer ways, so that its keys, drawn from list 0's old rules, meet valid ways outside its
// way mask. None of them may match.
class jt_acl_row_reuse_test extends jt_acl_edit_test;
  function new(string name, jt_acl_env env);
    super.new(name, env);
  endfunction

  virtual task run();
    int rounds = plusarg("ROUNDS", 40);
    int reused = 0;
    int ways = env.build.ways;
    setup(2, 1, 2);
    firmware.spill_specificity = 0;
    full_traffic();
    repeat (rounds) begin
      int rows[$];
      int freed;
      tb_rule_t stale[$];
      tb_rule_t none[$];
      jt_acl_edit edit;

      // A FULL ROW FOR LIST 0
      issue(fill(0, ways, 100, none), 1);
      firmware.list_rows(0, rows);
      if (rows.size() != 1) begin
        env.fail($sformatf("list 0 of %0d rules sits in %0d rows", ways, rows.size()));
        continue;
      end
      freed = rows[0];
      stale = firmware.lists[0].rules;

      // LIST 0 MOVES OFF IT
      firmware.preferred_row = -1;
      issue(fill(0, ways - 1, 100, none), 1);

      // LIST 1 TAKES IT WITH FEWER WAYS
      firmware.preferred_row = freed;
      edit = fill(1, $urandom_range(1, ways - 1), 1000, stale);
      issue(edit, 1);
      firmware.list_rows(1, rows);
      if (freed inside {rows}) reused++;
      source.focus_list = 1;
      source.focus = stale;
      source.hot.delete();
      foreach (stale[i]) repeat (3) source.hot.push_back(source.rule_key(stale[i], 1, 0));

      // AN ADD INTO THE ROW OVERWRITES ONE STALE WAY
      begin
        tb_rule_t added[$];
        bit [15:0] actions[$];
        tb_rule_t rule = stale[$urandom_range(0, stale.size() - 1)];
        rule.dst_mask = jt_acl_region::prefix_mask(8);
        rule.dst_value &= rule.dst_mask;
        rule.rule_priority = 16'(500 + $urandom_range(0, 400));
        added.push_back(rule);
        actions.push_back(16'($urandom));
        edit = firmware.add_rules(1, added, actions);
        if (edit != null) begin
          issue(edit, 1);
          source.focus = stale;
          source.hot.delete();
          foreach (stale[i]) repeat (3) source.hot.push_back(source.rule_key(stale[i], 1, 0));
        end
      end
      env.wait_cycles(plusarg("DWELL", 2000));
      firmware.preferred_row = -1;
    end
    env.stop_traffic();
    final_checks();
    report();
    $display("%s: %0d of %0d rounds reused the freed row, %0d keys met a stale valid way", name,
             reused, rounds, source.stale_keys);
    require(reused >= rounds / 2, $sformatf("the freed row was reused in only %0d rounds", reused));
    require(source.stale_keys > 0, "no key met a stale valid way");
  endtask

  // A new version of the list with count rules at priorities from base on. Rules for list 1
  // are the stale rules widened, so that their keys reach the same leaf.
  function jt_acl_edit fill(int list, int count, int base, tb_rule_t from[$]);
    tb_rule_t rules[$];
    bit [15:0] actions[$];
    for (int i = 0; i < count; i++) begin
      tb_rule_t rule = gen.random_rule();
      if (from.size() > 0) begin
        rule = from[i%from.size()];
        rule.dst_mask = jt_acl_region::prefix_mask(4);
        rule.dst_value &= rule.dst_mask;
        rule.src_mask = 0;
        rule.src_value = 0;
      end else begin
        rule.dst_mask = jt_acl_region::prefix_mask($urandom_range(20, 32));
        rule.dst_value &= rule.dst_mask;
      end
      rule.rule_id = 0;
      rule.rule_priority = 16'(base + i);
      rules.push_back(rule);
      actions.push_back(16'($urandom));
    end
    return firmware.load_list(list, rules, actions, 16'($urandom), "swap");
  endfunction
endclass

// CAPACITY
// Generated sets loaded by the firmware model into a tree of the reference build's sizes, with
// what each one takes. A set that does not fit is reported with the resource that ran out.
// The smallest set is then loaded into the device when its build is the reference one.
class jt_acl_capacity_test extends jt_acl_edit_test;
  function new(string name, jt_acl_env env);
    super.new(name, env);
  endfunction

  static function tb_build_t reference();
    tb_build_t build;
    build.num_lists = 256;
    build.levels = 4;
    build.level_size = 4096;
    build.ways = 8;
    build.rows = 2048;
    build.rule_ids = 8192;
    build.spill_entries = 32;
    return build;
  endfunction

  static function bit same_build(tb_build_t a, tb_build_t b);
    return a.num_lists == b.num_lists && a.levels == b.levels && a.level_size == b.level_size &&
        a.ways == b.ways && a.rows == b.rows && a.rule_ids == b.rule_ids &&
        a.spill_entries == b.spill_entries;
  endfunction

  virtual task run();
    int sizes[] = '{1000, 4000, 8000};
    tb_build_t build = reference();
    tb_rule_t loaded[$];
    bit [15:0] loaded_actions[$];
    gen = new(plusarg("NETWORKS", 64));
    env.wait_released();
    foreach (sizes[s]) begin
      jt_acl_firmware sizing = new(build);
      tb_rule_t rules[$];
      bit [15:0] actions[$];
      jt_acl_edit edit;
      gen.make_list(sizes[s], rules);
      foreach (rules[i]) actions.push_back(16'($urandom));
      sizing.spill_quota = build.spill_entries;
      sizing.name = {name, " firmware"};
      edit = sizing.load_list(0, rules, actions, 16'h0);
      if (edit == null) begin
        int fits = largest_fit(build, rules, actions);
        $display("%s: set of %0d rules does not fit as one list (%s); its first %0d rules do",
                 name, sizes[s], sizing.failure, fits);
      end else begin
        figures(sizing, sizes[s], edit);
        self_check(sizing, 0, 4000);
        if (loaded.size() == 0) begin
          loaded = rules;
          loaded_actions = actions;
        end
      end
      spread(build, rules, actions, plusarg("LIST_RULES", 500));
    end
    if (plusarg("LOAD", 1) && same_build(env.build, build) && loaded.size() > 0)
      load_device(loaded, loaded_actions);
    else $display("%s: no set loaded into the device (build not the reference one, or LOAD=0)", name);
  endtask

  // The set cut into lists of a given size, loaded one after the other until one does not fit
  function void spread(tb_build_t build, tb_rule_t rules[$], bit [15:0] actions[$], int per_list);
    jt_acl_firmware sizing = new(build);
    int lists = (rules.size() + per_list - 1) / per_list;
    int placed = 0;
    int loaded_lists = 0;
    int copies = 0;
    string stop = "";
    sizing.spill_quota = build.spill_entries / lists > 0 ? build.spill_entries / lists : 1;
    sizing.name = {name, " firmware"};
    for (int list = 0; list < lists && list < build.num_lists; list++) begin
      int first = list * per_list;
      int last = first + per_list > rules.size() ? rules.size() - 1 : first + per_list - 1;
      tb_rule_t part[$] = rules[first:last];
      bit [15:0] part_actions[$] = actions[first:last];
      int leaves;
      int list_copies;
      int depth;
      if (sizing.load_list(list, part, part_actions, 16'h0) == null) begin
        stop = sizing.failure;
        break;
      end
      sizing.measure(list, leaves, list_copies, depth);
      copies += list_copies;
      placed += part.size();
      loaded_lists++;
      self_check(sizing, list, 500);
    end
    $display("%s: set of %0d rules as lists of %0d: %0d lists with %0d rules placed%s, %0d of %0d rows, %0d bucket copies, %0d spill entries",
             name, rules.size(), per_list, loaded_lists, placed,
             stop == "" ? "" : {" before ", stop, " ran out"}, sizing.rows_in_use(), build.rows,
             copies, build.spill_entries - sizing.spill_free.size());
    require(sizing.errors == 0, "firmware self-check failed");
  endfunction

  // The longest prefix of the set that fits, by halving
  function int largest_fit(tb_build_t build, tb_rule_t rules[$], bit [15:0] actions[$]);
    int low = 0;
    int high = rules.size();
    while (high - low > rules.size() / 64 + 1) begin
      int middle = (low + high) / 2;
      jt_acl_firmware sizing = new(build);
      tb_rule_t part[$] = rules[0:middle-1];
      bit [15:0] part_actions[$] = actions[0:middle-1];
      sizing.spill_quota = build.spill_entries;
      if (sizing.load_list(0, part, part_actions, 16'h0) != null) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function void figures(jt_acl_firmware sizing, int size, jt_acl_edit edit);
    int leaves;
    int copies;
    int depth;
    int spilled = sizing.spill_count(0);
    string levels = "";
    sizing.measure(0, leaves, copies, depth);
    foreach (sizing.blocks[level])
      levels = {levels, $sformatf(" %0d", sizing.blocks[level].used)};
    $display("%s: set of %0d rules placed: %0d in the tree, %0d in the spill, %0d leaves to depth %0d",
             name, size, size - spilled, spilled, leaves, depth);
    $display("%s: set of %0d rules uses %0d of %0d rows (%0d of %0d ways), level entries%s of %0d each, %0d writes, %0d cut bits replaced after the greedy order",
             name, size, sizing.rows_in_use(), sizing.build.rows, sizing.ways_in_use(),
             sizing.build.rows * sizing.build.ways, levels, sizing.build.level_size,
             edit.commands.size(), sizing.bits_replaced);
    $display("%s: set of %0d rules has %0.2f bucket copies per tree rule, and %0d tree rules are in no bucket because better rules cover them wherever they match",
             name, size, real'(copies) / real'(size - spilled), size - spilled - bucketed(sizing));
    copy_spread(sizing, size);
  endfunction

  // Tree rules by their number of bucket copies, in classes of powers of two, and the copies
  // each class takes
  function void copy_spread(jt_acl_firmware sizing, int size);
    jt_acl_tree_node leaves[$];
    int copies_of[bit [12:0]];
    int rules_in[12];
    int copies_in[12];
    string text = "";
    sizing.collect_leaves(sizing.roots[0], leaves);
    foreach (leaves[l])
    for (int way = 0; way < sizing.build.ways; way++)
    if (leaves[l].way_mask[way]) copies_of[leaves[l].ways[way].rule_id]++;
    foreach (copies_of[id]) begin
      int level = 0;
      while (level < 11 && (2 << level) <= copies_of[id]) level++;
      rules_in[level]++;
      copies_in[level] += copies_of[id];
    end
    foreach (rules_in[level])
    if (rules_in[level] > 0)
      text = {text, $sformatf(" %0d+: %0d rules, %0d copies;", 1 << level, rules_in[level],
                              copies_in[level])};
    $display("%s: set of %0d rules by copies:%s", name, size, text);
  endfunction

  function int bucketed(jt_acl_firmware sizing);
    jt_acl_tree_node leaves[$];
    bit held[bit [12:0]];
    sizing.collect_leaves(sizing.roots[0], leaves);
    foreach (leaves[l])
    for (int way = 0; way < sizing.build.ways; way++)
    if (leaves[l].way_mask[way]) held[leaves[l].ways[way].rule_id] = 1;
    return held.size();
  endfunction

  // The firmware's image against the list before any of it reaches the device
  function void self_check(jt_acl_firmware sizing, int list, int count);
    jt_acl_rule_list rules = sizing.lists[list];
    tb_key_t keys[$];
    repeat (count) begin
      tb_rule_t rule = rules.rules[$urandom_range(0, rules.rules.size() - 1)];
      if ($urandom_range(0, 3) == 0) keys.push_back(jt_acl_rule_gen::key_past_rule(rule, 8'(list)));
      else keys.push_back(jt_acl_rule_gen::key_in_rule(rule, 8'(list), $urandom_range(0, 1)));
    end
    void'(sizing.check_structure(list));
    void'(sizing.check_keys(list, keys, 0));
    require(sizing.errors == 0, $sformatf("firmware self-check of a list of %0d rules failed",
                                          rules.rules.size()));
  endfunction

  // The set through the host port, then keys of its rules under both models
  task load_device(tb_rule_t rules[$], bit [15:0] actions[$]);
    firmware = new(env.build);
    model = new(env.build);
    shadow = new(env.build);
    source = new(env.build, firmware, gen);
    firmware.spill_quota = env.build.spill_entries;
    model.name = {name, " rule model"};
    firmware.name = {name, " firmware"};
    lists_used = 1;
    source.lists.push_back(0);
    env.observers.push_back(model);
    env.key_source = source;
    env.valid_percent = 100;
    env.idle_on_demand = 1;
    traffic = "into the device under traffic";
    env.start_traffic();
    issue(firmware.load_list(0, rules, actions, 16'h0), 1);
    env.wait_cycles(plusarg("CYCLES", 20000));
    env.stop_traffic();
    final_checks();
    report();
  endtask
endclass

function automatic jt_acl_test_base jt_acl_edit_test_create(string name, jt_acl_env env);
  case (name)
    "edit_random": begin
      jt_acl_edit_random_test test = new(name, env);
      return test;
    end
    "edit_exhaustive": begin
      jt_acl_edit_exhaustive_test test = new(name, env);
      return test;
    end
    "swap_spill": begin
      jt_acl_swap_spill_test test = new(name, env);
      return test;
    end
    "row_reuse": begin
      jt_acl_row_reuse_test test = new(name, env);
      return test;
    end
    "capacity": begin
      jt_acl_capacity_test test = new(name, env);
      return test;
    end
    default: return null;
  endcase
endfunction
