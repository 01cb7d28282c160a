// Image of every table of the ACL lookup, with commands and lookups applied in slot order.

import jt_acl_tb_pkg::*;

// One table entry and which of its bits are known.
typedef struct {
  bit [ENTRY_BITS-1:0] value;
  bit [ENTRY_BITS-1:0] known;
} tb_entry_t;

// Where a lookup's result came from.
typedef enum int {
  WINNER_TREE    = 0,
  WINNER_SPILL   = 1,
  WINNER_DEFAULT = 2,  // the list's own default
  WINNER_GLOBAL  = 3,  // disabled list
  WINNER_RANGE   = 4   // out-of-range list, also the global default
} tb_winner_e;

// Expected result of one lookup and what the walk met on the way.
typedef struct {
  tb_result_t result;
  bit         uses_global;     // result word is the global default at delivery
  bit         decision_known;  // hit and rule ID
  bit         word_known;
  tb_winner_e winner;
  int         leaf_depth;      // level of the leaf, -1 without one
  int         kinds[5];        // current entry kind read at the root and each level, -1 unread
  int         counts[5];       // count field of each node met, -1 otherwise
  int         row_matches;     // matching ways of the leaf's row, -1 without a leaf
  bit         both_candidates;
  int         touched_tables[$];
  int         touched_indexes[$];
} tb_expected_t;

