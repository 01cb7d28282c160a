// PROBES
// A probe is a key with the result the test expects for it, on top of the table model's check.
class jt_acl_limit_probe;
  tb_key_t key;
  tb_result_t want;
  longint generation;  // resets before the key was taken
  string label;
endclass

class jt_acl_limit_observer extends jt_acl_observer;
  jt_acl_env env;
  jt_acl_limit_probe waiting[bit [15:0]];
  longint generation;
  int unsigned checked;
  int unsigned dropped;

  // Out-of-range keys as taken, with the cycle whose closing edge took them
  longint range_cycles[$];
  int unsigned range_count;
  int list_of_tag[bit [15:0]];

  function new(jt_acl_env env);
    this.env = env;
  endfunction

  function void expect_probe(jt_acl_limit_probe probe);
    probe.generation = env.resets;
    waiting[probe.key.tag] = probe;
  endfunction

  // Probes whose keys a reset dropped are forgotten when the next key is taken.
  function void forget_dropped();
    bit [15:0] tags[$];
    if (generation == env.resets) return;
    generation = env.resets;
    foreach (waiting[tag]) if (waiting[tag].generation != generation) tags.push_back(tag);
    foreach (tags[i]) waiting.delete(tags[i]);
    dropped += tags.size();
  endfunction

  virtual function void key_slotted(tb_key_t key, longint slot);
    forget_dropped();
    list_of_tag[key.tag] = key.list;
    if (key.list >= env.build.num_lists) begin
      range_cycles.push_back(env.cycle);
      range_count++;
    end
  endfunction

  virtual function void result_seen(tb_key_t key, longint slot, tb_result_t result);
    jt_acl_limit_probe probe;
    forget_dropped();
    if (!waiting.exists(key.tag)) return;
    probe = waiting[key.tag];
    waiting.delete(key.tag);
    checked++;

    // The ports are read directly, so that an unknown bit fails.
    if (env.vif.down_error !== probe.want.error || env.vif.down_hit !== probe.want.hit ||
        env.vif.down_rule_id !== probe.want.rule_id || env.vif.down_result !== probe.want.result)
      env.fail($sformatf(
               "%s: list %0d tag %h: hit %b id %0d word %h error %b, expected %b %0d %h %b",
               probe.label,
               key.list,
               key.tag,
               env.vif.down_hit,
               env.vif.down_rule_id,
               env.vif.down_result,
               env.vif.down_error,
               probe.want.hit,
               probe.want.rule_id,
               probe.want.result,
               probe.want.error
               ));
  endfunction

  function int unsigned outstanding();
    forget_dropped();
    return waiting.size();
  endfunction
endclass

// KEY SOURCE
// Probes go out first, in order. Without one, a filler key goes to a list of filler_lists.
class jt_acl_limit_source extends jt_acl_key_source;
  jt_acl_env env;
  jt_acl_limit_observer observer;
  jt_acl_limit_probe queue[$];
  jt_acl_limit_probe release_probe;  // the key offered in the first cycle after a reset
  int filler_lists[$];
  bit [15:0] next_tag;

  function new(jt_acl_env env, jt_acl_limit_observer observer);
    super.new(env.build);
    this.env = env;
    this.observer = observer;
  endfunction

  virtual function tb_key_t next_key();
    tb_key_t key;
    jt_acl_limit_probe probe = null;
    if (release_probe != null && env.cycle == env.release_cycle) begin
      probe = release_probe;
      release_probe = null;
    end else if (queue.size() != 0) probe = queue.pop_front();
    if (probe != null) key = probe.key;
    else begin
      key = super.next_key();
      if (filler_lists.size() != 0)
        key.list = 8'(filler_lists[$urandom_range(0, filler_lists.size()-1)]);
    end
    key.tag = next_tag++;
    if (probe != null) begin
      probe.key.tag  = key.tag;
      probe.want.tag = key.tag;
      observer.expect_probe(probe);
    end
    return key;
  endfunction
endclass

// ERROR COUNT BACKDOOR
// The test posts a request and a module bound into the testbench serves it, because some
// simulators refuse a force of a design variable from a class task.
class jt_acl_limit_backdoor;
  static bit [31:0] count_value;
  static bit requested;
  static bit served;

  static task preset_error_count(jt_acl_env env, bit [31:0] value, output bit done);
    count_value = value;
    served = 0;
    requested = 1;
    env.error_count = value;
    repeat (3) @(negedge env.vif.clk);
    requested = 0;
    done = served;
  endtask
endclass

// The count is forced for exactly one rising edge, from one falling edge to the next, and keeps
// the forced value after the release until the design next writes it. The checker's step
// assertion would see the jump, so its attempts are killed until the forced value is its past.
module jt_acl_limit_backdoor_port;
`ifndef JT_NETLIST
  bit [31:0] count_value;

  always @(negedge tb_acl.clk) begin
    if (jt_acl_limit_backdoor::requested && !jt_acl_limit_backdoor::served) begin
      $assertkill(0, tb_acl.dut.u_csr.u_csr_checker.a_error_step);
      count_value = jt_acl_limit_backdoor::count_value;
      force tb_acl.dut.u_csr.error_count = count_value;
      jt_acl_limit_backdoor::served = 1;
      @(negedge tb_acl.clk);
      release tb_acl.dut.u_csr.error_count;
      @(negedge tb_acl.clk);
      $asserton(0, tb_acl.dut.u_csr.u_csr_checker.a_error_step);
    end
  end
`endif
endmodule

bind tb_acl jt_acl_limit_backdoor_port u_limit_backdoor ();

