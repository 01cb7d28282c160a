import jt_acl_tb_pkg::*;

// IMAGE
// The tables as firmware has written them, walked as the lookup section of the specification
// says. A walk that reads an entry firmware never wrote names it in fault.
class jt_acl_image;
  tb_build_t build;
  tb_root_t roots[];
  bit root_written[];
  bit [73:0] levels[];  // (level - 1) * level_size + entry
  bit level_written[];
  tb_rule_t ways[];  // row * ways + way
  bit way_written[];
  tb_rule_t spill[];
  bit spill_written[];
  bit [15:0] results[];
  bit result_written[];
  string fault;

  function new(tb_build_t build);
    this.build = build;
    roots = new[build.num_lists];
    root_written = new[build.num_lists];
    levels = new[build.levels * build.level_size];
    level_written = new[build.levels * build.level_size];
    ways = new[build.rows * build.ways];
    way_written = new[build.rows * build.ways];
    spill = new[build.spill_entries];
    spill_written = new[build.spill_entries];
    results = new[build.rule_ids];
    result_written = new[build.rule_ids];
    reset();
  endfunction

  // Reset clears the list enables and the spill valid bits and keeps the memories
  function void reset();
    foreach (roots[list]) roots[list].enable = 0;
    foreach (spill[entry]) spill[entry].valid = 0;
  endfunction

  function void apply(tb_command_t command);
    int unsigned index = command.index;
    if (command.read) return;
    case (command.target)
      TABLE_ROOT: begin
        if (index >= build.num_lists)
          fault = $sformatf("root write beyond the table at %0d", index);
        else begin
          roots[index] = unpack_root(command.data);
          root_written[index] = 1;
        end
      end
      TABLE_BUCKET: begin
        int unsigned row = index >> 3;
        int unsigned way = index & 7;
        if (row >= build.rows || way >= build.ways)
          fault = $sformatf("bucket write beyond the table at %0d", index);
        else begin
          ways[row*build.ways+way] = unpack_rule(command.data);
          way_written[row*build.ways+way] = 1;
        end
      end
      TABLE_SPILL: begin
        if (index >= build.spill_entries)
          fault = $sformatf("spill write beyond the table at %0d", index);
        else begin
          spill[index] = unpack_rule(command.data);
          spill_written[index] = 1;
        end
      end
      TABLE_RESULT: begin
        if (index >= build.rule_ids)
          fault = $sformatf("result write beyond the table at %0d", index);
        else begin
          results[index] = command.data[15:0];
          result_written[index] = 1;
        end
      end
      default: begin
        if (command.target > build.levels || index >= build.level_size)
          fault = $sformatf("write to level %0d beyond the table at %0d", command.target, index);
        else begin
          levels[(command.target-1)*build.level_size+index] = command.data[73:0];
          level_written[(command.target-1)*build.level_size+index] = 1;
        end
      end
    endcase
  endfunction

  static function int gather(tb_node_t node, tb_key_t key);
    int count = node.count > 8 ? 8 : int'(node.count);
    int index = 0;
    for (int i = 0; i < count; i++) if (key_bit(key, int'(node.positions[i]))) index |= 1 << i;
    return index;
  endfunction

  function tb_result_t lookup(tb_key_t key, bit [15:0] global_default);
    tb_result_t result;
    tb_root_t root;
    tb_node_t node;
    tb_rule_t winner;
    bit found = 0;

    result.hit = 0;
    result.rule_id = 0;
    result.result = global_default;
    result.error = 0;
    result.tag = key.tag;
    if (key.list >= build.num_lists) begin
      result.error = 1;
      return result;
    end
    root = roots[key.list];
    if (!root.enable) return result;
    if (!root_written[key.list])
      fault = $sformatf("list %0d enabled with no root written", key.list);

    // TREE WALK
    node = unpack_node(root.node_word);
    for (int level = 1; level <= build.levels; level++) begin
      int address;
      if (node.kind != KIND_NODE) break;
      address = (int'(node.base) + gather(node, key)) % build.level_size;
      if (!level_written[(level-1)*build.level_size+address])
        fault = $sformatf("list %0d walk reads level %0d entry %0d, never written", key.list,
                          level, address);
      node = unpack_node(levels[(level-1)*build.level_size+address]);
    end

    // BUCKET
    if (node.kind == KIND_LEAF) begin
      int row = int'(node.row) % build.rows;
      for (int way = 0; way < build.ways; way++) begin
        tb_rule_t rule = ways[row*build.ways+way];
        if (!node.way_mask[way]) continue;
        if (!way_written[row*build.ways+way])
          fault = $sformatf("list %0d leaf admits way %0d of row %0d, never written", key.list,
                            way, row);
        if (rule.valid && rule_matches(rule, key) && (!found || rule_better(rule, winner))) begin
          winner = rule;
          found = 1;
        end
      end
    end

    // SPILL
    for (int entry = 0; entry < build.spill_entries; entry++) begin
      tb_rule_t rule = spill[entry];
      if (!root.spill_mask[entry] || !rule.valid) continue;
      if (rule_matches(rule, key) && (!found || rule_better(rule, winner))) begin
        winner = rule;
        found = 1;
      end
    end

    if (!found) begin
      result.result = root.default_result;
      return result;
    end
    if (!result_written[winner.rule_id%build.rule_ids])
      fault = $sformatf("rule ID %0d hit with no result word written", winner.rule_id);
    result.hit = 1;
    result.rule_id = winner.rule_id;
    result.result = results[winner.rule_id%build.rule_ids];
    return result;
  endfunction
endclass

// TREE
// Firmware's own record of one entry of a list's tree and what lies below it.
class jt_acl_tree_node;
  int depth;  // 0 at the root, else the level
  int index;  // the list at the root, else the entry
  bit [KEY_BITS-1:0] region_mask;
  bit [KEY_BITS-1:0] region_value;
  jt_acl_tree_node parent;
  int slot;  // child index under the parent
  bit [1:0] kind;
  int count;
  int positions[8];
  int base;
  jt_acl_tree_node children[$];
  int row;
  int next_row;  // row an empty leaf moves to with its first add
  bit [7:0] way_mask;
  bit [7:0] reserved;  // ways owned for adds still to come
  tb_rule_t ways[8];
  int planned_old[$];  // pool positions while an edit is planned
  int planned_new[$];

  function new(int depth, int index, bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value);
    this.depth = depth;
    this.index = index;
    region_mask = mask;
    region_value = value;
    kind = KIND_EMPTY;
    row = -1;
    next_row = -1;
  endfunction

  function tb_node_t fields();
    tb_node_t node = empty_node();
    node.kind = kind;
    if (kind == KIND_NODE) begin
      node.count = 4'(count);
      for (int i = 0; i < count; i++) node.positions[i] = 7'(positions[i]);
      node.base = 12'(base);
    end else if (kind == KIND_LEAF) begin
      node.row = 11'(row);
      node.way_mask = way_mask;
    end
    return node;
  endfunction
endclass

// LEVEL ENTRIES
// Children blocks of 2^n entries, aligned, so that a base plus index never wraps. The most
// recently freed block is handed out first.
class jt_acl_blocks;
  int size;
  int top;
  int stacks[13][$];
  bit free_at[int];
  int used;

  function new(int size);
    this.size = size;
    top = 0;
    while ((1 << top) < size) top++;
    free_at[key(top, 0)] = 1;
    stacks[top].push_back(0);
  endfunction

  static function int key(int order, int base);
    return order * 65536 + base;
  endfunction

  function bit has(int order);
    while (stacks[order].size() > 0 && !free_at.exists(key(order, stacks[order][$])))
      void'(stacks[order].pop_back());
    return stacks[order].size() > 0;
  endfunction

  function int largest_free();
    for (int order = top; order >= 0; order--) if (has(order)) return order;
    return -1;
  endfunction

  function int alloc(int order);
    int found = -1;
    int base;
    for (int candidate = order; candidate <= top; candidate++)
    if (has(candidate)) begin
      found = candidate;
      break;
    end
    if (found < 0) return -1;
    base = stacks[found].pop_back();
    free_at.delete(key(found, base));
    while (found > order) begin
      found--;
      free_at[key(found, base+(1<<found))] = 1;
      stacks[found].push_back(base + (1 << found));
    end
    used += 1 << order;
    return base;
  endfunction

  function void free_block(int base, int order);
    used -= 1 << order;
    while (order < top && free_at.exists(key(order, base ^ (1 << order)))) begin
      free_at.delete(key(order, base ^ (1 << order)));
      base = base & ~(1 << order);
      order++;
    end
    free_at[key(order, base)] = 1;
    stacks[order].push_back(base);
  endfunction
endclass

class jt_acl_op;
  bit [28:0] rank;
  bit in_spill;
  jt_acl_tree_node leaf;
  int entry;
  bit write_entry;
  tb_rule_t rule;
endclass

// FIRMWARE
// Compiles lists into trees for one build and turns every change into table writes in the
// order of the specification's programming section. It keeps its own image of what it wrote.
class jt_acl_firmware;
  tb_build_t build;
  jt_acl_image image;
  string name = "firmware";
  int errors;

  // LISTS
  jt_acl_rule_list lists[];
  jt_acl_tree_node roots[];
  bit [31:0] spill_masks[];

  // RESOURCES
  jt_acl_blocks blocks[];  // children of level 1 to LEVELS
  bit [7:0] row_free[];
  longint row_stamp[];
  longint stamp;
  int spill_free[$];
  tb_rule_t spill_rules[];
  int spill_users[];
  int spill_of[bit [12:0]];
  bit [12:0] id_free[$];
  bit [12:0] id_held[$];  // freed by the edit under way
  int id_users[bit [12:0]];

  // POLICY
  int spill_quota;
  int spill_specificity = 8;  // fewer fixed address bits than this sends a rule to the spill
  int preferred_row = -1;
  int prune_limit = 256;
  int upper_bits = 5;  // most cut bits of a node above the last level
  int copied_spill = 3;  // copies in a tree with room everywhere that earn a rule the spill
  int refine_rounds = 1;  // passes over the bits of a node, looking for a better one in each place
  bit sizing;  // builds only count copies and take no room
  int copies_of[int];

  // EDIT UNDER WAY
  jt_acl_edit edit;
  int journal_kind[$];
  int journal_a[$];
  int journal_b[$];
  int journal_c[$];
  tb_rule_t pool[$];
  int pool_of[bit [12:0]];
  bit [KEY_BITS-1:0] pool_care_mask[$];
  bit [KEY_BITS-1:0] pool_care_value[$];
  jt_acl_tree_node cut_old[$];
  jt_acl_tree_node cut_new[$];
  jt_acl_op adds[$];
  jt_acl_op removes[$];
  string failure;
  bit [12:0] failure_ids[$];

  // COUNTS
  longint commands;
  int relocations;
  int splits;
  int fallbacks;
  int refused[string];
  int id_reuses;  // rule IDs handed out again after an edit freed them
  int bits_replaced;  // cut bits replaced after the greedy order
  bit recycled[int];

  localparam int JOURNAL_BLOCK = 0;
  localparam int JOURNAL_WAYS = 1;
  localparam int JOURNAL_SPILL = 2;
  localparam int JOURNAL_ID = 3;

  function new(tb_build_t build);
    this.build = build;
    image = new(build);
    lists = new[build.num_lists];
    roots = new[build.num_lists];
    spill_masks = new[build.num_lists];
    foreach (lists[list]) begin
      lists[list] = new();
      roots[list] = new(0, list, '0, '0);
    end
    blocks = new[build.levels];
    foreach (blocks[level]) blocks[level] = new(build.level_size);
    row_free = new[build.rows];
    row_stamp = new[build.rows];
    foreach (row_free[row]) row_free[row] = 8'((1 << build.ways) - 1);
    spill_rules = new[build.spill_entries];
    spill_users = new[build.spill_entries];
    for (int entry = build.spill_entries - 1; entry >= 0; entry--) spill_free.push_back(entry);
    for (int slot = build.rule_ids - 1; slot >= 0; slot--) id_free.push_back(13'(slot));
    spill_quota = build.spill_entries;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= 20) $error("%s: %s", name, message);
  endfunction

  // JOURNAL
  // Planning allocates as it goes; an edit that cannot be placed gives everything back.
  function void note(int kind, int a, int b = 0, int c = 0);
    journal_kind.push_back(kind);
    journal_a.push_back(a);
    journal_b.push_back(b);
    journal_c.push_back(c);
  endfunction

  function void undo(int mark);
    while (journal_kind.size() > mark) begin
      int kind = journal_kind.pop_back();
      int a = journal_a.pop_back();
      int b = journal_b.pop_back();
      int c = journal_c.pop_back();
      case (kind)
        JOURNAL_BLOCK: blocks[a].free_block(b, c);
        JOURNAL_WAYS: row_free[a] |= 8'(b);
        JOURNAL_SPILL: spill_free.push_back(a);
        default: begin
          id_free.push_back(13'(a));
          id_users.delete(13'(a));
        end
      endcase
    end
  endfunction

  // ALLOCATION
  function int alloc_block(int level_index, int order);
    int base;
    if (sizing) return 0;
    base = blocks[level_index].alloc(order);
    if (base >= 0) note(JOURNAL_BLOCK, level_index, base, order);
    return base;
  endfunction

  // Best fit, then the row freed most recently
  function int alloc_ways(int count, output bit [7:0] taken);
    int chosen = -1;
    int chosen_free = 99;
    taken = 0;
    if (count == 0) return -1;
    if (sizing) begin
      taken = 8'((1 << count) - 1);
      return 0;
    end
    if (preferred_row >= 0 && preferred_row < build.rows &&
        $countones(row_free[preferred_row]) >= count)
      chosen = preferred_row;
    else
      foreach (row_free[row]) begin
        int free = $countones(row_free[row]);
        if (free < count) continue;
        if (free < chosen_free || (free == chosen_free && row_stamp[row] > row_stamp[chosen])) begin
          chosen = row;
          chosen_free = free;
        end
      end
    if (chosen < 0) return -1;
    taken = take_ways(chosen, count);
    return chosen;
  endfunction

  function bit [7:0] take_ways(int row, int count);
    bit [7:0] taken = 0;
    for (int way = 0; way < build.ways && count > 0; way++)
    if (row_free[row][way]) begin
      taken[way] = 1;
      count--;
    end
    row_free[row] &= ~taken;
    note(JOURNAL_WAYS, row, int'(taken));
    return taken;
  endfunction

  function void release_ways(int row, bit [7:0] released);
    if (row < 0 || released == 0) return;
    row_free[row] |= released;
    stamp++;
    row_stamp[row] = stamp;
  endfunction

  function int alloc_spill();
    int entry;
    if (spill_free.size() == 0) return -1;
    entry = spill_free.pop_back();
    note(JOURNAL_SPILL, entry);
    return entry;
  endfunction

  // An ID reuses a freed result entry, half the time under the same 13-bit ID and otherwise
  // with other bits above the table's index, which the result table ignores.
  function int alloc_id();
    bit [12:0] id;
    int spare = 8192 / build.rule_ids;
    if (id_free.size() == 0) return -1;
    id = id_free.pop_back();
    if (recycled.exists(int'(id) % build.rule_ids)) id_reuses++;
    if (spare > 1 && $urandom_range(0, 1))
      id = 13'(int'(id) % build.rule_ids + build.rule_ids * $urandom_range(0, spare - 1));
    id_users[id] = 0;
    note(JOURNAL_ID, int'(id));
    return int'(id);
  endfunction

  // EMISSION
  function void emit(int target, int index, bit [ENTRY_BITS-1:0] data);
    tb_command_t command;
    command.read = 0;
    command.target = target;
    command.index = index;
    command.data = data;
    image.apply(command);
    edit.commands.push_back(command);
    commands++;
  endfunction

  function void emit_root(int list);
    tb_root_t root;
    root.enable = lists[list].enabled;
    root.spill_mask = spill_masks[list];
    root.default_result = lists[list].default_result;
    root.node_word = pack_node(roots[list].fields());
    emit(TABLE_ROOT, list, pack_root(root));
  endfunction

  function void emit_entry(jt_acl_tree_node node);
    if (node.depth == 0) emit_root(node.index);
    else emit(node.depth, node.index, {182'h0, pack_node(node.fields())});
  endfunction

  function void emit_way(int row, int way, tb_rule_t rule);
    emit(TABLE_BUCKET, bucket_index(row, way), pack_rule(rule));
  endfunction

  function void emit_spill(int entry, tb_rule_t rule);
    emit(TABLE_SPILL, entry, pack_rule(rule));
  endfunction

  function void emit_result(bit [12:0] rule_id, bit [15:0] action);
    emit(TABLE_RESULT, int'(rule_id) % build.rule_ids, {240'h0, action});
  endfunction

  // Everything below a node, and its own ways, children before parents
  function void emit_subtree(jt_acl_tree_node node);
    if (node.kind == KIND_NODE)
      foreach (node.children[i]) begin
        emit_subtree(node.children[i]);
        emit_entry(node.children[i]);
      end
    else if (node.kind == KIND_LEAF)
      for (int way = 0; way < build.ways; way++)
      if (node.way_mask[way]) emit_way(node.row, way, node.ways[way]);
  endfunction

  // Gives back the level entries and ways below a node that no lookup reaches any more
  function void release_tree(jt_acl_tree_node node);
    if (node.kind == KIND_NODE) begin
      foreach (node.children[i]) release_tree(node.children[i]);
      blocks[node.depth].free_block(node.base, node.count);
    end else if (node.kind == KIND_LEAF) release_ways(node.row, node.way_mask | node.reserved);
  endfunction

  function void replace(jt_acl_tree_node old_node, jt_acl_tree_node new_node);
    new_node.parent = old_node.parent;
    new_node.slot = old_node.slot;
    if (old_node.parent == null) roots[old_node.index] = new_node;
    else old_node.parent.children[old_node.slot] = new_node;
  endfunction

  function jt_acl_edit begin_edit(string kind, int list);
    edit = new();
    edit.kind = kind;
    edit.list = list;
    edit.old_list = lists[list].copy();
    journal_kind.delete();
    journal_a.delete();
    journal_b.delete();
    journal_c.delete();
    return edit;
  endfunction

  function jt_acl_edit refuse(string reason);
    string key = {edit.kind, " (", reason, ")"};
    undo(0);
    if (refused.exists(key)) refused[key]++;
    else refused[key] = 1;
    failure = reason;
    edit = null;
    return null;
  endfunction

  // IDs freed by this edit become free for the next one
  function jt_acl_edit finish_edit();
    jt_acl_edit done = edit;
    foreach (id_held[i]) begin
      id_free.push_back(id_held[i]);
      recycled[int'(id_held[i]) % build.rule_ids] = 1;
    end
    id_held.delete();
    done.new_list = lists[done.list].copy();
    if (image.fault != "") begin
      error($sformatf("%s edit of list %0d: %s", done.kind, done.list, image.fault));
      image.fault = "";
    end
    edit = null;
    return done;
  endfunction

  function void count_ids(jt_acl_rule_list earlier, jt_acl_rule_list later);
    foreach (later.rules[i])
    if (earlier.find(later.rules[i].rule_id) < 0) begin
      if (id_users.exists(later.rules[i].rule_id)) id_users[later.rules[i].rule_id]++;
      else id_users[later.rules[i].rule_id] = 1;
    end
    foreach (earlier.rules[i])
    if (later.find(earlier.rules[i].rule_id) < 0) begin
      bit [12:0] id = earlier.rules[i].rule_id;
      id_users[id]--;
      if (id_users[id] == 0) begin
        id_users.delete(id);
        id_held.push_back(id);
      end
    end
  endfunction

  function void emit_new_results(jt_acl_rule_list earlier, jt_acl_rule_list later);
    foreach (later.rules[i]) begin
      bit [12:0] id = later.rules[i].rule_id;
      if (earlier.find(id) >= 0) continue;
      if (id_users.exists(id) && id_users[id] > 0) continue;
      emit_result(id, later.actions[i]);
    end
  endfunction

  // POOL
  // The rules of one edit in rank order, so that a lower position is a better rule.
  function void make_pool(jt_acl_rule_list first, jt_acl_rule_list second);
    pool.delete();
    pool_of.delete();
    pool_care_mask.delete();
    pool_care_value.delete();
    foreach (first.rules[i]) pool.push_back(first.rules[i]);
    if (second != null)
      foreach (second.rules[i])
      if (first.find(second.rules[i].rule_id) < 0) pool.push_back(second.rules[i]);
    pool.sort(rule) with ({rule.rule_priority, rule.rule_id});
    foreach (pool[i]) begin
      pool_of[pool[i].rule_id] = i;
      pool_care_mask.push_back(jt_acl_region::care_mask(pool[i]));
      pool_care_value.push_back(jt_acl_region::care_value(pool[i]));
    end
  endfunction

  function void pool_positions(jt_acl_rule_list rules, bit spilled[bit [12:0]],
                              output int positions[$]);
    positions.delete();
    foreach (rules.rules[i])
    if (!spilled.exists(rules.rules[i].rule_id))
      positions.push_back(pool_of[rules.rules[i].rule_id]);
    positions.sort();
  endfunction

  // Rules of the set that some key of the region matches, less those a better kept rule covers
  // there; large sets are only filtered
  function void prune(bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value, int candidates[$],
                      output int kept[$]);
    kept.delete();
    foreach (candidates[i]) begin
      tb_rule_t rule = pool[candidates[i]];
      bit covered = 0;
      if (!jt_acl_region::meets(rule, mask, value)) continue;
      if (candidates.size() <= prune_limit)
        foreach (kept[k])
        if (jt_acl_region::covers(pool[kept[k]], rule, mask, value)) begin
          covered = 1;
          break;
        end
      if (!covered) kept.push_back(candidates[i]);
    end
  endfunction

  static function void merge(int first[$], int second[$], output int merged[$]);
    int i = 0;
    int j = 0;
    merged.delete();
    while (i < first.size() || j < second.size()) begin
      if (j >= second.size() || (i < first.size() && first[i] < second[j]))
        merged.push_back(first[i++]);
      else if (i >= first.size() || second[j] < first[i]) merged.push_back(second[j++]);
      else begin
        merged.push_back(first[i++]);
        j++;
      end
    end
  endfunction

  static function void minus(int first[$], int second[$], output int difference[$]);
    difference.delete();
    foreach (first[i]) begin
      bit found = 0;
      foreach (second[j])
      if (second[j] == first[i]) begin
        found = 1;
        break;
      end
      if (!found) difference.push_back(first[i]);
    end
  endfunction

  // CUT BITS
  // The bits of a node are chosen as a set, by the same cost as the greedy order below: twice
  // the largest child plus the copies. The greedy order gives the first set, and then each bit
  // is swapped for any other that lowers the cost without a larger largest child. This undoes
  // bits that the order took early and that the bits after them made a poor fit.
  function void choose_bits(bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value, int members[$],
                            int depth, output int chosen[$]);
    int candidates[$];
    int total;
    int largest;
    int best;
    int best_largest;
    greedy_bits(mask, value, members, depth, chosen);
    if (chosen.size() == 0) return;
    for (int position = 0; position < KEY_BITS; position++)
      if (!mask[position]) candidates.push_back(position);
    spread_bits(mask, value, members, chosen, total, best_largest);
    best = 2 * best_largest + total;
    for (int round = 0; round < refine_rounds; round++) begin
      bit improved = 0;
      foreach (chosen[i])
      foreach (candidates[c])
      if (!(candidates[c] inside {chosen})) begin
        int trial[$] = chosen;
        trial[i] = candidates[c];
        spread_bits(mask, value, members, trial, total, largest);
        if (2 * largest + total < best && largest <= best_largest) begin
          chosen = trial;
          best = 2 * largest + total;
          best_largest = largest;
          improved = 1;
          bits_replaced++;
        end
      end
      if (!improved) break;
    end
  endfunction

  // Rules in each child of a node cut at a set of bits, as copies in all and the largest child
  function void spread_bits(bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value, int members[$],
                            int bits[$], output int total, output int largest);
    int sizes[] = new[1 << bits.size()];
    total = 0;
    largest = 0;
    foreach (members[m]) begin
      int rule = members[m];
      int fixed = 0;
      int free = 0;
      int source_ports[$];
      int destination_ports[$];

      // ADDRESS AND PROTOCOL BITS
      foreach (bits[i])
      if (bits[i] < 64 || bits[i] >= 96) begin
        if (!pool_care_mask[rule][bits[i]]) free |= 1 << i;
        else if (pool_care_value[rule][bits[i]]) fixed |= 1 << i;
      end

      // EVERY SUBSET OF THE FREE BITS WITH EVERY PORT PATTERN
      port_patterns(pool[rule].src_port_low, pool[rule].src_port_high, 64, mask, value, bits,
                    source_ports);
      port_patterns(pool[rule].dst_port_low, pool[rule].dst_port_high, 80, mask, value, bits,
                    destination_ports);
      for (int subset = free;; subset = (subset - 1) & free) begin
        foreach (source_ports[a])
        foreach (destination_ports[b]) sizes[fixed|subset|source_ports[a]|destination_ports[b]]++;
        if (subset == 0) break;
      end
    end
    foreach (sizes[c]) begin
      total += sizes[c];
      if (sizes[c] > largest) largest = sizes[c];
    end
  endfunction

  // The child index bits that a port range can take at the cut bits of one port field: a range
  // meets a child where some port in it has the child's bits.
  static function void port_patterns(bit [15:0] low, bit [15:0] high, int offset,
                                     bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value,
                                     int bits[$], output int patterns[$]);
    int slots[$];
    patterns.delete();
    foreach (bits[i]) if (bits[i] >= offset && bits[i] < offset + 16) slots.push_back(i);
    for (int pattern = 0; pattern < (1 << slots.size()); pattern++) begin
      bit [15:0] field_mask = mask[offset+:16];
      bit [15:0] field_value = value[offset+:16];
      int child = 0;
      foreach (slots[j]) begin
        field_mask[bits[slots[j]]-offset] = 1'b1;
        field_value[bits[slots[j]]-offset] = pattern[j];
        if (pattern[j]) child |= 1 << slots[j];
      end
      if (jt_acl_region::first_in_range(low, high, field_mask, field_value) >= 0)
        patterns.push_back(child);
    end
  endfunction

  // GREEDY ORDER
  // Each bit taken is the one with the least cost, twice its largest child plus the copies it
  // makes, so that a bit that halves the rules beats one that copies them all. It stops once
  // every child fits, or when no bit shrinks the largest child or the overflow.
  function void greedy_bits(bit [KEY_BITS-1:0] mask, bit [KEY_BITS-1:0] value, int members[$],
                            int depth, output int chosen[$]);
    int max_bits = 8;
    int pair_rule[$];
    int pair_group[$];
    bit [KEY_BITS-1:0] group_mask[$];
    bit [KEY_BITS-1:0] group_value[$];
    int largest_block = sizing ? 8 : blocks[depth].largest_free();
    int needed = 0;
    chosen.delete();
    while ((build.ways << needed) < members.size()) needed++;
    if (depth + 1 < build.levels && needed + 1 < max_bits) max_bits = needed + 1;
    if (depth + 1 < build.levels && upper_bits < max_bits) max_bits = upper_bits;
    if (largest_block < max_bits) max_bits = largest_block;
    foreach (members[i]) begin
      pair_rule.push_back(members[i]);
      pair_group.push_back(0);
    end
    group_mask.push_back(mask);
    group_value.push_back(value);

    while (chosen.size() < max_bits) begin
      int groups = group_mask.size();
      int sizes[] = new[groups];
      int current_max = 0;
      int current_excess = 0;
      int best_bit = -1;
      int best_excess = 0;
      int best_max = 0;
      int best_total = 0;
      foreach (pair_group[k]) sizes[pair_group[k]]++;
      foreach (sizes[g]) begin
        if (sizes[g] > current_max) current_max = sizes[g];
        if (sizes[g] > build.ways) current_excess += sizes[g] - build.ways;
      end
      if (current_max <= build.ways) break;

      for (int candidate = 0; candidate < KEY_BITS; candidate++) begin
        int zeros[] = new[groups];
        int ones[] = new[groups];
        int excess = 0;
        int largest = 0;
        int total = 0;
        bit port = candidate >= 64 && candidate < 96;
        if (mask[candidate] || candidate inside {chosen}) continue;
        foreach (pair_rule[k]) begin
          int rule = pair_rule[k];
          int g = pair_group[k];
          bit meets_zero;
          bit meets_one;
          if (port)
            split_port(pool[rule], candidate, group_mask[g], group_value[g], meets_zero,
                       meets_one);
          else begin
            meets_zero = !pool_care_mask[rule][candidate] || !pool_care_value[rule][candidate];
            meets_one = !pool_care_mask[rule][candidate] || pool_care_value[rule][candidate];
          end
          zeros[g] += meets_zero;
          ones[g] += meets_one;
        end
        for (int g = 0; g < groups; g++) begin
          if (zeros[g] > build.ways) excess += zeros[g] - build.ways;
          if (ones[g] > build.ways) excess += ones[g] - build.ways;
          if (zeros[g] > largest) largest = zeros[g];
          if (ones[g] > largest) largest = ones[g];
          total += zeros[g] + ones[g];
        end
        if (largest >= current_max && excess >= current_excess) continue;
        if (best_bit < 0 || 2 * largest + total < 2 * best_max + best_total ||
            (2 * largest + total == 2 * best_max + best_total && excess < best_excess)) begin
          best_bit = candidate;
          best_excess = excess;
          best_max = largest;
          best_total = total;
        end
      end
      if (best_bit < 0) break;

      // SPLIT THE GROUPS
      begin
        int next_rule[$];
        int next_group[$];
        bit [KEY_BITS-1:0] next_mask[$];
        bit [KEY_BITS-1:0] next_value[$];
        foreach (pair_rule[k]) begin
          int rule = pair_rule[k];
          int g = pair_group[k];
          bit meets_zero;
          bit meets_one;
          if (best_bit >= 64 && best_bit < 96)
            split_port(pool[rule], best_bit, group_mask[g], group_value[g], meets_zero, meets_one);
          else begin
            meets_zero = !pool_care_mask[rule][best_bit] || !pool_care_value[rule][best_bit];
            meets_one = !pool_care_mask[rule][best_bit] || pool_care_value[rule][best_bit];
          end
          if (meets_zero) begin
            next_rule.push_back(rule);
            next_group.push_back(2 * g);
          end
          if (meets_one) begin
            next_rule.push_back(rule);
            next_group.push_back(2 * g + 1);
          end
        end
        foreach (group_mask[g]) begin
          bit [KEY_BITS-1:0] one_hot = '0;
          one_hot[best_bit] = 1;
          next_mask.push_back(group_mask[g] | one_hot);
          next_value.push_back(group_value[g] & ~one_hot);
          next_mask.push_back(group_mask[g] | one_hot);
          next_value.push_back(group_value[g] | one_hot);
        end
        pair_rule = next_rule;
        pair_group = next_group;
        group_mask = next_mask;
        group_value = next_value;
        chosen.push_back(best_bit);
      end
    end
  endfunction

  static function void split_port(tb_rule_t rule, int position, bit [KEY_BITS-1:0] mask,
                                  bit [KEY_BITS-1:0] value, output bit meets_zero,
                                  output bit meets_one);
    bit source = position < 80;
    int offset = source ? 64 : 80;
    bit [15:0] field_mask = mask[offset+:16];
    bit [15:0] field_value = value[offset+:16];
    bit [15:0] low = source ? rule.src_port_low : rule.dst_port_low;
    bit [15:0] high = source ? rule.src_port_high : rule.dst_port_high;
    bit [15:0] one_hot = 16'h1 << (position - offset);
    meets_zero = jt_acl_region::first_in_range(low, high, field_mask | one_hot,
                                               field_value & ~one_hot) >= 0;
    meets_one = jt_acl_region::first_in_range(low, high, field_mask | one_hot,
                                              field_value | one_hot) >= 0;
  endfunction

  // BUILD
  // A subtree for a region where no lookup reaches yet. The rules of fill are placed, and each
  // leaf keeps spare ways for the rules of extra that it will take in later.
  function jt_acl_tree_node build_tree(int depth, int index, bit [KEY_BITS-1:0] mask,
                                       bit [KEY_BITS-1:0] value, int fill[$], int extra[$]);
    jt_acl_tree_node node = new(depth, index, mask, value);
    int placed[$];
    int later[$];
    int both[$];
    int chosen[$];
    int base;

    prune(mask, value, fill, placed);
    prune(mask, value, extra, later);
    merge(placed, later, both);
    node.planned_old = placed;
    node.planned_new = later;
    if (both.size() == 0) return node;

    // LEAF
    // A sizing build makes a leaf of whatever it cannot cut, so that every rule is counted.
    if (both.size() <= build.ways || (sizing && depth >= build.levels)) begin
      bit [7:0] taken;
      node.row = alloc_ways(both.size(), taken);
      if (node.row < 0) begin
        failure = "bucket rows";
        return null;
      end
      if (sizing) begin
        foreach (both[i]) copies_of[both[i]]++;
        return node;
      end
      node.kind = KIND_LEAF;
      foreach (placed[i])
      for (int way = 0; way < build.ways; way++)
      if (taken[way]) begin
        node.ways[way] = pool[placed[i]];
        node.way_mask[way] = 1;
        taken[way] = 0;
        break;
      end
      node.reserved = taken;
      return node;
    end

    // NODE
    if (depth >= build.levels) begin
      int fresh[$];
      failure = "tree depth";
      failure_ids.delete();
      minus(later, placed, fresh);
      if (fresh.size() == 0) fresh = both;
      foreach (fresh[i]) failure_ids.push_back(pool[fresh[i]].rule_id);
      return null;
    end
    choose_bits(mask, value, both, depth, chosen);
    while (chosen.size() > 0) begin
      base = alloc_block(depth, chosen.size());
      if (base >= 0) break;
      void'(chosen.pop_back());
    end
    if (chosen.size() == 0 && sizing) begin
      foreach (both[i]) copies_of[both[i]]++;
      return node;
    end
    if (chosen.size() == 0) begin
      failure = blocks[depth].largest_free() < 1 ? "level entries" : "no cut bit";
      failure_ids.delete();
      foreach (both[i]) failure_ids.push_back(pool[both[i]].rule_id);
      return null;
    end
    node.kind = KIND_NODE;
    node.count = chosen.size();
    foreach (chosen[i]) node.positions[i] = chosen[i];
    node.base = base;
    for (int child = 0; child < (1 << node.count); child++) begin
      bit [KEY_BITS-1:0] child_mask = mask;
      bit [KEY_BITS-1:0] child_value = value;
      int child_fill[$];
      int child_extra[$];
      jt_acl_tree_node built;
      foreach (chosen[i]) begin
        child_mask[chosen[i]] = 1;
        child_value[chosen[i]] = child[i];
      end
      foreach (placed[i])
      if (jt_acl_region::meets(pool[placed[i]], child_mask, child_value))
        child_fill.push_back(placed[i]);
      foreach (later[i])
      if (jt_acl_region::meets(pool[later[i]], child_mask, child_value))
        child_extra.push_back(later[i]);
      built = build_tree(depth + 1, base + child, child_mask, child_value, child_fill, child_extra);
      if (built == null) return null;
      built.parent = node;
      built.slot = child;
      node.children.push_back(built);
    end
    return node;
  endfunction

  function void collect_leaves(jt_acl_tree_node node, ref jt_acl_tree_node leaves[$]);
    if (node.kind == KIND_NODE) foreach (node.children[i]) collect_leaves(node.children[i], leaves);
    else leaves.push_back(node);
  endfunction

  function int spill_count(int list);
    return $countones(spill_masks[list]);
  endfunction

  function void spilled_ids(int list, output bit spilled[bit [12:0]]);
    spilled.delete();
    for (int entry = 0; entry < build.spill_entries; entry++)
    if (spill_masks[list][entry]) spilled[spill_rules[entry].rule_id] = 1;
  endfunction

  // The tree could not take the rules in failure_ids
  function bit overflow();
    return failure == "tree depth" || failure == "no cut bit";
  endfunction

  function void clear_plans(jt_acl_tree_node node);
    node.reserved = 0;
    node.next_row = -1;
    foreach (node.children[i]) clear_plans(node.children[i]);
  endfunction

  function bit wants_spill(tb_rule_t rule);
    return jt_acl_region::specificity(rule) < spill_specificity;
  endfunction

  // INCREMENTAL EDIT
  // Plans the adds and removes that turn the list into target in place, with a cut for every
  // leaf that must move to a fuller row or split, then writes them in order.
  function bit plan_incremental(int list, jt_acl_rule_list target, bit spilled[bit [12:0]]);
    jt_acl_rule_list old_list = lists[list];
    bit old_spilled[bit [12:0]];
    int old_tree[$];
    int new_tree[$];
    int changed[$];
    jt_acl_tree_node leaves[$];
    jt_acl_tree_node planned[$];

    cut_old.delete();
    cut_new.delete();
    adds.delete();
    removes.delete();
    clear_plans(roots[list]);
    spilled_ids(list, old_spilled);
    make_pool(old_list, target);
    pool_positions(old_list, old_spilled, old_tree);
    pool_positions(target, spilled, new_tree);
    begin
      int only_old[$];
      int only_new[$];
      minus(old_tree, new_tree, only_old);
      minus(new_tree, old_tree, only_new);
      merge(only_old, only_new, changed);
    end

    // SPILL
    foreach (spilled[id])
    if (!old_spilled.exists(id)) begin
      jt_acl_op op = new();
      op.in_spill = 1;
      op.rule = pool[pool_of[id]];
      op.rank = rank_of(op.rule);
      if (spill_of.exists(id)) op.entry = spill_of[id];
      else begin
        op.entry = alloc_spill();
        op.write_entry = 1;
        if (op.entry < 0) begin
          failure = "spill entries";
          return 0;
        end
      end
      adds.push_back(op);
    end
    foreach (old_spilled[id])
    if (!spilled.exists(id)) begin
      jt_acl_op op = new();
      op.in_spill = 1;
      op.rule = pool[pool_of[id]];
      op.rank = rank_of(op.rule);
      op.entry = spill_of[id];
      removes.push_back(op);
    end

    // LEAVES
    collect_leaves(roots[list], leaves);
    foreach (leaves[n]) begin
      jt_acl_tree_node leaf = leaves[n];
      int old_set[$];
      int new_set[$];
      int both[$];
      int fresh[$];
      int touching[$];
      bit touched = 0;
      foreach (changed[i])
      if (jt_acl_region::meets(pool[changed[i]], leaf.region_mask, leaf.region_value)) begin
        touched = 1;
        break;
      end
      if (!touched) continue;
      for (int way = 0; way < build.ways; way++)
      if (leaf.way_mask[way]) old_set.push_back(pool_of[leaf.ways[way].rule_id]);
      old_set.sort();
      foreach (new_tree[i])
      if (jt_acl_region::meets(pool[new_tree[i]], leaf.region_mask, leaf.region_value))
        touching.push_back(new_tree[i]);
      prune(leaf.region_mask, leaf.region_value, touching, new_set);
      merge(old_set, new_set, both);
      minus(new_set, old_set, fresh);
      leaf.planned_old = old_set;
      leaf.planned_new = new_set;

      if (both.size() <= build.ways) begin
        if (fresh.size() == 0) planned.push_back(leaf);
        else if (leaf.row >= 0 && $countones(row_free[leaf.row]) >= fresh.size()) begin
          leaf.reserved = take_ways(leaf.row, fresh.size());
          planned.push_back(leaf);
        end else if (old_set.size() == 0) begin
          bit [7:0] taken;
          leaf.next_row = alloc_ways(fresh.size(), taken);
          if (leaf.next_row < 0) begin
            failure = "bucket rows";
            return 0;
          end
          leaf.reserved = taken;
          planned.push_back(leaf);
        end else begin
          // Relocation: the old rules go to a row with room for the new ones
          jt_acl_tree_node moved = new(leaf.depth, leaf.index, leaf.region_mask, leaf.region_value);
          bit [7:0] taken;
          moved.row = alloc_ways(both.size(), taken);
          if (moved.row < 0) begin
            failure = "bucket rows";
            return 0;
          end
          moved.kind = KIND_LEAF;
          foreach (old_set[i])
          for (int way = 0; way < build.ways; way++)
          if (taken[way]) begin
            moved.ways[way] = pool[old_set[i]];
            moved.way_mask[way] = 1;
            taken[way] = 0;
            break;
          end
          moved.reserved = taken;
          moved.planned_old = old_set;
          moved.planned_new = new_set;
          cut_old.push_back(leaf);
          cut_new.push_back(moved);
          planned.push_back(moved);
        end
      end else begin
        // Split: a subtree over the leaf's region holds the old rules and room for the new
        jt_acl_tree_node built;
        if (leaf.depth >= build.levels) begin
          failure = "tree depth";
          failure_ids.delete();
          foreach (fresh[i]) failure_ids.push_back(pool[fresh[i]].rule_id);
          return 0;
        end
        built = build_tree(leaf.depth, leaf.index, leaf.region_mask, leaf.region_value, old_set,
                           new_set);
        if (built == null) return 0;
        cut_old.push_back(leaf);
        cut_new.push_back(built);
        collect_leaves(built, planned);
      end
    end

    // LEAF ADDS AND REMOVES
    foreach (planned[n]) begin
      jt_acl_tree_node leaf = planned[n];
      int fresh[$];
      int stale[$];
      minus(leaf.planned_new, leaf.planned_old, fresh);
      minus(leaf.planned_old, leaf.planned_new, stale);
      if ($countones(leaf.reserved) != fresh.size())
        error($sformatf("list %0d leaf at level %0d entry %0d: %0d ways kept for %0d adds", list,
                        leaf.depth, leaf.index, $countones(leaf.reserved), fresh.size()));
      foreach (fresh[i]) begin
        jt_acl_op op = new();
        op.leaf = leaf;
        op.rule = pool[fresh[i]];
        op.rank = rank_of(op.rule);
        adds.push_back(op);
      end
      foreach (stale[i]) begin
        jt_acl_op op = new();
        op.leaf = leaf;
        op.rule = pool[stale[i]];
        op.rank = rank_of(op.rule);
        removes.push_back(op);
      end
    end
    return 1;
  endfunction

  function void write_incremental(int list, jt_acl_rule_list target);
    emit_new_results(lists[list], target);

    // CUTS
    foreach (cut_old[i]) begin
      emit_subtree(cut_new[i]);
      replace(cut_old[i], cut_new[i]);
      emit_entry(cut_new[i]);
      release_ways(cut_old[i].row, cut_old[i].way_mask | cut_old[i].reserved);
      if (cut_new[i].kind == KIND_NODE) splits++;
      else relocations++;
    end

    // ADDS, BEST FIRST
    adds.sort(op) with (op.rank);
    foreach (adds[i]) begin
      jt_acl_op op = adds[i];
      if (op.in_spill) begin
        if (op.write_entry) begin
          emit_spill(op.entry, op.rule);
          spill_rules[op.entry] = op.rule;
          spill_of[op.rule.rule_id] = op.entry;
        end
        spill_users[op.entry]++;
        spill_masks[list][op.entry] = 1;
        emit_root(list);
      end else begin
        jt_acl_tree_node leaf = op.leaf;
        int way = 0;
        while (!leaf.reserved[way]) way++;
        leaf.reserved[way] = 0;
        if (leaf.next_row >= 0) begin
          leaf.row = leaf.next_row;
          leaf.next_row = -1;
        end
        emit_way(leaf.row, way, op.rule);
        leaf.ways[way] = op.rule;
        leaf.way_mask[way] = 1;
        leaf.kind = KIND_LEAF;
        emit_entry(leaf);
      end
    end

    // REMOVES, WORST FIRST
    removes.rsort(op) with (op.rank);
    foreach (removes[i]) begin
      jt_acl_op op = removes[i];
      if (op.in_spill) begin
        spill_masks[list][op.entry] = 0;
        emit_root(list);
        release_spill(op.entry);
      end else begin
        jt_acl_tree_node leaf = op.leaf;
        int way = -1;
        for (int w = 0; w < build.ways; w++)
        if (leaf.way_mask[w] && leaf.ways[w].rule_id == op.rule.rule_id) way = w;
        if (way < 0) begin
          error($sformatf("list %0d: rule ID %0d to remove is in no way of its leaf", list,
                          op.rule.rule_id));
          continue;
        end
        leaf.way_mask[way] = 0;
        emit_entry(leaf);
        release_ways(leaf.row, 8'h1 << way);
      end
    end

    count_ids(lists[list], target);
    lists[list] = target.copy();
  endfunction

  // A spill entry no list admits is invalidated and freed
  function void release_spill(int entry);
    tb_rule_t rule = spill_rules[entry];
    spill_users[entry]--;
    if (spill_users[entry] > 0) return;
    rule.valid = 0;
    emit_spill(entry, rule);
    spill_of.delete(spill_rules[entry].rule_id);
    spill_free.push_back(entry);
  endfunction

  // Runs an incremental edit, sending new rules the tree cannot hold to the spill, and falling
  // back to a whole-list swap where that fails too
  function jt_acl_edit incremental(int list, jt_acl_rule_list target, bit spilled[bit [12:0]],
                                   bit may_swap = 1);
    int mark = journal_kind.size();
    repeat (build.spill_entries + 1) begin
      int pick = -1;
      undo(mark);
      if (plan_incremental(list, target, spilled)) begin
        write_incremental(list, target);
        if (edit.commands.size() == 0 && target.same(edit.old_list)) return refuse("no change");
        return finish_edit();
      end
      clear_plans(roots[list]);
      if (!overflow() || spilled.size() >= spill_quota) break;
      foreach (failure_ids[i]) begin
        int position = target.find(failure_ids[i]);
        if (position < 0 || spilled.exists(failure_ids[i]) || lists[list].find(failure_ids[i]) >= 0)
          continue;
        if (pick < 0 || jt_acl_region::specificity(target.rules[position]) <
            jt_acl_region::specificity(target.rules[pick]))
          pick = position;
      end
      if (pick < 0) break;
      spilled[target.rules[pick].rule_id] = 1;
    end
    undo(mark);
    clear_plans(roots[list]);
    if (!may_swap) return refuse(failure);
    fallbacks++;
    return swap_core(list, target);
  endfunction

  // WHOLE-LIST SWAP
  // The new tree, rows and spill entries are written where no lookup reaches, and one root
  // write makes them live; what only the old list used is freed after it.
  function jt_acl_edit swap_core(int list, jt_acl_rule_list target);
    bit spilled[bit [12:0]];
    bit kept[bit [12:0]];
    jt_acl_tree_node built;
    bit [31:0] new_mask;
    bit [31:0] old_mask = spill_masks[list];
    jt_acl_tree_node old_root = roots[list];
    int mark = journal_kind.size();
    int ordered[$];
    int planned_entry[bit [12:0]];
    int room;

    // SPILL CHOICE
    // Spill rules the list keeps stay there. The rest of the quota, as far as free entries
    // allow, goes to wildcard-heavy rules and to rules that a tree with room everywhere copies
    // often, the most copied first and the least specific first among equals.
    spilled_ids(list, kept);
    foreach (target.rules[i])
    if (kept.exists(target.rules[i].rule_id)) spilled[target.rules[i].rule_id] = 1;
    room = spilled.size() + spill_free.size();
    if (room > spill_quota) room = spill_quota;
    if (spilled.size() < room) begin
      int tree[$];
      int none[$];
      make_pool(target, null);
      pool_positions(target, spilled, tree);
      sizing = 1;
      copies_of.delete();
      void'(build_tree(0, list, '0, '0, tree, none));
      sizing = 0;
      foreach (tree[i])
      if ((copies_of.exists(tree[i]) && copies_of[tree[i]] >= copied_spill) ||
          wants_spill(pool[tree[i]]))
        ordered.push_back(tree[i]);
      foreach (ordered[i]) if (!copies_of.exists(ordered[i])) copies_of[ordered[i]] = 0;
      ordered.sort(position) with (jt_acl_region::specificity(pool[position]));
      ordered.rsort(position) with (copies_of[position]);
      foreach (ordered[i]) begin
        if (spilled.size() >= room) break;
        spilled[pool[ordered[i]].rule_id] = 1;
      end
    end

    repeat (spill_quota + 1) begin
      int tree[$];
      int none[$];
      int pick = -1;
      undo(mark);
      new_mask = 0;
      failure = "";
      planned_entry.delete();
      foreach (spilled[id]) begin
        int entry = spill_of.exists(id) ? spill_of[id] : alloc_spill();
        if (entry < 0) begin
          failure = "spill entries";
          break;
        end
        planned_entry[id] = entry;
        new_mask[entry] = 1;
      end
      if (failure != "") break;
      make_pool(target, null);
      pool_positions(target, spilled, tree);
      built = build_tree(0, list, '0, '0, tree, none);
      if (built != null) break;
      if (!overflow() || spilled.size() >= room) break;
      foreach (failure_ids[i]) begin
        int position = target.find(failure_ids[i]);
        if (position < 0 || spilled.exists(failure_ids[i])) continue;
        if (pick < 0 || jt_acl_region::specificity(target.rules[position]) <
            jt_acl_region::specificity(target.rules[pick]))
          pick = position;
      end
      if (pick < 0) break;
      spilled[target.rules[pick].rule_id] = 1;
    end
    if (built == null) return refuse(failure);

    // WRITES
    emit_new_results(lists[list], target);
    foreach (spilled[id])
    if (!spill_of.exists(id)) begin
      int entry = planned_entry[id];
      spill_rules[entry] = target.rules[target.find(id)];
      spill_of[id] = entry;
      emit_spill(entry, spill_rules[entry]);
    end
    emit_subtree(built);
    for (int e = 0; e < build.spill_entries; e++) if (new_mask[e]) spill_users[e]++;
    roots[list] = built;
    spill_masks[list] = new_mask;
    count_ids(lists[list], target);
    lists[list] = target.copy();
    edit.cut = edit.commands.size();
    emit_root(list);
    for (int e = 0; e < build.spill_entries; e++) if (old_mask[e]) release_spill(e);
    release_tree(old_root);
    return finish_edit();
  endfunction

  // EDITS
  function jt_acl_edit load_list(int list, tb_rule_t rules[$], bit [15:0] actions[$],
                                 bit [15:0] default_result, string kind = "load");
    jt_acl_rule_list target = new();
    void'(begin_edit(kind, list));
    target.enabled = 1;
    target.default_result = default_result;
    foreach (rules[i]) begin
      tb_rule_t rule = rules[i];
      int position = lists[list].find(rule.rule_id);
      bit [15:0] action = actions[i];
      if (rule.rule_id == 0 || position < 0 ||
          !jt_acl_region::same_rule(lists[list].rules[position], rule)) begin
        int id = alloc_id();
        if (id < 0) return refuse("rule IDs");
        rule.rule_id = 13'(id);
        edit.focus.push_back(rule);
      end else action = lists[list].actions[position];
      target.insert(rule, action);
    end
    foreach (lists[list].rules[i])
    if (target.find(lists[list].rules[i].rule_id) < 0) edit.focus.push_back(lists[list].rules[i]);
    return swap_core(list, target);
  endfunction

  function jt_acl_edit replace_rules(int list, bit [12:0] removed[$], tb_rule_t rules[$],
                                     bit [15:0] actions[$], string kind = "replace");
    jt_acl_rule_list target = lists[list].copy();
    bit spilled[bit [12:0]];
    void'(begin_edit(kind, list));
    spilled_ids(list, spilled);
    foreach (removed[i]) begin
      int position = target.find(removed[i]);
      if (position < 0) return refuse("no such rule");
      edit.focus.push_back(target.rules[position]);
      target.remove(removed[i]);
      if (spilled.exists(removed[i])) spilled.delete(removed[i]);
    end
    foreach (rules[i]) begin
      tb_rule_t rule = rules[i];
      int id = alloc_id();
      if (id < 0) return refuse("rule IDs");
      rule.rule_id = 13'(id);
      target.insert(rule, actions[i]);
      edit.focus.push_back(rule);
      if (wants_spill(rule) && spilled.size() < spill_quota && spill_free.size() > 0)
        spilled[rule.rule_id] = 1;
    end
    return incremental(list, target, spilled);
  endfunction

  function jt_acl_edit add_rules(int list, tb_rule_t rules[$], bit [15:0] actions[$]);
    bit [12:0] none[$];
    return replace_rules(list, none, rules, actions, "add");
  endfunction

  function jt_acl_edit delete_rules(int list, bit [12:0] removed[$]);
    tb_rule_t none[$];
    bit [15:0] no_actions[$];
    return replace_rules(list, removed, none, no_actions, "delete");
  endfunction

  // New match fields go in under a new ID at the old priority
  function jt_acl_edit change_fields(int list, bit [12:0] rule_id, tb_rule_t fields);
    int position = lists[list].find(rule_id);
    bit [12:0] removed[$];
    tb_rule_t rules[$];
    bit [15:0] actions[$];
    if (position < 0) return null;
    fields.rule_priority = lists[list].rules[position].rule_priority;
    removed.push_back(rule_id);
    rules.push_back(fields);
    actions.push_back(lists[list].actions[position]);
    return replace_rules(list, removed, rules, actions, "fields");
  endfunction

  // One result write; a rule that other lists share keeps its action
  function jt_acl_edit change_action(int list, bit [12:0] rule_id, bit [15:0] action);
    int position = lists[list].find(rule_id);
    void'(begin_edit("action", list));
    if (position < 0) return refuse("no such rule");
    if (id_users[rule_id] > 1) return refuse("shared rule");
    edit.focus.push_back(lists[list].rules[position]);
    lists[list].actions[position] = action;
    edit.cut = 0;
    emit_result(rule_id, action);
    return finish_edit();
  endfunction

  function jt_acl_edit move_spill(int list, bit [12:0] rule_id, bit to_spill);
    jt_acl_rule_list target = lists[list].copy();
    bit spilled[bit [12:0]];
    int position = target.find(rule_id);
    void'(begin_edit(to_spill ? "to spill" : "from spill", list));
    if (position < 0) return refuse("no such rule");
    spilled_ids(list, spilled);
    if (spilled.exists(rule_id) == to_spill) return refuse("already there");
    if (to_spill && spill_count(list) >= spill_quota) return refuse("spill quota");
    if (!to_spill && id_users[rule_id] > 1) return refuse("shared rule");
    edit.focus.push_back(target.rules[position]);
    if (to_spill) spilled[rule_id] = 1;
    else spilled.delete(rule_id);
    return incremental(list, target, spilled, 0);
  endfunction

  // A spill rule of another list joins this one under its own ID
  function jt_acl_edit share_rule(int list, int from_list, bit [12:0] rule_id);
    jt_acl_rule_list target = lists[list].copy();
    bit spilled[bit [12:0]];
    int position = lists[from_list].find(rule_id);
    void'(begin_edit("share", list));
    if (position < 0 || !spill_of.exists(rule_id)) return refuse("no such spill rule");
    if (target.find(rule_id) >= 0) return refuse("already in the list");
    if (spill_count(list) >= spill_quota) return refuse("spill quota");
    spilled_ids(list, spilled);
    spilled[rule_id] = 1;
    target.insert(lists[from_list].rules[position], lists[from_list].actions[position]);
    edit.focus.push_back(lists[from_list].rules[position]);
    return incremental(list, target, spilled);
  endfunction

  function jt_acl_edit set_enable(int list, bit enable);
    void'(begin_edit(enable ? "enable" : "disable", list));
    lists[list].enabled = enable;
    edit.cut = 0;
    emit_root(list);
    return finish_edit();
  endfunction

  // SELF-CHECKS
  // The image walk against the list as firmware means it
  function int check_keys(int list, tb_key_t keys[$], bit [15:0] global_default,
                          jt_acl_rule_list expected = null);
    int mismatches = 0;
    if (expected == null) expected = lists[list];
    foreach (keys[i]) begin
      tb_key_t key = keys[i];
      tb_result_t seen;
      tb_result_t wanted;
      key.list = 8'(list);
      seen = image.lookup(key, global_default);
      wanted = expected.expect_result(key, global_default);
      if (image.fault != "") begin
        error($sformatf("image walk of %s: %s", jt_acl_rule_model::show_key(key), image.fault));
        image.fault = "";
        mismatches++;
      end else if (!jt_acl_rule_model::same_result(seen, wanted)) begin
        mismatches++;
        error($sformatf("image walk of %s gives %s, the list %s",
                        jt_acl_rule_model::show_key(key), jt_acl_rule_model::show(seen),
                        jt_acl_rule_model::show(wanted)));
      end
    end
    return mismatches;
  endfunction

  // The visible-set invariant for every key of the list, from the image alone: every visible
  // rule is a rule of the list, and every tree rule that some key of a leaf's region matches
  // is in the leaf's bucket or covered there by a better rule of the bucket.
  function int check_structure(int list);
    jt_acl_rule_list rules = lists[list];
    tb_root_t root = image.roots[list];
    bit in_spill[bit [12:0]];
    int tree[$];
    int faults = 0;

    if (root.enable != rules.enabled) begin
      error($sformatf("list %0d enable %0d in the image, %0d in the list", list, root.enable,
                      rules.enabled));
      faults++;
    end
    if (!rules.enabled) return faults;
    if (root.default_result != rules.default_result) begin
      error($sformatf("list %0d default result 0x%04h in the image", list, root.default_result));
      faults++;
    end
    for (int entry = 0; entry < build.spill_entries; entry++) begin
      tb_rule_t rule = image.spill[entry];
      int position;
      if (!root.spill_mask[entry]) continue;
      position = rules.find(rule.rule_id);
      if (!rule.valid || position < 0 ||
          !jt_acl_region::same_rule(rule, rules.rules[position])) begin
        error($sformatf("list %0d admits spill entry %0d, which holds no rule of the list", list,
                        entry));
        faults++;
      end else in_spill[rule.rule_id] = 1;
    end
    foreach (rules.rules[i]) begin
      bit [12:0] id = rules.rules[i].rule_id;
      if (!in_spill.exists(id)) tree.push_back(i);
      if (!image.result_written[id%build.rule_ids] ||
          image.results[id%build.rule_ids] != rules.actions[i]) begin
        error($sformatf("list %0d rule ID %0d: result word 0x%04h in the image, 0x%04h meant", list,
                        id, image.results[id%build.rule_ids], rules.actions[i]));
        faults++;
      end
    end
    faults += check_entry(list, unpack_node(root.node_word), 0, '0, '0, tree);
    return faults;
  endfunction

  function int check_entry(int list, tb_node_t node, int depth, bit [KEY_BITS-1:0] mask,
                           bit [KEY_BITS-1:0] value, int tree[$]);
    jt_acl_rule_list rules = lists[list];
    int faults = 0;
    tb_rule_t bucket[$];

    if (node.kind == KIND_NODE && depth < build.levels) begin
      int count = node.count > 8 ? 8 : int'(node.count);
      for (int child = 0; child < (1 << count); child++) begin
        bit [KEY_BITS-1:0] child_mask = mask;
        bit [KEY_BITS-1:0] child_value = value;
        bit reachable = 1;
        int address = (int'(node.base) + child) % build.level_size;
        int narrowed[$];
        for (int i = 0; i < count; i++) begin
          int position = int'(node.positions[i]);
          if (position >= KEY_BITS) begin
            if (child[i]) reachable = 0;
          end else if (child_mask[position] && child_value[position] != child[i]) reachable = 0;
          else begin
            child_mask[position] = 1;
            child_value[position] = child[i];
          end
        end
        if (!reachable) continue;
        if (!image.level_written[depth*build.level_size+address]) begin
          error($sformatf("list %0d reaches level %0d entry %0d, never written", list, depth + 1,
                          address));
          faults++;
          continue;
        end
        foreach (tree[i])
        if (jt_acl_region::meets(rules.rules[tree[i]], child_mask, child_value))
          narrowed.push_back(tree[i]);
        faults += check_entry(list, unpack_node(image.levels[depth*build.level_size+address]),
                              depth + 1, child_mask, child_value, narrowed);
      end
      return faults;
    end

    // BUCKET
    if (node.kind == KIND_LEAF) begin
      int row = int'(node.row) % build.rows;
      for (int way = 0; way < build.ways; way++) begin
        tb_rule_t rule = image.ways[row*build.ways+way];
        int position;
        if (!node.way_mask[way]) continue;
        if (!image.way_written[row*build.ways+way]) begin
          error($sformatf("list %0d admits way %0d of row %0d, never written", list, way, row));
          faults++;
          continue;
        end
        if (!rule.valid) continue;
        position = rules.find(rule.rule_id);
        if (position < 0 || !jt_acl_region::same_rule(rule, rules.rules[position])) begin
          error($sformatf("list %0d admits way %0d of row %0d with rule ID %0d, not a rule of the list",
                          list, way, row, rule.rule_id));
          faults++;
        end else bucket.push_back(rule);
      end
    end
    foreach (tree[i]) begin
      tb_rule_t rule = rules.rules[tree[i]];
      bit held = 0;
      foreach (bucket[b])
      if (bucket[b].rule_id == rule.rule_id ||
          (rule_better(bucket[b], rule) &&
           jt_acl_region::covers(bucket[b], rule, mask, value))) begin
        held = 1;
        break;
      end
      if (!held) begin
        error($sformatf("list %0d rule ID %0d is missing from the %s at level %0d under region %h/%h",
                        list, rule.rule_id, node.kind == KIND_LEAF ? "leaf" : "empty entry", depth,
                        value, mask));
        faults++;
      end
    end
    return faults;
  endfunction

  // FIGURES
  function void tree_positions(int list, output int positions[$]);
    jt_acl_tree_node pending[$];
    positions.delete();
    pending.push_back(roots[list]);
    while (pending.size() > 0) begin
      jt_acl_tree_node node = pending.pop_back();
      if (node.kind != KIND_NODE) continue;
      for (int i = 0; i < node.count; i++)
      if (!(node.positions[i] inside {positions})) positions.push_back(node.positions[i]);
      foreach (node.children[i]) pending.push_back(node.children[i]);
    end
  endfunction

  function void list_rows(int list, output int rows[$]);
    jt_acl_tree_node leaves[$];
    rows.delete();
    collect_leaves(roots[list], leaves);
    foreach (leaves[i])
    if (leaves[i].kind == KIND_LEAF && leaves[i].way_mask != 0 && !(leaves[i].row inside {rows}))
      rows.push_back(leaves[i].row);
  endfunction

  function void measure(int list, output int leaves, output int copies, output int depth);
    jt_acl_tree_node pending[$];
    leaves = 0;
    copies = 0;
    depth = 0;
    pending.push_back(roots[list]);
    while (pending.size() > 0) begin
      jt_acl_tree_node node = pending.pop_back();
      if (node.depth > depth) depth = node.depth;
      if (node.kind == KIND_NODE) foreach (node.children[i]) pending.push_back(node.children[i]);
      else if (node.kind == KIND_LEAF) begin
        leaves++;
        copies += $countones(node.way_mask);
      end
    end
  endfunction

  function int rows_in_use();
    int used = 0;
    foreach (row_free[row]) if (row_free[row] != 8'((1 << build.ways) - 1)) used++;
    return used;
  endfunction

  function int ways_in_use();
    int used = 0;
    foreach (row_free[row]) used += build.ways - $countones(row_free[row]);
    return used;
  endfunction
endclass
