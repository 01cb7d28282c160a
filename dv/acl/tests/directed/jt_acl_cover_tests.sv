// Directed tests for cover points that random traffic reaches only by chance.

// ROW MATCHES
// A list whose root is a leaf on one row, with every way in its mask. For each count from
// none to every way, that many ways hold a rule that matches any key, and the others hold an
// invalid rule or one whose port range is empty. The best rule of the matching ways must win,
// and with none the list default is the result.
class jt_acl_row_matches_test extends jt_acl_limit_base;
  int keys_per_case = 16;
  int rounds;

  function new(jt_acl_env env);
    super.new(env);
  endfunction

  function tb_rule_t never_matches(int rule_priority, int rule_id);
    tb_rule_t rule = catch_all(rule_priority, rule_id);
    if ($urandom_range(0, 1)) rule.valid = 0;
    else if ($urandom_range(0, 1)) begin
      rule.src_port_low  = 16'hFFFF;
      rule.src_port_high = 16'h0000;
    end else begin
      rule.dst_port_low  = 16'd2;
      rule.dst_port_high = 16'd1;
    end
    return rule;
  endfunction

  task run_case(int row, int matching, bit [15:0] list_default);
    int ways[$];
    int best_id = -1;
    int best_priority = 0;
    string label;
    for (int way = 0; way < build.ways; way++) ways.push_back(way);
    ways.shuffle();

    // ROW CONTENTS
    // Priorities are drawn apart, so the best rule is the one with the lowest.
    foreach (ways[i]) begin
      int rule_id = 1 + ways[i];
      int rule_priority = 100 + 10 * $urandom_range(0, 50) + ways[i];
      if (i < matching) begin
        write_rule(TABLE_BUCKET, bucket_index(row, ways[i]), catch_all(rule_priority, rule_id));
        if (best_id < 0 || rule_priority < best_priority) begin
          best_id = rule_id;
          best_priority = rule_priority;
        end
      end else
        write_rule(TABLE_BUCKET, bucket_index(row, ways[i]), never_matches(
                   $urandom_range(0, 99), rule_id));
    end
    settle();

    // KEYS
    label = $sformatf("%0d of %0d ways match", matching, build.ways);
    repeat (keys_per_case) begin
      if (best_id < 0) send(miss_probe(random_key(0), list_default, 0, label));
      else send(hit_probe(random_key(0), best_id, label));
    end
    wait_sent();
  endtask

  virtual task run();
    bit [15:0] list_default = 16'($urandom);
    int row = build.rows / 2 + 1;
    int all_mask = (1 << build.ways) - 1;
    env.wait_released();
    for (int list = 1; list < build.num_lists; list++) source.filler_lists.push_back(list);
    env.valid_percent = 90;
    env.idle_every = 12;
    env.start_traffic();
    for (int way = 0; way < build.ways; way++) write_result(1 + way, 16'($urandom));
    write_root(0, leaf_word(row, all_mask), list_default, 0);
    settle();

    // EVERY COUNT, TWICE, IN A RANDOM ORDER
    for (int round = 0; round < 2; round++) begin
      int counts[$];
      for (int matching = 0; matching <= build.ways; matching++) counts.push_back(matching);
      counts.shuffle();
      foreach (counts[i]) run_case(row, counts[i], list_default);
      rounds++;
    end

    finish();
    for (int matching = 0; matching <= build.ways; matching++)
      require(env.coverage.row_match_hits[matching] != 0, $sformatf(
              "no lookup met %0d matching ways", matching));
    require(env.sb.unknown_results == 0, "a lookup met an unwritten entry");
    $display("%s: every count of matching ways from 0 to %0d, %0d rounds", env.test_name,
             build.ways, rounds);
  endtask
endclass

function automatic jt_acl_test_base jt_acl_cover_test_create(string name, jt_acl_env env);
  case (name)
    "row_matches": begin
      jt_acl_row_matches_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