// COMMON STEPS
virtual class jt_acl_limit_base extends jt_acl_test_base;
  tb_build_t build;
  int latency;
  jt_acl_limit_observer observer;
  jt_acl_limit_source source;
  bit [15:0] result_words[int];  // result table as written, by index
  bit [15:0] global_value;  // GLOBAL_DEFAULT as last written
  int path_entry;  // level entry that chains walk through

  function new(jt_acl_env env);
    super.new(env);
    build = env.build;
    latency = env.latency;
    observer = new(env);
    source = new(env, observer);
    env.observers.push_back(observer);
    env.key_source = source;
    env.number_tags = 0;
    path_entry = build.level_size / 2 + 3;
  endfunction

  // RULES
  function tb_rule_t catch_all(int rule_priority, int rule_id);
    tb_rule_t rule;
    rule.valid = 1;
    rule.src_value = $urandom;
    rule.src_mask = 0;
    rule.dst_value = $urandom;
    rule.dst_mask = 0;
    rule.src_port_low = 0;
    rule.src_port_high = 16'hFFFF;
    rule.dst_port_low = 0;
    rule.dst_port_high = 16'hFFFF;
    rule.protocol_value = 8'($urandom);
    rule.protocol_mask = 0;
    rule.rule_priority = 16'(rule_priority);
    rule.rule_id = 13'(rule_id);
    return rule;
  endfunction

  function tb_rule_t protocol_rule(int protocol, int rule_priority, int rule_id);
    tb_rule_t rule = catch_all(rule_priority, rule_id);
    rule.protocol_value = 8'(protocol);
    rule.protocol_mask  = 8'hFF;
    return rule;
  endfunction

  // NODE WORDS
  // Bits a kind ignores are filled at random.
  function bit [73:0] node_word(int count, int base, int positions[$]);
    bit [73:0] word;
    word[1:0] = KIND_NODE;
    word[5:2] = 4'(count);
    for (int i = 0; i < 8; i++)
    word[6+7*i+:7] = (i < positions.size()) ? 7'(positions[i]) : 7'($urandom);
    word[73:62] = 12'(base);
    return word;
  endfunction

  // A node of count zero whose child is entry, with a base that may lie above the level.
  function bit [73:0] pass_word(int entry);
    int base = entry;
    int positions[$];
    if (build.level_size < 4096 && $urandom_range(0, 1))
      base += build.level_size * $urandom_range(1, 4096 / build.level_size - 1);
    return node_word(0, base, positions);
  endfunction

  function bit [73:0] leaf_word(int row, int way_mask);
    bit [73:0] word = {10'($urandom), $urandom, $urandom};
    word[1:0]   = KIND_LEAF;
    word[12:2]  = 11'(row);
    word[20:13] = 8'(way_mask);
    return word;
  endfunction

  function bit [73:0] empty_word(bit [1:0] kind);
    bit [73:0] word = {10'($urandom), $urandom, $urandom};
    word[1:0] = kind;
    return word;
  endfunction

  function bit [ENTRY_BITS-1:0] root_word(bit [73:0] node, bit [15:0] default_result,
                                          bit [31:0] spill_mask, bit enable);
    tb_root_t root;
    root.node_word = node;
    root.default_result = default_result;
    root.spill_mask = spill_mask;
    root.enable = enable;
    return pack_root(root);
  endfunction

  // WRITES
  task write_result(int rule_id, bit [15:0] word);
    int index = rule_id % build.rule_ids;
    bit [ENTRY_BITS-1:0] data = 256'(word);
    data[31:16] = 16'($urandom);
    result_words[index] = word;
    env.write_entry(TABLE_RESULT, index, data);
  endtask

  task write_rule(int target, int index, tb_rule_t rule);
    env.write_entry(target, index, pack_rule(rule));
  endtask

  task write_level(int depth, int index, bit [73:0] word);
    env.write_entry(depth, index, 256'(word));
  endtask

  task write_root(int list, bit [73:0] node, bit [15:0] default_result, bit [31:0] spill_mask,
                  bit enable = 1);
    env.write_entry(TABLE_ROOT, list, root_word(node, default_result, spill_mask, enable));
  endtask

  // Levels 1 to depth - 1 hold nodes of count zero at path_entry, so that the walk of every
  // key reaches entry path_entry of level depth. The root's node word is returned.
  task chain_to(int depth, output bit [73:0] root_node);
    for (int level = 1; level < depth; level++)
      write_level(level, path_entry, pass_word(path_entry));
    root_node = pass_word(path_entry);
  endtask

  task write_global(bit [15:0] value);
    bit [1:0] response;
    env.write_register(REG_GLOBAL_DEFAULT, 32'(value) | ($urandom & 32'hFFFF_0000), response);
    require(response == 2'b00, "GLOBAL_DEFAULT write refused");
    global_value = value;
  endtask

  // KEYS
  function tb_key_t random_key(int list);
    tb_key_t key;
    key.list = 8'(list);
    key.src_addr = $urandom;
    key.dst_addr = $urandom;
    key.src_port = 16'($urandom);
    key.dst_port = 16'($urandom);
    key.protocol = 8'($urandom);
    key.tag = 0;
    return key;
  endfunction

  function jt_acl_limit_probe hit_probe(tb_key_t key, int rule_id, string label);
    jt_acl_limit_probe probe = new();
    probe.key = key;
    probe.want = '{hit: 1, rule_id: 13'(rule_id), result: 0, error: 0, tag: 0};
    probe.want.result = result_words[rule_id%build.rule_ids];
    probe.label = label;
    return probe;
  endfunction

  function jt_acl_limit_probe miss_probe(tb_key_t key, bit [15:0] result, bit error, string label);
    jt_acl_limit_probe probe = new();
    probe.key   = key;
    probe.want  = '{hit: 0, rule_id: 0, result: result, error: error, tag: 0};
    probe.label = label;
    return probe;
  endfunction

  function void send(jt_acl_limit_probe probe);
    source.queue.push_back(probe);
  endfunction

  // Waits until every probe sent has been taken.
  task wait_sent();
    while (source.queue.size() != 0) @(posedge env.vif.clk);
  endtask

  // Probes sent after this see every command accepted before it.
  task settle();
    env.wait_command_slotted();
  endtask

  task finish();
    wait_sent();
    env.stop_traffic();
    require(observer.outstanding() == 0, $sformatf(
            "%0d probes got no result", observer.outstanding()));
    $display("%s: %0d probes checked, %0d dropped by reset", env.test_name, observer.checked,
             observer.dropped);
  endtask

  // READBACK
  task expect_entry(int target, int index, bit [ENTRY_BITS-1:0] value, string what,
                    bit [ENTRY_BITS-1:0] care = '1);
    bit [255:0] data;
    bit slverr;
    bit [ENTRY_BITS-1:0] mask = jt_acl_table_model::width_mask(target) & care;
    env.read_entry(target, index, data, slverr);
    if (slverr) env.fail($sformatf("%s: read of table %0d index %0d refused", what, target, index));
    else if (((data ^ value) & mask) != 0)
      env.fail($sformatf(
               "%s: table %0d index %0d read 0x%064h, expected 0x%064h",
               what,
               target,
               index,
               data & mask,
               value & mask
               ));
  endtask

  task expect_register(bit [11:0] offset, bit [31:0] value, string what);
    bit [31:0] data;
    bit [ 1:0] response;
    env.read_register(offset, data, response);
    if (response != 2'b00 || data != value)
      env.fail(
          $sformatf(
          "%s: 0x%03h read 0x%08h response %b, expected 0x%08h", what, offset, data, response, value
          ));
  endtask

  function int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction
endclass

// OUT OF RANGE
// Keys of lists at and above the build's count, mixed with keys of an enabled and a disabled
// list at one key per clock. The count is checked at quiescence, across clears under traffic,
// and up to its saturation.
class jt_acl_out_of_range_test extends jt_acl_limit_base;
  int hit_id = 5;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  function int range_list();
    case ($urandom_range(
        0, 3
    ))
      0: return build.num_lists;
      1: return 255;
      default: return $urandom_range(build.num_lists, 255);
    endcase
  endfunction

  function void send_mixed(int keys);
    repeat (keys) begin
      int roll = $urandom_range(0, 9);
      if (roll < 5) send(miss_probe(random_key(range_list()), global_value, 1, "out of range"));
      else if (roll < 8) send(hit_probe(random_key(0), hit_id, "enabled list"));
      else send(miss_probe(random_key(1), global_value, 0, "disabled list"));
    end
  endfunction

  task check_count(bit [31:0] expected, string what);
    expect_register(REG_ERROR_COUNT, expected, what);
  endtask

  virtual task run();
    bit [73:0] root_node;
    bit [31:0] preset;
    bit [1:0] response;
    bit done;
    int base_count;
    int clears_with_key = 0;
    env.wait_released();
    env.host.random_timing = 0;

    // TABLES
    // List 0 reaches a catch-all rule at the last level, list 1 is written but disabled.
    write_result(hit_id, 16'($urandom));
    write_rule(TABLE_BUCKET, bucket_index(1, 0), catch_all(40, hit_id));
    chain_to(build.levels, root_node);
    write_level(build.levels, path_entry, leaf_word(1, 1));
    write_root(0, root_node, 16'($urandom), 0);
    write_root(1, root_node, 16'($urandom), 0, 0);
    write_global(16'($urandom));
    source.filler_lists = '{0, 1};

    // FULL TRAFFIC
    env.valid_percent = 100;
    env.idle_every = 1024;
    env.host.random_timing = 1;
    env.start_traffic();
    settle();
    send_mixed(3000);
    wait_sent();
    env.stop_traffic();
    check_count(observer.range_count, "count at quiescence");
    require(observer.range_count > 1000, "few out-of-range keys");

    // CLEARS UNDER TRAFFIC
    // Every key is out of range, so a key is taken at the edge of each clear unless that
    // cycle is an idle slot.
    source.filler_lists.delete();
    for (int list = build.num_lists; list < 256; list++) source.filler_lists.push_back(list);
    env.start_traffic();
    repeat (6) begin
      longint response_cycle;
      longint accept_cycle;
      bit aborted;
      int after;
      env.wait_cycles($urandom_range(30, 120));
      env.host.write(REG_ERROR_COUNT, $urandom, 4'hF, response, response_cycle, accept_cycle,
                     aborted);
      require(response == 2'b00 && !aborted, "ERROR_COUNT clear refused");
      env.wait_cycles($urandom_range(5, 40));
      env.stop_traffic();

      // Keys taken at the edge that raised BVALID and later are counted after the clear.
      after = 0;
      foreach (observer.range_cycles[i]) begin
        if (observer.range_cycles[i] >= response_cycle - 1) after++;
        if (observer.range_cycles[i] == response_cycle - 1) clears_with_key++;
      end
      check_count(after, "count after a clear under traffic");
      observer.range_cycles.delete();
      env.start_traffic();
    end
    env.stop_traffic();
    require(clears_with_key >= 3, $sformatf(
            "only %0d clears met a key at their edge", clears_with_key));

    // SATURATION
    // In-range fillers, so that only probes change the count.
    source.filler_lists = '{0, 1};
    preset = 32'hFFFF_FFFF - 32'($urandom_range(12, 40));
    jt_acl_limit_backdoor::preset_error_count(env, preset, done);
    require(done, "no backdoor to the error count in this build");
    check_count(preset, "preset count");
    env.start_traffic();
    repeat (5) send(miss_probe(random_key(range_list()), global_value, 1, "near the limit"));
    wait_sent();
    env.stop_traffic();
    check_count(preset + 5, "count below the limit");
    env.start_traffic();
    repeat (60) send(miss_probe(random_key(range_list()), global_value, 1, "at the limit"));
    send_mixed(200);
    wait_sent();
    env.stop_traffic();
    check_count(32'hFFFF_FFFF, "saturated count");
    env.start_traffic();
    send_mixed(400);
    wait_sent();
    env.stop_traffic();
    check_count(32'hFFFF_FFFF, "count stays saturated");

    // CLEAR FROM THE LIMIT
    env.write_register(REG_ERROR_COUNT, 32'hFFFF_FFFF, response);
    require(response == 2'b00, "ERROR_COUNT clear refused");
    check_count(0, "count after the clear");
    base_count = observer.range_count;
    env.start_traffic();
    send_mixed(300);
    finish();
    check_count(observer.range_count - base_count, "count after the limit and a clear");
  endtask
endclass

// DISABLED LIST
// A list written in full with its enable clear gives the global default without an error, and
// the register can change under traffic, each result taking the value of the cycle before the
// one in which it first appears.
class jt_acl_disabled_list_test extends jt_acl_limit_base;
  typedef struct {
    longint cycle;
    bit [15:0] value;
  } change_t;
  typedef struct {
    longint cycle;
    bit [15:0] tag;
    logic hit;
    logic [12:0] rule_id;
    logic [15:0] result;
    logic error;
  } arrival_t;

  change_t changes[$];
  arrival_t arrivals[$];
  bit watching;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // Results are sampled at each rising edge, so every value is the one of the cycle it closes.
  task watch_results();
    bit held_before = 1;
    forever begin
      @(posedge env.vif.clk);
      if (watching && env.vif.rst_n === 1'b1 && env.vif.down_valid === 1'b1 && !held_before)
        arrivals.push_back('{cycle: longint'(env.vif.cycle), tag: env.vif.down_tag,
                           hit: env.vif.down_hit, rule_id: env.vif.down_rule_id,
                           result: env.vif.down_result, error: env.vif.down_error});
      held_before = (env.vif.hold === 1'b1);
    end
  endtask

  function bit [15:0] value_in(longint cycle);
    bit [15:0] value = changes[0].value;
    foreach (changes[i]) if (changes[i].cycle <= cycle) value = changes[i].value;
    return value;
  endfunction

  task change_global(bit [15:0] value);
    bit [1:0] response;
    longint response_cycle;
    longint accept_cycle;
    bit aborted;
    env.host.write(REG_GLOBAL_DEFAULT, {16'($urandom), value}, 4'hF, response, response_cycle,
                   accept_cycle, aborted);
    require(response == 2'b00 && !aborted, "GLOBAL_DEFAULT write refused");
    changes.push_back('{cycle: response_cycle, value: value});
    global_value = value;
  endtask

  virtual task run();
    bit [73:0] root_node;
    bit [15:0] list_default = 16'($urandom);
    int tree_id = 9;
    int spill_id = 3;
    int checked = 0;
    int changed = 0;
    bit [15:0] last_value;
    env.wait_released();
    env.host.random_timing = 0;

    // TABLES
    // Lists 0 and 1 share one tree and one spill entry, and only list 1 is enabled.
    write_result(tree_id, 16'($urandom));
    write_result(spill_id, 16'($urandom));
    for (int way = 0; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(2, way), catch_all(20 + way, tree_id + way));
    write_rule(TABLE_SPILL, 0, catch_all(10, spill_id));
    chain_to(build.levels, root_node);
    write_level(build.levels, path_entry, leaf_word(2, 1));
    write_root(0, root_node, list_default, 1, 0);
    write_root(1, root_node, list_default, 1, 1);
    write_global(16'($urandom));
    source.filler_lists = '{1};

    // ENABLE CLEAR
    env.valid_percent = 95;
    env.idle_every = 16;
    env.start_traffic();
    settle();
    repeat (200) begin
      send(miss_probe(random_key(0), global_value, 0, "disabled list"));
      send(hit_probe(random_key(1), spill_id, "enabled twin"));
    end

    // ENABLE AND DISABLE AGAIN
    wait_sent();
    write_root(0, root_node, list_default, 1, 1);
    settle();
    repeat (50) send(hit_probe(random_key(0), spill_id, "enabled list"));
    wait_sent();
    write_root(0, root_node, list_default, 1, 0);
    settle();
    repeat (50) send(miss_probe(random_key(0), global_value, 0, "disabled again"));
    wait_sent();
    env.stop_traffic();

    // GLOBAL DEFAULT UNDER TRAFFIC
    // Disabled and out-of-range lists only, so that every result carries the register.
    source.filler_lists = '{0};
    for (int list = 2; list < build.num_lists; list++) source.filler_lists.push_back(list);
    source.filler_lists.push_back(build.num_lists);
    source.filler_lists.push_back(255);
    for (int list = 2; list < build.num_lists; list++) write_root(list, root_node, 0, 1, 0);
    changes.push_back('{cycle: 0, value: global_value});
    fork
      watch_results();
    join_none
    env.valid_percent = 100;
    env.hold_percent = 8;
    env.host.random_timing = 1;
    watching = 1;
    env.start_traffic();
    repeat (150) begin
      change_global(16'($urandom));
      if ($urandom_range(0, 3) == 0) env.wait_cycles($urandom_range(0, 2 * latency));
    end
    env.host.random_timing = 0;
    repeat (40) change_global(16'($urandom));
    env.hold_percent = 0;
    env.stop_traffic();
    watching   = 0;

    // Each result carries the value of the cycle before its first appearance.
    last_value = value_in(0);
    foreach (arrivals[i]) begin
      arrival_t arrival = arrivals[i];
      bit [15:0] expected = value_in(arrival.cycle - 1);
      int list = observer.list_of_tag.exists(arrival.tag) ? observer.list_of_tag[arrival.tag] : -1;
      checked++;
      if (expected != last_value) changed++;
      last_value = expected;
      if (arrival.result !== expected || arrival.hit !== 1'b0 || arrival.rule_id !== 0 ||
          arrival.error !== (list >= build.num_lists))
        env.fail($sformatf(
                 "list %0d in cycle %0d: hit %b id %0d word %h error %b, expected %h of cycle %0d",
                 list,
                 arrival.cycle,
                 arrival.hit,
                 arrival.rule_id,
                 arrival.result,
                 arrival.error,
                 expected,
                 arrival.cycle - 1
                 ));
    end
    $display("%s: %0d results checked against %0d register values, %0d changes between neighbours",
             env.test_name, checked, changes.size(), changed);
    require(checked > 1000 && changed > 100, "few results under a changing global default");
    finish();
  endtask
endclass

// NODE ENCODINGS
// A node under test sits at the root or at entry path_entry of a level, and the level below is
// filled with leaves that each name one catch-all rule, so that the child address can be read
// from the rule ID of the result.
class jt_acl_node_encodings_test extends jt_acl_limit_base;
  int outcomes;  // distinct leaves of a filled level
  int keys_per_case = 24;
  int cases;
  int list_under_test;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  function int outcome_id(int entry);
    return entry % outcomes + 1;
  endfunction

  function int outcome_row(int outcome);
    return outcome / build.ways;
  endfunction

  task write_outcomes();
    outcomes = min_int(build.level_size, 256);
    for (int outcome = 0; outcome < outcomes; outcome++) begin
      write_result(outcome + 1, 16'($urandom));
      write_rule(TABLE_BUCKET, bucket_index(outcome_row(outcome), outcome % build.ways), catch_all(
                 $urandom_range(0, 65535), outcome + 1));
    end
  endtask

  // Leaves of one level share their ignored bits, so that each costs one staging write.
  task fill_level(int depth);
    bit [73:0] word = leaf_word(0, 0);
    wait_sent();
    for (int entry = 0; entry < build.level_size; entry++) begin
      int outcome = outcome_id(entry) - 1;
      word[12:2]  = 11'(outcome_row(outcome));
      word[20:13] = 8'(1 << (outcome % build.ways));
      write_level(depth, entry, word);
    end
  endtask

  function int gather(tb_key_t key, int count, int positions[$]);
    bit [KEY_BITS-1:0] vector = key_vector(key);
    int index = 0;
    if (count > 8) count = 8;
    for (int i = 0; i < count; i++)
    if (positions[i] < KEY_BITS && vector[positions[i]]) index |= 1 << i;
    return index;
  endfunction

  // Probes through a node under test; their leaves lie in the filled level below it.
  task node_case(int depth, int count, int base, int positions[$], string label);
    bit [73:0] root_node;
    bit [73:0] word = node_word(count, base, positions);
    bit [15:0] list_default = 16'($urandom);
    wait_sent();
    if (depth == 0) root_node = word;
    else begin
      chain_to(depth, root_node);
      write_level(depth, path_entry, word);
    end
    write_root(list_under_test, root_node, list_default, 0);
    settle();
    for (int i = 0; i < keys_per_case; i++) begin
      tb_key_t key = random_key(list_under_test);
      int child;
      if (i == 0) key = '{list: key.list, default: 0};
      if (i == 1) key = '{list: key.list, default: '1};
      child = (base + gather(key, count, positions)) % build.level_size;
      send(hit_probe(key, outcome_id(child), $sformatf("%s at depth %0d", label, depth)));
    end
    cases++;
  endtask

  // Probes of a list whose walk ends at end_word at the given depth; a leaf names row 0
  // with way mask 1, whose rule is outcome 1.
  task end_case(int depth, bit [73:0] end_word, string label);
    bit [73:0] root_node;
    bit [15:0] list_default = 16'($urandom);
    bit [ 1:0] kind = end_word[1:0];
    wait_sent();
    if (depth == 0) root_node = end_word;
    else begin
      chain_to(depth, root_node);
      write_level(depth, path_entry, end_word);
    end
    write_root(list_under_test, root_node, list_default, 0);
    settle();
    repeat (keys_per_case) begin
      tb_key_t key = random_key(list_under_test);
      if (kind == KIND_LEAF) send(hit_probe(key, 1, label));
      else send(miss_probe(key, list_default, 0, $sformatf("%s at depth %0d", label, depth)));
    end
    cases++;
  endtask

  function void random_positions(ref int positions[$], input int low, input int high);
    positions.delete();
    repeat (8) positions.push_back($urandom_range(low, high));
  endfunction

  virtual task run();
    int positions[$];
    env.wait_released();
    env.host.random_timing = 0;
    for (int list = 1; list < build.num_lists - 1; list++) source.filler_lists.push_back(list);
    source.filler_lists.push_back(build.num_lists);
    env.valid_percent = 90;
    env.idle_every = 12;
    env.start_traffic();
    write_outcomes();

    // GATHER AT EVERY NODE DEPTH
    for (int depth = 0; depth < build.levels; depth++) begin
      fill_level(depth + 1);
      list_under_test = (depth % 2 == 0) ? 0 : build.num_lists - 1;

      // Count zero ignores its positions, and counts above eight gather eight bits.
      for (int count = 0; count < 16; count++) begin
        random_positions(positions, 0, KEY_BITS - 1);
        node_case(depth, count, $urandom_range(0, 4095), positions, $sformatf("count %0d", count));
      end

      // Positions at the top of the key and beyond it
      positions = '{103, 104, 127, 103, 126, 0, 105, 102};
      node_case(depth, 8, $urandom_range(0, build.level_size - 1), positions,
                "positions 103 to 127");
      positions = '{127, 103};
      node_case(depth, 2, 0, positions, "positions 127 and 103");
      random_positions(positions, 104, 127);
      node_case(depth, 8, $urandom_range(0, 4095), positions, "positions beyond the key");

      // Base plus index past the level's end
      random_positions(positions, 0, KEY_BITS - 1);
      node_case(depth, 4, build.level_size - 3, positions, "wrap at the level's end");
      node_case(depth, 8, 4095, positions, "wrap from the largest base");
      node_case(depth, 8, build.level_size - 1 + build.level_size * $urandom_range(
                0, 4096 / build.level_size - 1), positions, "wrap from a base above the level");
    end

    // LEAF, EMPTY AND KIND 3 AT THE ROOT AND EVERY LEVEL
    // Level depth holds the case's word; a leaf names row 0 way 0, so the hit is outcome 1.
    for (int depth = 0; depth <= build.levels; depth++) begin
      list_under_test = (depth % 2 == 0) ? 0 : build.num_lists - 1;
      end_case(depth, leaf_word(build.rows * $urandom_range(0, 2048 / build.rows - 1), 1),
               $sformatf("leaf at depth %0d", depth));
      end_case(depth, empty_word(KIND_EMPTY), "empty entry");
      end_case(depth, empty_word(KIND_RESERVED), "kind 3 entry");
    end

    // NODE AFTER THE LAST LEVEL
    random_positions(positions, 0, KEY_BITS - 1);
    end_case(build.levels, node_word($urandom_range(0, 15), $urandom_range(0, 4095), positions),
             "node after the last level");
    end_case(build.levels, pass_word(path_entry), "node of count zero after the last level");

    finish();
    $display("%s: %0d cases", env.test_name, cases);
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
  endtask
endclass

// BUCKET CASES
// List 0's root is a leaf, so each case is one bucket row, the spill set and a result word.
class jt_acl_bucket_cases_test extends jt_acl_limit_base;
  int cases;
  int keys_per_case = 24;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  task write_ids(int first, int count);
    for (int id = first; id < first + count; id++) write_result(id, 16'($urandom));
  endtask

  task list_case(int row_field, int way_mask, bit [31:0] spill_mask, bit [15:0] list_default);
    wait_sent();
    write_root(0, leaf_word(row_field, way_mask), list_default, spill_mask);
    settle();
  endtask

  // Each case's keys are taken before the next case writes anything.
  task expect_hits(int rule_id, string label);
    repeat (keys_per_case) send(hit_probe(random_key(0), rule_id, label));
    wait_sent();
    cases++;
  endtask

  task expect_default(bit [15:0] list_default, string label);
    repeat (keys_per_case) send(miss_probe(random_key(0), list_default, 0, label));
    wait_sent();
    cases++;
  endtask

  virtual task run();
    bit [15:0] list_default = 16'($urandom);
    int row = 3;
    int all_mask = (1 << build.ways) - 1;
    int best_way;
    int small_id;
    tb_rule_t shared;
    tb_rule_t ranged;
    env.wait_released();
    env.host.random_timing = 0;
    for (int list = 1; list < build.num_lists; list++) source.filler_lists.push_back(list);
    env.valid_percent = 90;
    env.idle_every = 12;
    env.start_traffic();
    write_ids(1, 40);
    for (int entry = 0; entry < build.spill_entries; entry++)
      write_rule(TABLE_SPILL, entry, catch_all(60000, 1));

    // EMPTY WAY MASK
    for (int way = 0; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(row, way), catch_all(10 + way, 10 + way));
    list_case(row, 0, 0, list_default);
    expect_default(list_default, "empty way mask");
    write_rule(TABLE_SPILL, 1, catch_all(500, 30));
    list_case(row, 0, 2, list_default);
    expect_hits(30, "empty way mask with a spill match");

    // ALL WAYS MATCHING
    // The best rule moves through every way; priorities differ.
    for (best_way = 0; best_way < build.ways; best_way++) begin
      for (int way = 0; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(row, way), catch_all(
                 (way == best_way) ? 100 : 200 + $urandom_range(0, 50), 11 + way));
      list_case(row, all_mask, 0, list_default);
      expect_hits(11 + best_way, $sformatf("all ways match, best in way %0d", best_way));
    end

    // EQUAL PRIORITIES
    // The lowest ID wins, in the bucket and against the spill.
    for (best_way = 0; best_way < build.ways; best_way++) begin
      for (int way = 0; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(row, way), catch_all(
                 300, (way == best_way) ? 2 : 20 + ((way + best_way) % build.ways)));
      list_case(row, all_mask, 0, list_default);
      expect_hits(2, $sformatf("equal priorities, lowest ID in way %0d", best_way));
    end
    write_rule(TABLE_SPILL, 1, catch_all(300, 1));
    list_case(row, all_mask, 2, list_default);
    expect_hits(1, "equal priorities, spill has the lower ID");
    write_rule(TABLE_SPILL, 1, catch_all(300, 3));
    list_case(row, all_mask, 2, list_default);
    expect_hits(2, "equal priorities, bucket has the lower ID");

    // ONE RULE IN THE SPILL AND IN A BUCKET
    shared = catch_all(150, 7);
    for (int way = 0; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(row, way), (way == build.ways - 1) ? shared : catch_all(
                 400 + way, 24 + way));
    write_rule(TABLE_SPILL, build.spill_entries - 1, shared);
    list_case(row, all_mask, 1 << (build.spill_entries - 1), list_default);
    expect_hits(7, "same rule in the spill and the bucket");
    write_rule(TABLE_BUCKET, bucket_index(row, 0), catch_all(149, 39));
    list_case(row, all_mask, 1 << (build.spill_entries - 1), list_default);
    expect_hits(39, "same rule in both places, beaten");

    // ROW BEYOND THE BUILD'S ROWS
    for (int way = 0; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(5, way), catch_all(50 + way, 32 + way));
    for (int copy = 1; copy <= 3; copy++) begin
      int field = 5 + build.rows * ((copy == 3) ? 2048 / build.rows - 1 : copy);
      list_case(field, all_mask & ~1, 0, list_default);
      expect_hits(33, $sformatf("row field %0d", field));
    end

    // WAY MASK BITS BEYOND WAYS
    if (build.ways < 8) begin
      list_case(5, 8'hFF & ~all_mask, 0, list_default);
      expect_default(list_default, "way mask bits beyond the ways only");
      list_case(5, (8'hFF & ~all_mask) | 2, 0, list_default);
      expect_hits(33, "way mask bits beyond the ways and way 1");
    end else $display("%s: no way mask bits beyond WAYS in this build", env.test_name);

    // SPILL MASK BITS BEYOND SPILL_ENTRIES
    // Every spill entry is a better catch-all rule, so any entry admitted in error shows.
    for (int entry = 0; entry < build.spill_entries; entry++)
      write_rule(TABLE_SPILL, entry, catch_all(1, 20 + entry));
    if (build.spill_entries < 32) begin
      bit [31:0] high_mask = 32'hFFFF_FFFF << build.spill_entries;
      list_case(5, 0, high_mask, list_default);
      expect_default(list_default, "spill mask bits beyond the entries only");
      list_case(5, all_mask, high_mask, list_default);
      expect_hits(32, "spill mask bits beyond the entries and a bucket");
      list_case(5, all_mask, high_mask | 32'(1 << (build.spill_entries - 1)), list_default);
      expect_hits(20 + build.spill_entries - 1, "spill mask bits beyond the entries and one entry");
    end else $display("%s: no spill mask bits beyond SPILL_ENTRIES in this build", env.test_name);

    // RULE ID BEYOND RULE_IDS
    // The result table is indexed modulo its size and the full ID is delivered.
    small_id = 6;
    write_result(small_id, 16'($urandom));
    write_rule(TABLE_BUCKET, bucket_index(6, 0), catch_all(5, build.rule_ids + small_id));
    for (int way = 1; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(6, way), catch_all(9, 8191 - way));
    list_case(6, all_mask, 0, list_default);
    expect_hits(build.rule_ids + small_id, "rule ID one table above");
    list_case(6, all_mask & ~1, 0, list_default);
    write_result((8191 - (build.ways - 1)) % build.rule_ids, 16'($urandom));
    settle();
    expect_hits(8191 - (build.ways - 1), "rule ID near the top of the field");
    write_rule(TABLE_SPILL, 0, catch_all(1, 3 * build.rule_ids + small_id));
    list_case(6, all_mask, 1, list_default);
    expect_hits(3 * build.rule_ids + small_id, "spill rule ID above the table");

    // PORT RANGE WITH LOW ABOVE HIGH
    // The better rule never matches, so the worse one is the result.
    ranged = catch_all(1, 12);
    ranged.src_port_low = 16'd1000;
    ranged.src_port_high = 16'd999;
    write_rule(TABLE_BUCKET, bucket_index(7, 0), ranged);
    ranged = catch_all(2, 13);
    ranged.dst_port_low = 16'hFFFF;
    ranged.dst_port_high = 16'h0000;
    write_rule(TABLE_BUCKET, bucket_index(7, 1), ranged);
    for (int way = 2; way < build.ways; way++)
      write_rule(TABLE_BUCKET, bucket_index(7, way), catch_all(70, 14 + way));
    ranged = catch_all(0, 1);
    ranged.src_port_low = 16'd1;
    ranged.src_port_high = 16'd0;
    write_rule(TABLE_SPILL, 0, ranged);
    list_case(7, all_mask, 1, list_default);
    repeat (keys_per_case) begin
      tb_key_t key = random_key(0);
      case ($urandom_range(
          0, 3
      ))
        0: key.src_port = 16'd999;
        1: key.src_port = 16'd1000;
        2: key.dst_port = $urandom_range(0, 1) ? 16'hFFFF : 16'h0000;
        default: key.src_port = 16'($urandom_range(0, 1));
      endcase
      send(hit_probe(key, 16, "port ranges with low above high"));
    end
    cases++;

    finish();
    $display("%s: %0d cases", env.test_name, cases);
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
  endtask
endclass

// COMMAND ERRORS
// Every refused command, with the entries it could alias read back, accesses off the map,
// commands back to back, and commands written while another is frozen in flight by the hold.
class jt_acl_command_errors_test extends jt_acl_limit_base;
  bit [ENTRY_BITS-1:0] sentinels[int][int];  // table, index
  int refusals;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // Root entries keep their enable clear, so that no list walks the random content.
  function bit [ENTRY_BITS-1:0] random_entry(int target);
    bit [ENTRY_BITS-1:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom;
    if (target == TABLE_ROOT) word[122] = 0;
    return word;
  endfunction

  function int table_size(int target);
    if (target == TABLE_BUCKET) return build.rows * 8;
    return env.model.table_size(target);
  endfunction

  // Entry a faulty design could reach with index, within the table's own size.
  function int alias_of(int target, int index);
    if (target == TABLE_BUCKET)
      return bucket_index((index >> 3) % build.rows, (index & 7) % build.ways);
    return index % table_size(target);
  endfunction

  task sentinel(int target, int index);
    bit [ENTRY_BITS-1:0] data = random_entry(target);
    if (sentinels.exists(target) && sentinels[target].exists(index)) return;
    sentinels[target][index] = data;
    env.write_entry(target, index, data);
  endtask

  task refuse(bit read, int target, int index);
    tb_command_t command;
    bit slverr;
    command.read   = read;
    command.target = target;
    command.index  = index;
    command.data   = random_entry(target);
    env.command(command, slverr);
    refusals++;
    if (!slverr)
      env.fail(
          $sformatf(
          "%s command to table %0d index 0x%04h not refused", read ? "read" : "write", target, index
          ));
  endtask

  task check_sentinels(string what);
    foreach (sentinels[target, index]) expect_entry(target, index, sentinels[target][index], what);
  endtask

  task timed_write(bit [11:0] offset, bit [31:0] data, output bit [1:0] response,
                   output longint response_cycle);
    longint accept_cycle;
    bit aborted;
    env.host.write(offset, data, 4'hF, response, response_cycle, accept_cycle, aborted);
    if (aborted) response = 2'b11;
  endtask

  task expect_refused_access(bit write, bit [11:0] offset);
    bit [31:0] data;
    bit [ 1:0] response;
    if (write) env.write_register(offset, $urandom, response);
    else env.read_register(offset, data, response);
    if (response != 2'b10 || (!write && data != 0))
      env.fail($sformatf(
               "%s of 0x%03h answered %b with 0x%08h, expected SLVERR%s",
               write ? "write" : "read",
               offset,
               response,
               data,
               write ? "" : " and zero"
               ));
  endtask

  virtual task run();
    int bad_tables[$];
    int bad_indexes[$];
    int tables[$];
    bit [11:0] unmapped[7] = '{12'h018, 12'h01C, 12'h03C, 12'h080, 12'h100, 12'h800, 12'hFFC};
    bit [ENTRY_BITS-1:0] readback;
    bit [1:0] response;
    bit aborted;
    env.wait_released();
    env.host.random_timing = 0;
    for (int target = 0; target <= 7; target++)
      if (target == 0 || target > 4 || target <= build.levels) tables.push_back(target);

    // COMMANDS BEYOND EACH TABLE
    foreach (tables[i]) begin
      int target = tables[i];
      int size = table_size(target);
      int indexes[$];
      if (target == TABLE_BUCKET) begin
        indexes = '{
            bucket_index(build.rows, 0),
            bucket_index(build.rows, build.ways - 1),
            bucket_index(2047, 0),
            65535
        };
        if (build.ways < 8) begin
          indexes.push_back(bucket_index(0, build.ways));
          indexes.push_back(bucket_index(build.rows - 1, 7));
        end
      end else indexes = '{size, size + 1, 2 * size - 1, 65535};
      foreach (indexes[j]) begin
        bad_tables.push_back(target);
        bad_indexes.push_back(indexes[j]);
      end
    end
    for (int target = build.levels + 1; target <= 4; target++) begin
      bad_tables.push_back(target);
      bad_indexes.push_back(0);
      bad_tables.push_back(target);
      bad_indexes.push_back(path_entry);
    end
    for (int target = 8; target < 16; target++) begin
      bad_tables.push_back(target);
      bad_indexes.push_back(target == 15 ? 65535 : 0);
    end

    // Sentinels wherever a refused index could alias, in every table.
    env.valid_percent = 80;
    env.idle_every = 16;
    env.start_traffic();
    foreach (tables[i]) begin
      sentinel(tables[i], 0);
      sentinel(tables[i], alias_of(tables[i], path_entry));
      foreach (bad_indexes[j]) sentinel(tables[i], alias_of(tables[i], bad_indexes[j]));
    end

    // A read settles READ0 to READ7, which refused reads must leave alone.
    expect_entry(TABLE_RESULT, 0, sentinels[TABLE_RESULT][0], "readback before refusals");
    readback = sentinels[TABLE_RESULT][0] & jt_acl_table_model::width_mask(TABLE_RESULT);
    foreach (bad_tables[i]) begin
      refuse(0, bad_tables[i], bad_indexes[i]);
      refuse(1, bad_tables[i], bad_indexes[i]);
      expect_register(REG_STATUS, 0, "STATUS after a refused command");
      for (int word = 0; word < 8; word++)
      expect_register(REG_READ0 + 12'(4 * word), readback[32*word+:32],
                      "READ after a refused read");
    end
    check_sentinels("entry after refused commands");

    // UNMAPPED AND UNALIGNED ACCESSES
    // A refused write leaves the register at its offset rounded down unchanged.
    env.write_register(REG_GLOBAL_DEFAULT, 32'h0000_5A5A, response);
    env.write_register(REG_STAGE0, 32'h1234_5678, response);
    foreach (unmapped[i]) begin
      expect_refused_access(0, unmapped[i]);
      expect_refused_access(1, unmapped[i]);
    end
    for (int offset = 1; offset < 4; offset++) begin
      expect_refused_access(0, 12'(REG_GLOBAL_DEFAULT + offset));
      expect_refused_access(1, 12'(REG_GLOBAL_DEFAULT + offset));
      expect_refused_access(1, 12'(REG_COMMAND + offset));
      expect_refused_access(1, 12'(REG_ERROR_COUNT + offset));
      expect_refused_access(1, 12'(REG_STAGE0 + offset));
      expect_refused_access(0, 12'(REG_READ0 + offset));
    end
    expect_register(REG_GLOBAL_DEFAULT, 32'h0000_5A5A, "GLOBAL_DEFAULT after unaligned writes");
    expect_register(REG_STAGE0, 32'h1234_5678, "STAGE0 after unaligned writes");
    expect_register(REG_STATUS, 0, "STATUS after unaligned COMMAND writes");
    env.write_register(REG_COMMAND, {7'd0, 1'b1, 8'd0, 16'd0}, response, 4'b0111);
    require(response == 2'b10, "COMMAND write with a partial strobe not refused");
    expect_register(REG_STATUS, 0, "STATUS after a partial COMMAND write");

    // BACK TO BACK
    // Write commands with no wait between them, some read back at once, then all of them.
    begin
      bit [ENTRY_BITS-1:0] written[int][int];
      env.valid_percent = 95;
      env.idle_every = 4;
      for (int i = 0; i < 32; i++) begin
        int target = tables[i%tables.size()];
        int index = alias_of(target, $urandom_range(0, 65535));
        written[target][index] = random_entry(target);
        env.write_entry(target, index, written[target][index]);
        if (i % 2) expect_entry(target, index, written[target][index], "read right after a write");
      end
      foreach (written[target, index])
      expect_entry(target, index, written[target][index], "back-to-back write");
      foreach (written[target, index])
      if (sentinels.exists(target) && sentinels[target].exists(index))
        sentinels[target][index] = written[target][index];
    end

    // WHILE ONE IS FROZEN IN FLIGHT
    // A long hold freezes a command after its slot. A refused command is answered at once;
    // an accepted one is answered only after the hold ends and the first completes.
    for (int round = 0; round < 4; round++) begin
      int hold_length = 60 + 40 * round;
      int index = $urandom_range(0, build.rule_ids - 1);
      bit [ENTRY_BITS-1:0] second = random_entry(TABLE_RESULT);
      longint response_cycle;
      longint hold_start;
      tb_command_t command;
      if (env.current != null)
        while (env.current.slot < 0 || env.slot_count < env.current.slot + latency + 8)
        @(posedge env.vif.clk);
      env.flight_hold_offset = 1 + round;
      env.flight_hold_length = hold_length;
      env.write_entry(TABLE_RESULT, index, random_entry(TABLE_RESULT));
      while (env.vif.hold !== 1'b1) @(posedge env.vif.clk);
      hold_start = env.cycle;

      // Refused, during the hold
      command.read = 0;
      command.target = 8 + round;
      command.index = 0;
      command.data = 0;
      env.lock();
      timed_write(REG_COMMAND, command_word(command), response, response_cycle);
      env.unlock();
      if (response != 2'b10 || response_cycle > hold_start + 8)
        env.fail($sformatf(
                 "refused command in a hold answered %b in cycle %0d, hold from %0d",
                 response,
                 response_cycle,
                 hold_start
                 ));

      // Accepted, after the hold; a read of the same entry then returns the second write.
      env.lock();
      env.stage_entry(TABLE_RESULT, second, aborted);
      command.target = TABLE_RESULT;
      command.index  = index;
      timed_write(REG_COMMAND, command_word(command), response, response_cycle);
      env.unlock();
      if (response != 2'b00 || response_cycle < hold_start + hold_length)
        env.fail($sformatf(
                 "command written in a hold of %0d cycles from cycle %0d answered %b in cycle %0d",
                 hold_length,
                 hold_start,
                 response,
                 response_cycle
                 ));
      expect_entry(TABLE_RESULT, index, second, "entry after two writes");
      if (sentinels[TABLE_RESULT].exists(index)) sentinels[TABLE_RESULT][index] = second;
    end
    env.flight_hold_offset = -1;
    env.stop_traffic();
    check_sentinels("sentinel at the end");
    $display("%s: %0d refused commands", env.test_name, refusals);
  endtask
endclass

// HOLD IN FLIGHT
// Reads with the hold raised at every offset from the command's slot to past its capture, and
// in random patterns, each followed at once by STATUS and READ0 to READ7. Writes with the same
// holds, each followed by keys that must see them.
class jt_acl_hold_flight_test extends jt_acl_limit_base;
  bit [ENTRY_BITS-1:0] pair[int];  // entry which of each table at 2 x table + which
  int pair_index[int];
  int tables[$];
  int reads;
  int writes;

  // Write side: list 0 walks to a leaf on row 0 or 1, and admits spill entry 0 (rule ID 2).
  bit [15:0] list_default;
  bit [73:0] root_node;
  int way_priority[2][8];
  int way_id[2][8];
  int spill_priority;
  bit spill_admitted;
  int chain_row;  // row of the leaf at the last level
  int leaf_depth;  // level of the leaf that the walk reaches
  int leaf_row;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  function bit [ENTRY_BITS-1:0] random_entry();
    bit [ENTRY_BITS-1:0] word;
    for (int i = 0; i < 8; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // Holds are armed only once the previous command is well past its flight.
  task wait_flight_over();
    if (env.current == null) return;
    while (env.current.slot < 0 || env.slot_count < env.current.slot + latency + 8)
      @(posedge env.vif.clk);
  endtask

  // READ SIDE
  task read_with_hold(int target, int which, int offset, int length, int hold_percent);
    bit [255:0] data;
    bit slverr;
    bit [ENTRY_BITS-1:0] mask = jt_acl_table_model::width_mask(target);
    int index = pair_index[2*target+which];
    bit [ENTRY_BITS-1:0] expected = pair[2*target+which];
    jt_acl_command_record earlier;
    wait_flight_over();
    earlier = env.current;
    env.flight_hold_offset = offset;
    env.flight_hold_length = length;
    fork
      if (hold_percent > 0) begin
        while (env.current == earlier || env.current.slot < 0) @(posedge env.vif.clk);
        env.hold_percent = hold_percent;
        while (env.slot_count < env.current.slot + latency + 4) @(posedge env.vif.clk);
        env.hold_percent = 0;
      end
      env.read_entry(target, index, data, slverr);
    join
    reads++;
    if (slverr) env.fail($sformatf("read of table %0d refused", target));
    else if (((data ^ expected) & mask) != 0)
      env.fail($sformatf(
               "read of table %0d index %0d, hold at %0d for %0d: 0x%064h, expected 0x%064h",
               target,
               index,
               offset,
               length,
               data & mask,
               expected & mask
               ));
    env.flight_hold_offset = -1;
  endtask

  // WRITE SIDE
  // Every rule is a catch-all, so the winner is the best of the reached row and the spill.
  function int winner();
    int best_id = -1;
    int best_priority = 0;
    for (int way = 0; way < build.ways; way++)
    if (best_id < 0 || way_priority[leaf_row][way] < best_priority ||
        (way_priority[leaf_row][way] == best_priority && way_id[leaf_row][way] < best_id)) begin
      best_id = way_id[leaf_row][way];
      best_priority = way_priority[leaf_row][way];
    end
    if (spill_admitted && spill_priority <= best_priority) return 2;
    return best_id;
  endfunction

  task probe_winner(string label);
    settle();
    repeat (6) send(hit_probe(random_key(0), winner(), label));
    wait_sent();
  endtask

  task restore_list();
    for (int level = 1; level < build.levels; level++)
      write_level(level, path_entry, pass_word(path_entry));
    write_level(build.levels, path_entry, leaf_word(0, (1 << build.ways) - 1));
    chain_row = 0;
    leaf_row = 0;
    leaf_depth = build.levels;
    spill_admitted = 1;
    write_root(0, root_node, list_default, 1);
  endtask

  task write_with_hold(int target, int offset, int length);
    int all_ways = (1 << build.ways) - 1;
    wait_flight_over();
    env.flight_hold_offset = offset;
    env.flight_hold_length = length;
    case (target)
      TABLE_ROOT: begin
        spill_admitted = !spill_admitted;
        write_root(0, root_node, list_default, spill_admitted);
      end
      TABLE_BUCKET: begin
        int way = $urandom_range(0, build.ways - 1);
        way_priority[leaf_row][way] = $urandom_range(0, 200);
        write_rule(TABLE_BUCKET, bucket_index(leaf_row, way), catch_all(
                   way_priority[leaf_row][way], way_id[leaf_row][way]));
      end
      TABLE_SPILL: begin
        spill_priority = $urandom_range(0, 200);
        write_rule(TABLE_SPILL, 0, catch_all(spill_priority, 2));
      end
      TABLE_RESULT: write_result(winner(), 16'($urandom));
      default:
      if (target == build.levels) begin
        chain_row = 1 - chain_row;
        leaf_row  = chain_row;
        write_level(target, path_entry, leaf_word(chain_row, all_ways));
      end else if (leaf_depth == target) begin
        // Back to the walk through the node
        leaf_depth = build.levels;
        leaf_row   = chain_row;
        write_level(target, path_entry, pass_word(path_entry));
      end else begin
        // A leaf one level up, on the other row
        leaf_depth = target;
        leaf_row   = 1 - chain_row;
        write_level(target, path_entry, leaf_word(leaf_row, all_ways));
      end
    endcase
    probe_winner($sformatf("write to table %0d, hold at %0d for %0d", target, offset, length));
    writes++;
    env.flight_hold_offset = -1;
  endtask

  virtual task run();
    int offsets = latency + 4;
    env.wait_released();
    env.host.random_timing = 0;
    for (int target = 0; target <= 7; target++)
      if (target == 0 || target > 4 || target <= build.levels) tables.push_back(target);

    // READ SIDE SETUP
    // Two entries of each table with different content, apart from the write side's.
    foreach (tables[i]) begin
      int target = tables[i];
      for (int which = 0; which < 2; which++) begin
        int index;
        case (target)
          TABLE_ROOT: index = build.num_lists - 1 - which;
          TABLE_BUCKET: index = bucket_index(build.rows - 1 - which, build.ways - 1 - which);
          TABLE_SPILL: index = build.spill_entries - 1 - which;
          TABLE_RESULT: index = build.rule_ids - 1 - which;
          default: index = which * (build.level_size - 1);
        endcase
        pair_index[2*target+which] = index;
        pair[2*target+which] = random_entry();
        env.write_entry(target, index, pair[2*target+which]);
      end
    end

    // WRITE SIDE SETUP
    list_default = 16'($urandom);
    root_node = pass_word(path_entry);
    for (int row = 0; row < 2; row++)
      for (int way = 0; way < build.ways; way++) begin
        way_priority[row][way] = $urandom_range(0, 200);
        way_id[row][way] = 8 + 8 * row + way;
        write_result(way_id[row][way], 16'($urandom));
        write_rule(TABLE_BUCKET, bucket_index(row, way), catch_all(
                   way_priority[row][way], way_id[row][way]));
      end
    write_result(2, 16'($urandom));
    spill_priority = 100;
    write_rule(TABLE_SPILL, 0, catch_all(spill_priority, 2));
    restore_list();
    source.filler_lists = '{0};

    // ONE HELD CYCLE AT EVERY OFFSET, THEN TWELVE
    env.valid_percent = 70;
    env.idle_every = 8;
    env.start_traffic();
    foreach (tables[i])
      for (int offset = 1; offset <= offsets; offset++) begin
        read_with_hold(tables[i], offset % 2, offset, 1, 0);
        read_with_hold(tables[i], (offset + 1) % 2, offset, 12, 0);
      end

    // RANDOM HOLD PATTERNS
    repeat (8 * tables.size()) begin
      int target = tables[$urandom_range(0, tables.size()-1)];
      read_with_hold(target, $urandom_range(0, 1), $urandom_range(1, offsets), $urandom_range(1, 3),
                     $urandom_range(20, 60));
    end

    // WRITES
    foreach (tables[i]) begin
      restore_list();
      for (int offset = 1; offset <= offsets; offset++)
      write_with_hold(tables[i], offset, (offset % 3 == 0) ? 9 : 1);
    end
    finish();
    $display("%s: %0d reads and %0d writes with holds in flight", env.test_name, reads, writes);
  endtask
endclass

// RESETS
// Steps shared by the first-cycle and mid-operation tests: lists 0 and 1 walk through every
// level to a bucket row of their own and admit one spill rule each, and a reset is followed by
// a key and an access in its first cycle.
virtual class jt_acl_reset_base extends jt_acl_limit_base;
  bit [ENTRY_BITS-1:0] roots[2];
  int rows[2] = '{1, 2};
  int entries[2];
  int spill_of[2] = '{0, 1};
  int id_tcp[2] = '{10, 20};
  int id_udp[2] = '{11, 21};
  int id_any[2] = '{12, 22};
  int id_spill[2] = '{13, 23};
  bit spill_valid[2];
  bit [ENTRY_BITS-1:0] any_rules[2];  // way 2 of each list's row
  bit [73:0] level_words[2][5];
  int resets_done;

  // Access in the first cycle after reset
  int first_kind;
  bit [31:0] first_data;
  bit [31:0] first_write;
  bit [1:0] first_response;
  longint first_accept;
  longint first_response_cycle;
  bit first_done;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  task program_lists();
    for (int list = 0; list < 2; list++) begin
      entries[list] = path_entry + list;
      write_result(id_tcp[list], 16'($urandom));
      write_result(id_udp[list], 16'($urandom));
      write_result(id_any[list], 16'($urandom));
      write_result(id_spill[list], 16'($urandom));
      write_rule(TABLE_BUCKET, bucket_index(rows[list], 0), protocol_rule(6, 30, id_tcp[list]));
      write_rule(TABLE_BUCKET, bucket_index(rows[list], 1), protocol_rule(17, 30, id_udp[list]));
      any_rules[list] = pack_rule(catch_all(90, id_any[list]));
      env.write_entry(TABLE_BUCKET, bucket_index(rows[list], 2), any_rules[list]);
      write_rule(TABLE_BUCKET, bucket_index(rows[list], 3), protocol_rule(6, 95, 1));
      for (int level = 1; level <= build.levels; level++) begin
        level_words[list][level] = (level < build.levels) ? pass_word(entries[list]) :
            leaf_word(rows[list], 15);
        write_level(level, entries[list], level_words[list][level]);
      end
      roots[list] = root_word(pass_word(entries[list]), 16'($urandom), 32'(1 << spill_of[list]), 1);
    end
    write_spill();
    enable_lists();
  endtask

  task write_spill();
    for (int list = 0; list < 2; list++) begin
      write_rule(TABLE_SPILL, spill_of[list], protocol_rule(17, 5, id_spill[list]));
      spill_valid[list] = 1;
    end
  endtask

  task enable_lists();
    for (int list = 0; list < 2; list++) env.write_entry(TABLE_ROOT, list, roots[list]);
  endtask

  // Probes of both lists, enabled or not, with or without their spill rules.
  task probe_lists(int keys, bit enabled, string label);
    repeat (keys) begin
      int list = $urandom_range(0, 1);
      tb_key_t key = random_key(list);
      case ($urandom_range(
          0, 2
      ))
        0: key.protocol = 6;
        1: key.protocol = 17;
        default: ;
      endcase
      if (!enabled) send(miss_probe(key, global_value, 0, {label, ", list disabled"}));
      else if (key.protocol == 6) send(hit_probe(key, id_tcp[list], label));
      else if (key.protocol == 17)
        send(hit_probe(key, spill_valid[list] ? id_spill[list] : id_udp[list], label));
      else send(hit_probe(key, id_any[list], label));
    end
  endtask

  // The access is offered at the falling edge that ends the reset, with the key.
  task first_access();
    bit aborted;
    case (first_kind)
      0:
      env.host.read(REG_GLOBAL_DEFAULT, first_data, first_response, first_response_cycle,
                    first_accept, aborted, 1);
      1:
      env.host.read(REG_ID, first_data, first_response, first_response_cycle, first_accept, aborted,
                    1);
      2:
      env.host.read(REG_STATUS, first_data, first_response, first_response_cycle, first_accept,
                    aborted, 1);
      3:
      env.host.read(REG_ERROR_COUNT, first_data, first_response, first_response_cycle, first_accept,
                    aborted, 1);
      4:
      env.host.read(REG_READ0, first_data, first_response, first_response_cycle, first_accept,
                    aborted, 1);
      5:
      env.host.write(REG_STAGE0 + 12'(4 * $urandom_range(0, 7)), first_write, 4'hF, first_response,
                     first_response_cycle, first_accept, aborted, 1);
      default:
      env.host.write(REG_GLOBAL_DEFAULT, first_write, 4'hF, first_response, first_response_cycle,
                     first_accept, aborted, 1);
    endcase
    if (aborted) first_response = 2'b11;
    first_done = 1;
  endtask

  // An in-range key of the first cycle gets the global default, which is its reset value unless
  // the access writes it in time for the key's result.
  task reset_with_first_cycle(int cycles, bit range_key);
    tb_key_t key = random_key(
        range_key ? $urandom_range(build.num_lists, 255) : $urandom_range(0, 1)
    );
    jt_acl_limit_probe probe = miss_probe(key, 0, range_key, "key in the first cycle after reset");
    bit [31:0] expected;
    int fillers[$] = source.filler_lists;
    first_kind  = $urandom_range(0, 6);
    first_write = $urandom;
    first_done  = 0;
    source.queue.delete();
    source.release_probe = probe;

    // In-range fillers until the access is answered, so that it can read an exact count.
    source.filler_lists  = '{0, 1};
    fork
      begin
        @(env.released);
        first_access();
      end
    join_none
    env.reset_dut(cycles, 0);
    resets_done++;

    // No result is presented before the first key after the reset can have one.
    fork
      repeat (latency) begin
        @(posedge env.vif.clk);
        if (env.vif.down_valid !== 1'b0)
          env.fail($sformatf(
                   "result valid %b in cycle %0d, %0d cycles after a reset",
                   env.vif.down_valid,
                   env.vif.cycle,
                   env.vif.cycle - env.release_cycle
                   ));
      end
    join_none
    spill_valid  = '{0, 0};
    global_value = 0;
    wait (first_done);
    source.filler_lists = fillers;
    if (first_kind == 6 && first_response == 2'b00) begin
      global_value = first_write[15:0];
      if (first_response_cycle <= env.release_cycle + latency - 1) probe.want.result = global_value;
    end

    case (first_kind)
      1: expected = ID_VALUE;
      3: expected = range_key;
      default: expected = 0;
    endcase
    if (first_accept != env.release_cycle + 1)
      env.fail($sformatf(
               "access %0d offered in cycle %0d, the first after reset, taken in cycle %0d",
               first_kind,
               env.release_cycle,
               first_accept
               ));
    if (first_response != 2'b00 || (first_kind <= 4 && first_data != expected))
      env.fail($sformatf(
               "access %0d in the first cycle after reset answered %b with 0x%08h, expected 0x%08h",
               first_kind,
               first_response,
               first_data,
               expected
               ));
  endtask
endclass

// FIRST CYCLE
// Resets of one to twelve cycles with lists 0 and 1 enabled and the global default set, each
// followed by a key and an access in the first cycle after it.
class jt_acl_first_cycle_test extends jt_acl_reset_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  virtual task run();
    int rounds = plusarg("ROUNDS", 16);
    env.wait_released();
    env.host.random_timing = 0;
    env.valid_percent = 90;
    env.idle_every = 16;
    env.start_traffic();
    program_lists();
    for (int round = 0; round < rounds; round++) begin
      bit range_key = round % 3 == 1;
      int cycles = (round < 4) ? round + 1 : $urandom_range(1, 12);
      source.filler_lists = '{0, 1, build.num_lists};
      write_global(16'($urandom_range(1, 65535)));
      settle();
      probe_lists(40, 1, "before reset");
      wait_sent();
      env.wait_cycles($urandom_range(0, latency));

      // Only the first key after the reset may be out of range.
      source.filler_lists = '{0, 1};
      reset_with_first_cycle(cycles, range_key);
      probe_lists(30, 0, "after reset");
      wait_sent();
      env.stop_traffic();
      expect_register(REG_ERROR_COUNT, range_key, "count after the first-cycle key");
      expect_register(REG_STATUS, 0, "STATUS after reset");
      expect_register(REG_READ0, 0, "READ0 after reset");
      env.start_traffic();
      write_spill();
      enable_lists();
    end
    finish();
    require(resets_done == rounds, "resets missing");
  endtask
endclass

// RESET IN MID-TRAFFIC AND MID-COMMAND
class jt_acl_reset_mid_test extends jt_acl_reset_base;
  function new(jt_acl_env env);
    super.new(env);
  endfunction

  // Root fields other than the enable, bucket ways, levels and results are kept.
  task check_kept(string what);
    for (int list = 0; list < 2; list++) begin
      bit [ENTRY_BITS-1:0] root = roots[list];
      root[122] = 0;
      expect_entry(TABLE_ROOT, list, root, {what, ", root entry"});
      expect_entry(TABLE_SPILL, spill_of[list], 0, {what, ", spill valid bit"}, 1);
      expect_entry(TABLE_BUCKET, bucket_index(rows[list], 2), any_rules[list], {what, ", bucket way"
                   });
      for (int level = 1; level <= build.levels; level++)
      expect_entry(level, entries[list], 256'(level_words[list][level]), {what, ", level entry"});
      expect_entry(TABLE_RESULT, id_any[list], 256'(result_words[id_any[list]]), {
                   what, ", result word"});
    end
  endtask

  // The entry a cut-short write leaves must be its old or its new value, never a mix.
  task check_whole(int target, int index, bit [ENTRY_BITS-1:0] old_value,
                   bit [ENTRY_BITS-1:0] new_value, string what, output bit is_new);
    bit [255:0] data;
    bit slverr;
    bit [ENTRY_BITS-1:0] mask = jt_acl_table_model::width_mask(target);
    env.read_entry(target, index, data, slverr);
    is_new = ((data ^ new_value) & mask) == 0;
    if (slverr || (!is_new && ((data ^ old_value) & mask) != 0))
      env.fail($sformatf(
               "%s: table %0d index %0d read 0x%064h, neither the old 0x%064h nor the new 0x%064h",
               what,
               target,
               index,
               data & mask,
               old_value & mask,
               new_value & mask
               ));
  endtask

  virtual task run();
    int targets[$];
    int cut = 0;
    int written = 0;
    env.wait_released();
    env.host.random_timing = 0;
    env.valid_percent = 90;
    env.idle_every = 16;
    source.filler_lists = '{0, 1, build.num_lists};
    env.start_traffic();
    program_lists();
    write_global(16'($urandom_range(1, 65535)));

    // MID-TRAFFIC
    for (int round = 0; round < 8; round++) begin
      env.hold_percent = (round % 2) ? 10 : 0;
      settle();
      probe_lists(latency + $urandom_range(0, 3 * latency), 1, "before a reset in traffic");
      env.wait_cycles($urandom_range(latency / 2, 3 * latency));
      env.hold_percent = 0;
      reset_with_first_cycle($urandom_range(1, 8), round % 2);
      probe_lists(40, 0, "after a reset in traffic");
      wait_sent();
      check_kept("after a reset in traffic");
      enable_lists();
      settle();
      probe_lists(40, 1, "enabled again, spill invalid");
      wait_sent();
      write_spill();
      settle();
      probe_lists(20, 1, "spill written again");
      write_global(16'($urandom_range(1, 65535)));
    end

    // MID-COMMAND
    // A write to an entry of list 0, reset from before its slot to past its last home stage.
    // The entry is then old or new; reset clears a root's enable and a spill entry's valid bit.
    targets = '{TABLE_RESULT, TABLE_BUCKET, TABLE_ROOT, TABLE_SPILL, build.levels};
    if (build.levels > 1) targets.push_back(1);
    foreach (targets[t]) begin
      string sides = "";
      for (int offset = -2; offset <= latency + 3; offset++) begin
        int target = targets[t];
        int index;
        bit [ENTRY_BITS-1:0] old_value;
        bit [ENTRY_BITS-1:0] new_value;
        bit is_new;
        jt_acl_command_record record;
        case (target)
          TABLE_RESULT: begin
            index = id_any[0];
            old_value = 256'(result_words[index]);
            new_value = 256'(~result_words[index]);
          end
          TABLE_BUCKET: begin
            index = bucket_index(rows[0], 2);
            old_value = any_rules[0];
            new_value = pack_rule(catch_all(80, id_tcp[0]));
          end
          TABLE_ROOT: begin
            index = 0;
            old_value = roots[0];
            new_value = root_word(roots[0][73:0], ~roots[0][89:74], 32'hFFFF_FFFF, 1);
          end
          TABLE_SPILL: begin
            index = spill_of[0];
            old_value = pack_rule(protocol_rule(17, 5, id_spill[0]));
            new_value = pack_rule(protocol_rule(6, 5, id_spill[0]));
          end
          default: begin
            index = entries[0];
            old_value = 256'(level_words[0][target]);
            new_value = 256'(leaf_word(rows[1], 15));
          end
        endcase

        // The entry holds old_value in full before the command.
        env.write_entry(target, index, old_value);
        settle();
        env.wait_cycles(latency + 8);

        // Keys in every slot keep the command waiting when the reset comes before its slot.
        if (offset < 0) begin
          env.valid_percent = 100;
          env.idle_every = 1 << 30;
        end
        env.write_entry(target, index, new_value);
        record = env.current;
        if (offset < 0) begin
          env.wait_cycles(-offset);
          require(record.slot < 0, "the command took a slot before its reset");
        end else
          while (record.slot < 0 || env.slot_count < record.slot + offset) @(posedge env.vif.clk);
        reset_with_first_cycle($urandom_range(1, 3), $urandom_range(0, 1));

        // The table model applies a write at its slot, so once the slot is taken only the bits
        // the write changes are made unknown again here, as the write may not have happened.
        if (record.slot >= 0) env.model.blur(target, index, old_value);
        env.valid_percent = 90;
        env.idle_every = 16;
        expect_register(REG_STATUS, 0, "STATUS after a reset in mid-command");
        if (target == TABLE_SPILL)
          expect_entry(target, index, 0, "spill valid bit after a reset in mid-command", 1);
        else begin
          if (target == TABLE_ROOT) begin
            old_value[122] = 0;
            new_value[122] = 0;
          end
          check_whole(target, index, old_value, new_value, $sformatf(
                      "write reset %0d unheld cycles after its slot", offset), is_new);
          cut++;
          if (is_new) written++;
          sides = {sides, is_new ? "n" : "o"};
        end

        // A result word is checked by lookups too, before the tables are restored.
        enable_lists();
        if (target == TABLE_RESULT) begin
          result_words[index] = is_new ? new_value[15:0] : old_value[15:0];
          settle();
          probe_lists(12, 1, "after a reset in mid-command");
          wait_sent();
          result_words[index] = old_value[15:0];
        end
        env.write_entry(target, index, old_value);
        write_spill();
        enable_lists();
        settle();
        probe_lists(8, 1, "restored after a reset in mid-command");
        wait_sent();
      end
      if (sides != "")
        $display(
            "%s: table %0d after resets from two before the slot on: %s (o old, n new)",
            env.test_name,
            targets[t],
            sides
        );
    end
    finish();
    $display("%s: %0d resets, %0d cut-short writes read back, %0d of them written", env.test_name,
             resets_done, cut, written);
    require(written > 0 && written < cut, "every cut-short write took the same side");
  endtask
endclass

function automatic jt_acl_test_base jt_acl_limit_test_create(string name, jt_acl_env env);
  case (name)
    "out_of_range": begin
      jt_acl_out_of_range_test test = new(env);
      return test;
    end
    "disabled_list": begin
      jt_acl_disabled_list_test test = new(env);
      return test;
    end
    "node_encodings": begin
      jt_acl_node_encodings_test test = new(env);
      return test;
    end
    "bucket_cases": begin
      jt_acl_bucket_cases_test test = new(env);
      return test;
    end
    "command_errors": begin
      jt_acl_command_errors_test test = new(env);
      return test;
    end
    "hold_flight": begin
      jt_acl_hold_flight_test test = new(env);
      return test;
    end
    "first_cycle": begin
      jt_acl_first_cycle_test test = new(env);
      return test;
    end
    "reset_mid": begin
      jt_acl_reset_mid_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