class jt_acl_table_model;
  tb_build_t build;

  // TABLES
  tb_entry_t root[int];
  bit enable[];
  tb_entry_t level[4][int];
  tb_entry_t bucket[int];
  tb_entry_t spill[];
  tb_entry_t result_table[int];

  longint unsigned lookups;
  longint unsigned unknown_lookups;
  longint unsigned commands;

  function new(tb_build_t build);
    this.build = build;
    enable = new[build.num_lists];
    spill = new[build.spill_entries];
    foreach (spill[entry]) begin
      spill[entry].value = '0;
      spill[entry].known = '0;
    end
    reset();
  endfunction

  // SIZES
  static function int entry_width(int unsigned target);
    case (target)
      TABLE_ROOT: return 123;
      1, 2, 3, 4: return 74;
      TABLE_BUCKET, TABLE_SPILL: return 238;
      TABLE_RESULT: return 16;
      default: return 0;
    endcase
  endfunction

  static function bit [ENTRY_BITS-1:0] width_mask(int unsigned target);
    bit [ENTRY_BITS-1:0] mask = '0;
    for (int i = 0; i < entry_width(target); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  static function int log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function int table_size(int unsigned target);
    case (target)
      TABLE_ROOT: return build.num_lists;
      1, 2, 3, 4: return (target <= build.levels) ? build.level_size : 0;
      TABLE_BUCKET: return build.rows * 8;
      TABLE_SPILL: return build.spill_entries;
      TABLE_RESULT: return build.rule_ids;
      default: return 0;
    endcase
  endfunction

  // Table code and index as the COMMAND register checks them.
  function bit command_legal(int unsigned target, int unsigned index);
    if (target > 7) return 0;
    if (target == TABLE_BUCKET) return (index >> 3) < build.rows && (index & 7) < build.ways;
    return index < table_size(target);
  endfunction

  // RESET
  // Memories keep their contents; enables and spill valid bits clear. The other spill fields
  // are not promised by the reset rules, so they become unknown.
  function void reset();
    foreach (enable[list]) enable[list] = 0;
    foreach (spill[entry]) begin
      spill[entry].value = '0;
      spill[entry].known = '0;
      spill[entry].known[0] = 1'b1;
    end
  endfunction

  // ENTRY ACCESS
  function tb_entry_t get(int unsigned target, int unsigned index);
    tb_entry_t entry = '{value: '0, known: '0};
    case (target)
      TABLE_ROOT: begin
        if (root.exists(index)) entry = root[index];
        entry.value[122] = enable[index];
        entry.known[122] = 1'b1;
      end
      1, 2, 3, 4: if (level[target-1].exists(index)) entry = level[target-1][index];
      TABLE_BUCKET: if (bucket.exists(index)) entry = bucket[index];
      TABLE_SPILL: entry = spill[index];
      TABLE_RESULT: if (result_table.exists(index)) entry = result_table[index];
      default: ;
    endcase
    entry.known |= ~width_mask(target);
    entry.value &= width_mask(target);
    return entry;
  endfunction

  function void put(int unsigned target, int unsigned index, tb_entry_t entry);
    bit [ENTRY_BITS-1:0] mask = width_mask(target);
    entry.value &= mask;
    entry.known &= mask;
    case (target)
      TABLE_ROOT: begin
        enable[index] = entry.value[122];
        entry.value[122] = 1'b0;
        entry.known[122] = 1'b0;
        root[index] = entry;
      end
      1, 2, 3, 4: level[target-1][index] = entry;
      TABLE_BUCKET: bucket[index] = entry;
      TABLE_SPILL: spill[index] = entry;
      TABLE_RESULT: result_table[index] = entry;
      default: ;
    endcase
  endfunction

  function bit written(int unsigned target, int unsigned index);
    tb_entry_t entry = get(target, index);
    return &entry.known;
  endfunction

  // COMMANDS
  function void write(int unsigned target, int unsigned index, bit [ENTRY_BITS-1:0] data);
    tb_entry_t entry;
    entry.value = data;
    entry.known = '1;
    put(target, index, entry);
    commands++;
  endfunction

  function tb_entry_t read(int unsigned target, int unsigned index);
    commands++;
    return get(target, index);
  endfunction

  // A write cut short by reset either happened or not: bits it would change become unknown.
  function void blur(int unsigned target, int unsigned index, bit [ENTRY_BITS-1:0] data);
    tb_entry_t entry = get(target, index);
    entry.known &= ~(entry.value ^ (data & width_mask(target)));
    put(target, index, entry);
    if (target == TABLE_ROOT) enable[index] = 0;
    if (target == TABLE_SPILL) begin
      spill[index].value[0] = 1'b0;
      spill[index].known[0] = 1'b1;
    end
  endfunction

  // FIELD ACCESS
  static function bit all_known(tb_entry_t entry, int low, int width);
    for (int i = low; i < low + width; i++) if (!entry.known[i]) return 0;
    return 1;
  endfunction

  static function bit [ENTRY_BITS-1:0] field(tb_entry_t entry, int low, int width);
    return (entry.value >> low) & ((256'(1) << width) - 1);
  endfunction

  // GATHER
  static function int gather_count(bit [3:0] count);
    return (count > 8) ? 8 : int'(count);
  endfunction

  // Child address of a node for a key, or -1 when a field it needs is unknown.
  function int child_of(tb_entry_t entry, tb_key_t key);
    int count;
    int index = 0;
    if (!all_known(entry, 2, 4) || !all_known(entry, 62, 12)) return -1;
    count = gather_count(4'(field(entry, 2, 4)));
    for (int i = 0; i < count; i++) begin
      if (!all_known(entry, 6 + 7 * i, 7)) return -1;
      if (key_bit(key, int'(field(entry, 6 + 7 * i, 7)))) index |= 1 << i;
    end
    return (int'(field(entry, 62, 12)) + index) % build.level_size;
  endfunction

  // LOOKUP
  function tb_expected_t lookup(tb_key_t key);
    tb_expected_t expected;
    tb_entry_t root_entry;
    tb_entry_t current;
    int current_kind;
    bit walk_known = 1;
    bit tree_found = 0;
    bit spill_found = 0;
    tb_rule_t tree_best;
    tb_rule_t spill_best;
    tb_rule_t winner;
    bit [31:0] spill_mask;
    lookups++;

    expected.result = '{hit: 0, rule_id: 0, result: 0, error: 0, tag: key.tag};
    expected.uses_global = 0;
    expected.decision_known = 1;
    expected.word_known = 1;
    expected.leaf_depth = -1;
    expected.row_matches = -1;
    expected.both_candidates = 0;
    foreach (expected.kinds[i]) begin
      expected.kinds[i] = -1;
      expected.counts[i] = -1;
    end

    // LIST CHECKS
    if (key.list >= build.num_lists) begin
      expected.result.error = 1;
      expected.uses_global = 1;
      expected.winner = WINNER_RANGE;
      return expected;
    end
    touch(expected, TABLE_ROOT, key.list);
    if (!enable[key.list]) begin
      expected.uses_global = 1;
      expected.winner = WINNER_GLOBAL;
      return expected;
    end

    // TREE WALK
    root_entry = get(TABLE_ROOT, key.list);
    current = root_entry;
    for (int depth = 0; depth <= build.levels; depth++) begin
      if (depth > 0) begin
        int child;
        if (current_kind != KIND_NODE) continue;
        child = child_of(current, key);
        if (child < 0) begin
          walk_known = 0;
          break;
        end
        touch(expected, depth, child);
        current = get(depth, child);
      end
      if (!all_known(current, 0, 2)) begin
        walk_known = 0;
        break;
      end
      current_kind = int'(field(current, 0, 2));
      expected.kinds[depth] = current_kind;
      if (current_kind == KIND_NODE && all_known(current, 2, 4))
        expected.counts[depth] = int'(field(current, 2, 4));
      if (current_kind == KIND_LEAF) expected.leaf_depth = depth;
    end

    // BUCKET ROW
    if (walk_known && current_kind == KIND_LEAF) begin
      int row;
      if (!all_known(current, 2, 19)) walk_known = 0;
      else begin
        row = int'(field(current, 2, 11)) % build.rows;
        expected.row_matches = 0;
        for (int way = 0; way < build.ways; way++) begin
          tb_entry_t way_entry;
          tb_rule_t rule;
          if (!current.value[13+way]) continue;
          touch(expected, TABLE_BUCKET, bucket_index(row, way));
          way_entry = get(TABLE_BUCKET, bucket_index(row, way));
          if (!way_entry.known[0]) begin
            walk_known = 0;
            continue;
          end
          if (!way_entry.value[0]) continue;
          if (!all_known(way_entry, 0, 238)) begin
            walk_known = 0;
            continue;
          end
          rule = unpack_rule(way_entry.value);
          if (!rule_matches(rule, key)) continue;
          expected.row_matches++;
          if (!tree_found || rule_better(rule, tree_best)) tree_best = rule;
          tree_found = 1;
        end
      end
    end

    // SPILL
    if (!all_known(root_entry, 90, 32)) walk_known = 0;
    spill_mask = 32'(field(root_entry, 90, 32));
    for (int entry = 0; entry < build.spill_entries; entry++) begin
      tb_rule_t rule;
      if (!root_entry.known[90+entry]) continue;
      if (!spill_mask[entry]) continue;
      touch(expected, TABLE_SPILL, entry);
      if (!spill[entry].known[0]) begin
        walk_known = 0;
        continue;
      end
      if (!spill[entry].value[0]) continue;
      if (!all_known(spill[entry], 0, 238)) begin
        walk_known = 0;
        continue;
      end
      rule = unpack_rule(spill[entry].value);
      if (!rule_matches(rule, key)) continue;
      if (!spill_found || rule_better(rule, spill_best)) spill_best = rule;
      spill_found = 1;
    end

    // MERGE
    expected.both_candidates = tree_found && spill_found;
    if (!walk_known) begin
      expected.decision_known = 0;
      expected.word_known = 0;
      expected.winner = WINNER_DEFAULT;
      unknown_lookups++;
      return expected;
    end
    if (!tree_found && !spill_found) begin
      expected.winner = WINNER_DEFAULT;
      expected.result.result = 16'(field(root_entry, 74, 16));
      expected.word_known = all_known(root_entry, 74, 16);
      if (!expected.word_known) unknown_lookups++;
      return expected;
    end
    if (tree_found && (!spill_found || rule_better(tree_best, spill_best))) begin
      winner = tree_best;
      expected.winner = WINNER_TREE;
    end else begin
      winner = spill_best;
      expected.winner = WINNER_SPILL;
    end
    expected.result.hit = 1;
    expected.result.rule_id = winner.rule_id;
    begin
      int id = int'(winner.rule_id) % build.rule_ids;
      tb_entry_t word = get(TABLE_RESULT, id);
      touch(expected, TABLE_RESULT, id);
      expected.result.result = word.value[15:0];
      expected.word_known = &word.known[15:0];
      if (!expected.word_known) unknown_lookups++;
    end
    return expected;
  endfunction

  static function void touch(ref tb_expected_t expected, input int target, input int index);
    expected.touched_tables.push_back(target);
    expected.touched_indexes.push_back(index);
  endfunction
endclass
