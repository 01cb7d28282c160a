// Directed tests of the shaper at its limits: reselection, full load, extreme profiles and errors.

// ONE QUEUE AT ITS FASTEST RESELECTION
// An unshaped queue backlogged for 10,000 cycles, with pauses of several lengths started at every
// phase of its 8-cycle period. Every selection must come exactly where the rules put it.
class jt_shp_reselect_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  function bit blocked(longint cycle);
    foreach (pause_rises[position]) begin
      longint fall = (position < pause_falls.size()) ? pause_falls[position] : JT_SHP_NEVER;
      if (cycle >= pause_rises[position] + 1 && cycle <= fall) return 1;
    end
    return 0;
  endfunction

  virtual task run();
    longint slot;
    int queue = 7;
    int lengths[] = '{1, 2, 3, 7, 8, 9, 50, 200};
    longint start;
    longint previous = -1;
    longint longest = 0;
    int checked = 0;
    bring_up_open();
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    backlog(queue, 8);
    env.wait_cycles(100);
    start = env.cycle();
    env.wait_cycles(2000);
    foreach (lengths[position]) begin
      env.wait_cycles(700 + position);
      env.pause_force = 1;
      env.wait_cycles(lengths[position]);
      env.pause_force = 0;
    end
    while (env.cycle() < start + 10000) env.wait_cycles(1);
    stop_backlog(queue);
    env.wait_cycles(20);

    foreach (selections[position]) begin
      longint cycle = selections[position].selection;
      longint expected;
      if (cycle < start) continue;
      if (blocked(cycle))
        env.fail($sformatf("queue %0d selected at t=%0d under a pause", queue, time_of(cycle)));
      if (previous >= 0) begin
        expected = previous + 8;
        while (blocked(expected)) expected++;
        if (cycle != expected)
          env.fail($sformatf("queue %0d selected at t=%0d after t=%0d, expected t=%0d", queue,
                             time_of(cycle), time_of(previous), time_of(expected)));
        if (!blocked(previous + 8) && cycle - previous > longest) longest = cycle - previous;
        checked++;
      end
      previous = cycle;
    end
    check(pause_rises.size() == lengths.size(), $sformatf("%0d pauses seen, %0d made",
                                                           pause_rises.size(), lengths.size()));
    $display("%s: %0d reselections checked", env.test_name, checked);
    check(checked >= 1000, "too few reselections");
    figure("reselection_distance", longest, 12);
    env.final_check();
  endtask
endclass

// EVERY QUEUE BACKLOGGED
// All queues unshaped and backlogged at once: round robin must give every queue the same share and
// the port one dequeue every cycle.
class jt_shp_all_queues_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint slot;
    longint window_start;
    longint window_end;
    longint counts[];
    longint least = JT_SHP_NEVER;
    longint most = 0;
    longint busy = 0;
    bring_up_open();
    refill_max = 1500;

    // Every commit first, so that no commit has to wait for a forced slot behind the backlog
    for (int queue = 0; queue < num_queues; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    for (int queue = 0; queue < num_queues; queue++) backlog(queue, 3);
    env.sb.round_robin_exact = 1;
    env.wait_cycles(2 * num_queues + 100);
    clear_log();
    window_start = env.cycle();
    env.wait_cycles(20 * num_queues + 1000);
    window_end = env.cycle() - 10;
    foreach (refilled[queue]) stop_backlog(queue);

    counts = new[num_queues];
    foreach (selections[position]) begin
      if (selections[position].selection < window_start ||
          selections[position].selection >= window_end)
        continue;
      counts[selections[position].queue]++;
      busy++;
    end
    foreach (counts[queue]) begin
      if (counts[queue] < least) least = counts[queue];
      if (counts[queue] > most) most = counts[queue];
    end
    $display("%s: %0d selections in %0d cycles, %0d to %0d a queue", env.test_name, busy,
             window_end - window_start, least, most);
    figure("idle_cycles", (window_end - window_start) - busy, 0);
    figure("share_spread", most - least, 1);
    env.final_check();
  endtask
endclass

// NODES AND THE PORT ABOVE THEIR RATES
// First one node of 16 backlogged queues above its rate with the port unshaped, then every node
// above the port rate. Passed bytes must stay within the burst, the rate and the allowance of
// D + 1 packets, and the TATs read back must be exactly the sum of the debits.
class jt_shp_over_rate_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // Bytes of the bucket over the window against its bounds, all in 2^-24 clocks.
  function void bound_bytes(string what, jt_shp_bucket bucket, longint bytes, longint from_time,
                            longint to_time);
    jt_shp_tat_t passed = 0;
    jt_shp_tat_t window = jt_shp_bucket::clocks(to_time - from_time);
    jt_shp_tat_t frame = bucket.cost(9216, 0);
    jt_shp_tat_t burst = jt_shp_bucket::clocks(longint'(bucket.tolerance));
    for (longint step = 0; step < bytes; step += 1 << 20) begin
      longint part = (bytes - step > (1 << 20)) ? (1 << 20) : bytes - step;
      passed += bucket.cost(int'(part), 0);
    end
    $display("%s: %s passed %0d bytes in %0d clocks at %f clocks a byte", env.test_name, what,
             bytes, to_time - from_time, bucket.interval());
    check(passed <= burst + window + 8 * frame,
          $sformatf("%s: %0d bytes exceed the burst, the rate and 8 packets", what, bytes));
    check(passed + frame >= window, $sformatf("%s: %0d bytes fall short of the rate", what, bytes));
  endfunction

  virtual task run();
    longint slot;
    longint start_time;
    longint end_time;
    longint bytes_before;
    int node = 1;
    longint tolerance = 2 * (queue_lateness + node_lateness + selection_bound) + 64;
    bring_up_open();
    for (int queue = 0; queue < num_queues; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);

    // ONE NODE
    commit_tracked(JT_SHP_TARGET_NODE, node, shaped(0.5, tolerance), 1, slot);
    start_time = time_of(slot);
    bytes_before = node_bucket[node].bytes;
    for (int queue = node * 16; queue < node * 16 + 16; queue++) backlog(queue, 4);
    env.wait_cycles(50000);
    env.pause_force = 1;
    end_time = time_of(env.cycle());
    env.wait_cycles(20);
    replay_plain(0, WAIT_NODE, "one node");
    bound_bytes("node", node_bucket[node], node_bucket[node].bytes - bytes_before, start_time,
                end_time);
    expect_tat(JT_SHP_TARGET_NODE, node, "one node");
    for (int queue = node * 16; queue < node * 16 + 16; queue++) stop_backlog(queue);
    env.pause_force = 0;
    env.wait_cycles(200);

    // EVERY NODE ABOVE THE PORT
    for (int other = 0; other < num_nodes; other++)
      commit_tracked(JT_SHP_TARGET_NODE, other, shaped(0.25, tolerance), 1, slot);
    commit_tracked(JT_SHP_TARGET_PORT, 0, shaped(1.0 / 3.0, tolerance), 1, slot);
    start_time = time_of(slot);
    bytes_before = port_bucket.bytes;
    for (int queue = 0; queue < num_queues; queue++) backlog(queue, 3);
    env.wait_cycles(50000);
    env.pause_force = 1;
    end_time = time_of(env.cycle());
    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, "every node");
    bound_bytes("port", port_bucket, port_bucket.bytes - bytes_before, start_time, end_time);
    expect_tat(JT_SHP_TARGET_PORT, 0, "every node");
    for (int other = 0; other < num_nodes; other++)
      expect_tat(JT_SHP_TARGET_NODE, other, "every node");
    foreach (refilled[queue]) stop_backlog(queue);
    env.pause_force = 0;
    env.final_check();
  endtask
endclass

// SLOWEST INTERVAL WITH THE LONGEST HEAD
// M = 2^18 - 1 and E = 31 with a 16,383-byte head and an adjustment of +31 put the queue about
// 5.5e11 clocks in debt. Its entry is examined on every turn of the calendar and must stay there.
class jt_shp_slowest_test extends jt_shp_trial_test;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint slot;
    int queue = 3;
    jt_shp_profile_s slowest = make_profile(262143, 31, 0, 0);
    longint span = 32 * longint'(env.cal_slots);
    jt_shp_tat_t seen;
    bit [4:0] flags;
    bring_up_open();
    commit_tracked(JT_SHP_TARGET_NODE, 0, make_profile(0, 0, 0, 31), 1, slot);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, slowest, 1, slot);
    env.qm.push_packet(queue, 16383, env.cycle());
    env.qm.push_packet(queue, 16383, env.cycle());
    wait_dequeues(queue, 1, 200, "slowest");

    // Each turn of the calendar the entry must be put back.
    for (int turn = 0; turn < 12; turn++) begin
      env.wait_cycles(int'(span / 2 + $urandom_range(0, span)));
      replay_plain(0, WAIT_NONE, "slowest");
      read_tat(JT_SHP_TARGET_QUEUE, queue, seen, flags);
      if (seen !== queue_bucket[queue].tat)
        env.fail($sformatf("TAT read %s, own bucket %s", jt_shp_tat_text(seen), jt_shp_tat_text(
                           queue_bucket[queue].tat)));
      if (flags[JT_SHP_FLAG_OK] || !flags[JT_SHP_FLAG_CALENDAR] || !flags[JT_SHP_FLAG_HEAD])
        env.fail($sformatf("turn %0d: flags %05b, expected head and calendar without ok", turn,
                           flags));
    end
    check(dequeue_count[queue] == 1, $sformatf("queue dequeued %0d times in debt",
                                               dequeue_count[queue]));
    check(queue_bucket[queue].wake() > time_of(env.cycle()) + (longint'(1) << 38),
          "debt shorter than expected");

    // A refill releases the second head.
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, slowest, 1, slot);
    wait_dequeues(queue, 2, 8 + queue_lateness + selection_bound, "after the refill");
    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, "slowest");
    expect_tat(JT_SHP_TARGET_QUEUE, queue, "after the refill");
    env.final_check();
  endtask
endclass

// TOLERANCE BELOW THE CALENDAR LATENESS
// Probe queues with tolerances of zero and of half the lateness bound wake through a calendar
// kept busy by fast queues. Each wake may cost them at most the lateness bound less the tolerance
// (plus the selection bound, since other nodes compete for the port).
class jt_shp_small_tolerance_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint slot;
    int fast_count = num_queues / 2;
    real fast_interval = real'(fast_count) / 0.9 / 64.0;
    int probes[2] = '{num_queues - 1, num_queues - 17};
    longint tolerances[2];
    longint start;
    bring_up_open();
    tolerances[0] = 0;
    tolerances[1] = queue_lateness / 2;
    for (int queue = 0; queue < fast_count; queue++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(fast_interval, 0), 1, slot);
      backlog(queue, 4, 64);
    end
    foreach (probes[position]) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, probes[position], shaped(4.0, tolerances[position]), 1,
                     slot);
    end
    start = env.cycle();
    foreach (probes[position]) backlog(probes[position], 4, 64);
    env.wait_cycles(plusarg("CYCLES", 60000));
    foreach (refilled[queue]) stop_backlog(queue);
    replay_plain(start, WAIT_QUEUE, "small tolerance");

    foreach (probes[position]) begin
      jt_shp_bucket bucket = queue_bucket[probes[position]];
      longint lost = longint'(bucket.credit_lost >>> 24);
      longint per_wake = (bucket.floors > 1) ? lost / (bucket.floors - 1) : 0;
      $display("%s: probe %0d tolerance %0d: %0d packets, %0d floors, %0d clocks of credit lost",
               env.test_name, probes[position], tolerances[position], bucket.packets,
               bucket.floors, lost);
      figure($sformatf("credit_loss_per_wake_tolerance_%0d", tolerances[position]),
             worst_loss(probes[position], tolerances[position]),
             queue_lateness + selection_bound - tolerances[position] + 1);
      check(per_wake <= queue_lateness + selection_bound, "average loss above the bound");
    end
    env.final_check();
  endtask

  // Worst single loss of the probe, replayed again from the log with a fresh bucket.
  function longint worst_loss(int queue, longint tolerance);
    jt_shp_bucket bucket = new();
    longint worst = 0;
    int seen = 0;
    bucket.set_profile(shaped(4.0, tolerance));
    foreach (selections[position]) begin
      jt_shp_tat_t lost;
      if (selections[position].queue != queue) continue;
      lost = bucket.debit(selections[position].length, 0, time_of(selections[position].selection),
                          selections[position].selection);
      if (seen++ != 0 && longint'(lost >>> 24) > worst) worst = longint'(lost >>> 24);
    end
    return worst;
  endfunction
endclass

// COMMITS IN EVERY STATE OF THE QUEUE AND NODE
// Commits to a queue waiting on the calendar, and to a node with dequeues in flight. Commits that
// land while a queue's own dequeue is in flight are in the commit and dequeue test.
class jt_shp_commit_states_test extends jt_shp_trial_test;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // Waits for the queue's next dequeue and checks it against the expected wake.
  task next_dequeue(int queue, longint count, longint wake_time, string what, longint extra = 0);
    longint limit = env.sb.epoch + wake_time + queue_lateness + node_lateness + selection_bound + 8 +
        extra;
    while (dequeue_count[queue] == count && env.cycle() < limit + 10) env.wait_cycles(1);
    if (dequeue_count[queue] == count) begin
      env.fail($sformatf("%s: queue %0d due at t=%0d not dequeued by t=%0d", what, queue,
                         wake_time, time_of(limit)));
      while (dequeue_count[queue] == count && env.cycle() < limit + 64 * env.cal_slots)
        env.wait_cycles(1);
      if (dequeue_count[queue] != count)
        $display("%s: %s: queue %0d selected at t=%0d, %0d clocks after its due time",
                 env.test_name, what, queue, time_of(last_selection[queue]), time_of(
                 last_selection[queue]) - wake_time);
      return;
    end
    if (dequeue_count[queue] > count + 1)
      env.fail($sformatf("%s: queue %0d dequeued %0d times", what, queue, dequeue_count[queue] -
                         count));
    if (time_of(last_selection[queue]) < wake_time)
      env.fail($sformatf("%s: queue %0d selected at t=%0d, wake t=%0d", what, queue, time_of(
                         last_selection[queue]), wake_time));
  endtask

  // A queue in debt gets commits without refill (its wake must not move), then one with refill
  // (it must be released at the write-back).
  task calendar_wait(int queue);
    longint slot;
    longint wake_time;
    longint count;
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(10.0, 0), 1, slot);
    repeat (3) env.qm.push_packet(queue, 1000, env.cycle());
    wait_dequeues(queue, dequeue_count[queue] + 1, 100, "first");
    env.wait_cycles(10);
    replay_plain(0, WAIT_NONE, "waiting");
    wake_time = queue_bucket[queue].wake();
    count = dequeue_count[queue];
    env.wait_cycles(2000);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(10.0, 0), 0, slot);
    env.wait_cycles(2000);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(1.0, 0), 0, slot);
    check(queue_bucket[queue].wake() == wake_time, "own bucket moved without refill");
    next_dequeue(queue, count, wake_time, "commits without refill");
    env.wait_cycles(10);
    replay_plain(0, WAIT_NONE, "waiting");
    env.wait_cycles(200);
    count = dequeue_count[queue];
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(1.0, 0), 1, slot);
    next_dequeue(queue, count, time_of(slot) + 8, "commit with refill");
    env.wait_cycles(1500);
    replay_plain(0, WAIT_NONE, "waiting");
    expect_tat(JT_SHP_TARGET_QUEUE, queue, "waiting");
  endtask

  // A queue parked on the calendar (first interval) is refilled while in debt and dequeued at a
  // second interval, which gives it a wake ahead of its old entry. A commit without refill then
  // sets a third interval, whose debit gives a wake beyond the old entry.
  task wake_moved(int queue, real first, real second, real third);
    longint slot;
    longint wake_time;
    longint count;
    string what = $sformatf("queue %0d at %0.0f, %0.0f, %0.0f clocks a byte", queue, first, second,
                            third);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(first, 0), 1, slot);
    repeat (4) env.qm.push_packet(queue, 100, env.cycle());
    wait_dequeues(queue, dequeue_count[queue] + 1, 100, what);
    env.wait_cycles(500);
    count = dequeue_count[queue];
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(second, 0), 1, slot);
    next_dequeue(queue, count, time_of(slot) + 8, {what, ": refilled"});
    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, what);
    wake_time = queue_bucket[queue].wake();
    count = dequeue_count[queue];
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(third, 0), 0, slot);

    // The refill left the old entry in place, so until it comes up a wake may be late by one
    // calendar span more than the bound.
    next_dequeue(queue, count, wake_time, {what, ": nearer wake"}, 32 * env.cal_slots);
    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, what);
    wake_time = queue_bucket[queue].wake();
    next_dequeue(queue, count + 1, wake_time, {what, ": farther wake"}, 32 * env.cal_slots);
    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, what);
    expect_tat(JT_SHP_TARGET_QUEUE, queue, what);
  endtask

  // A shaped node under traffic gets commits whose slots fall among its dequeues in flight.
  task node_window(int node);
    longint slot;
    int near_window = 0;
    for (int member = node * 16; member < node * 16 + 16; member++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, member, make_profile(0, 0, 0, 0), 1, slot);
      backlog(member, 4, 64);
    end
    env.host.random_timing = 1;
    for (int round = 0; round < 40; round++) begin
      jt_shp_profile_s profile = shaped(round[1] ? 0.015 : 0.03, $urandom_range(0, 40),
                                        $urandom_range(0, 63) - 32);
      replay_plain(0, WAIT_NONE, "node commits");
      env.commit(JT_SHP_TARGET_NODE, node, profile, round[0]);
      wait_slot(slot);
      replay(0, JT_SHP_TARGET_NODE, node, profile, round[0], slot, WAIT_NONE,
             $sformatf("node commit %0d", round));
      foreach (selections[position])
      if (selections[position].queue / 16 == node && selections[position].selection < slot &&
          selections[position].selection >= slot - 7) begin
        near_window++;
        break;
      end
      env.wait_cycles($urandom_range(50, 400));
    end
    $display("%s: %0d of 40 node commits had a dequeue of the node in flight", env.test_name,
             near_window);
    check(near_window >= 10, "too few node commits met a dequeue in flight");
    for (int member = node * 16; member < node * 16 + 16; member++) stop_backlog(member);
  endtask

  virtual task run();
    bring_up_open();
    env.host.random_timing = 0;
    calendar_wait(40 % num_queues);
    node_window(1);
    env.final_check();
  endtask
endclass

// WAKE MOVED BY A REFILL
// A parked queue is refilled and then takes a nearer wake than its old calendar entry, then a
// farther one. Old entries within the calendar span and beyond it are both tried.
class jt_shp_wake_moved_test extends jt_shp_commit_states_test;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    real span = 32.0 * env.cal_slots;
    bring_up_open();
    env.host.random_timing = 0;
    wake_moved(41 % num_queues, 0.7 * span / 100.0, 10.0, 80.0);
    wake_moved(42 % num_queues, 2.5 * span / 100.0, 10.0, 80.0);
    wake_moved(43 % num_queues, 9.0 * span / 100.0, 5.0, 2.0 * span / 100.0);
    env.final_check();
  endtask
endclass

// UNSHAPED LEVELS AND PORT CHANGES
// Debt left by a shaped profile survives a commit to M = 0 without refill at the queue, the node
// and the port. Adjustments push the cost to zero and to its top. Then the port profile changes
// under traffic.
class jt_shp_unshaped_test extends jt_shp_commit_states_test;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // The target goes into debt through one packet of the queue, is made unshaped without refill,
  // and the queue's second packet must wait for the old wake.
  task debt_kept(int target, int index, int queue);
    longint slot;
    longint wake_time;
    longint count;
    string what = $sformatf("%s %0d", jt_shp_target_name(target), index);
    commit_tracked(target, index, shaped(20.0, 0), 1, slot);
    repeat (4) env.qm.push_packet(queue, 500, env.cycle());
    wait_dequeues(queue, dequeue_count[queue] + 1, 100, what);
    env.wait_cycles(10);
    replay_plain(0, WAIT_NONE, what);
    wake_time = bucket_of(target, index).wake();
    env.wait_cycles(1000);
    count = dequeue_count[queue];
    commit_tracked(target, index, make_profile(0, 0, 0, 0), 0, slot);
    next_dequeue(queue, count, wake_time, {what, " unshaped without refill"});
    wait_dequeues(queue, dequeue_count[queue] + 2, 40, {what, " unshaped"});
    env.wait_cycles(10);
    replay_plain(0, WAIT_NONE, what);
    expect_tat(target, index, what);
  endtask

  virtual task run();
    longint slot;
    bring_up_open();
    for (int queue = 0; queue < 32; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    debt_kept(JT_SHP_TARGET_QUEUE, 2, 2);
    debt_kept(JT_SHP_TARGET_NODE, 1, 17);
    debt_kept(JT_SHP_TARGET_PORT, 0, 5);

    // ADJUSTMENTS
    commit_tracked(JT_SHP_TARGET_NODE, 1, make_profile(0, 0, 0, -32), 1, slot);
    commit_tracked(JT_SHP_TARGET_QUEUE, 18, shaped(1.0, 0), 1, slot);
    for (int length = 0; length <= 40; length++) env.qm.push_packet(18, length, env.cycle());
    wait_dequeues(18, dequeue_count[18] + 41, 2000, "adjust -32");
    commit_tracked(JT_SHP_TARGET_NODE, 1, make_profile(0, 0, 0, 31), 1, slot);
    for (int length = 0; length <= 4; length++) env.qm.push_packet(18, length * 4095, env.cycle());
    wait_dequeues(18, dequeue_count[18] + 5, 200000, "adjust +31");
    env.wait_cycles(10);
    replay_plain(0, WAIT_NONE, "adjustments");
    expect_tat(JT_SHP_TARGET_QUEUE, 18, "adjustments");

    // PORT CHANGES UNDER TRAFFIC
    for (int queue = 0; queue < 32; queue++) backlog(queue, 3);
    for (int round = 0; round < 30; round++) begin
      jt_shp_profile_s profile;
      int adjust = $urandom_range(0, 63) - 32;
      if (round % 5 == 4) profile = make_profile(0, 0, $urandom_range(0, 5000), adjust);
      else profile = shaped(0.01 * (50.0 ** ($urandom_range(0, 1000) / 1000.0)),
                            $urandom_range(0, 3000), adjust);
      replay_plain(0, WAIT_NONE, "port changes");
      env.commit(JT_SHP_TARGET_PORT, 0, profile, $urandom_range(0, 1));
      wait_slot(slot);
      replay(0, JT_SHP_TARGET_PORT, 0, profile, env.command_op.opcode == JT_SHP_OP_COMMIT_REFILL,
             slot, WAIT_NONE, $sformatf("port change %0d", round));
      env.wait_cycles($urandom_range(100, 800));
    end
    foreach (refilled[queue]) stop_backlog(queue);
    env.final_check();
  endtask
endclass

// ILLEGAL AND ZERO-LENGTH HEADS
// Duplicates and heads beyond the queue count under traffic, with zero-length packets, and the
// counts read and cleared along the way. Saturation at 2^32 - 1 needs that many heads and is not
// simulated.
class jt_shp_error_heads_test extends jt_shp_directed_base;
  longint range_seen;

  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual function void seen_head(longint cycle, int queue, int length);
    if (queue >= num_queues) range_seen++;
  endfunction

  virtual task run();
    longint slot;
    bit [31:0] data;
    bit [1:0] resp;
    bring_up_open();
    for (int queue = 0; queue < 16; queue++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, (queue < 8) ? make_profile(0, 0, 0, 0) :
                         shaped(0.5, 5000), 1, slot);
      backlog(queue, 4, (queue % 4 == 0) ? 0 : -1);
    end
    for (int round = 0; round < 6; round++) begin
      env.qm.duplicate_percent = 5 + 10 * round;
      env.qm.range_percent = (num_queues < 4096) ? 5 + 5 * round : 0;
      env.wait_cycles(5000);
      env.qm.illegal_hold = 1;
      env.wait_cycles(24);
      env.read_reg(JT_SHP_REG_RANGE_COUNT, data, resp);
      check(longint'(data) == range_seen, $sformatf("RANGE_COUNT %0d, %0d offered", data,
                                                    range_seen));
      if (round[0]) begin
        env.write_reg(JT_SHP_REG_RANGE_COUNT, 32'hFFFF_FFFF, 4'hF, resp);
        range_seen = 0;
      end
      env.qm.illegal_hold = 0;
      env.check_counts(round[0]);
    end
    $display("%s: %0d duplicate and %0d range heads offered; saturation at 2^32 - 1 not simulated",
             env.test_name, env.qm.duplicates_sent, env.qm.ranges_sent);
    env.qm.duplicate_percent = 0;
    env.qm.range_percent = 0;
    foreach (refilled[queue]) stop_backlog(queue);
    env.final_check();
  endtask
endclass

// PAUSE UNDER FULL TRAFFIC
// With every cycle selecting, the last selection before a pause is in its first high cycle and
// the first after it in the cycle after it falls. A pause longer than every tolerance lets the
// shaped queues pass no more than their bursts after it.
class jt_shp_pause_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint slot;
    int lengths[] = '{1, 2, 3, 5, 8, 13, 50, 300};
    longint burst_start;
    bring_up_open();
    for (int queue = 0; queue < 32; queue++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
      backlog(queue, 4);
    end
    env.wait_cycles(200);
    foreach (lengths[position]) begin
      longint rise;
      longint fall;
      bit at_rise = 0;
      bit after_fall = 0;
      env.pause_force = 1;
      env.wait_cycles(lengths[position]);
      env.pause_force = 0;
      env.wait_cycles(30);
      rise = pause_rises[$];
      fall = pause_falls[$];
      foreach (selections[entry]) begin
        longint cycle = selections[entry].selection;
        if (cycle == rise) at_rise = 1;
        if (cycle == fall + 1) after_fall = 1;
        if (cycle > rise && cycle <= fall)
          env.fail($sformatf("selection at t=%0d in a pause from t=%0d to t=%0d", time_of(cycle),
                             time_of(rise), time_of(fall)));
      end
      check(at_rise, $sformatf("no selection in the first pause cycle t=%0d (dequeue at p + 5)",
                               time_of(rise)));
      check(after_fall, $sformatf("no selection at t=%0d, the cycle after the pause fell",
                                  time_of(fall + 1)));
      clear_log();
      env.wait_cycles(100);
    end

    // PAUSE LONGER THAN EVERY TOLERANCE
    foreach (refilled[queue]) stop_backlog(queue);
    env.wait_cycles(400);
    for (int queue = 0; queue < 4; queue++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(1.0 + queue, 100 * queue), 1, slot);
      backlog(queue, 6, 64 + 32 * queue);
    end
    commit_tracked(JT_SHP_TARGET_NODE, 0, shaped(0.1, 200), 1, slot);
    env.wait_cycles(2000);
    replay_plain(0, WAIT_NONE, "before the long pause");
    env.pause_force = 1;
    env.wait_cycles(5000);
    env.pause_force = 0;
    env.wait_cycles(300);
    burst_start = pause_falls[$];
    replay_plain(0, WAIT_NONE, "after the long pause");
    for (int queue = 0; queue < 4; queue++) begin
      longint count = 0;
      longint allowed = (100 * queue + 300) / ((64 + 32 * queue) * (1 + queue)) + 1;
      foreach (selections[entry])
      if (selections[entry].queue == queue && selections[entry].selection > burst_start &&
          selections[entry].selection <= burst_start + 300)
        count++;
      check(count <= allowed, $sformatf("queue %0d passed %0d packets after the pause, %0d allowed",
                                        queue, count, allowed));
    end
    foreach (refilled[queue]) stop_backlog(queue);
    env.final_check();
  endtask
endclass

// RESET UNDER TRAFFIC
// Reset falls under mixed traffic with a status read, then a profile write, in the first cycle
// after it. Heads keep arriving through init, and nothing may leave before a profile is committed.
class jt_shp_reset_traffic_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    quiet();
    start_monitor();
    env.bring_up();
    pick_hot(4);
    for (int round = 0; round < 3; round++) begin
      longint count;
      env.configure_all(JT_SHP_RATE_MIXED, num_queues);
      env.qm.enabled = 1;
      env.qm.arrival_percent = 40;
      env.start_host_traffic(40);
      env.wait_cycles(3000 + $urandom_range(0, 2000));
      env.reset_dut($urandom_range(1, 6), 1 + round % 2);
      count = busy_port_cycles;
      env.wait_init();
      env.wait_cycles(200);
      check(busy_port_cycles == count, $sformatf("%0d dequeues before any commit after reset",
                                                 busy_port_cycles - count));
    end
    env.configure_all(JT_SHP_RATE_UNSHAPED, num_queues);
    env.wait_cycles(3000);
    env.final_check();
  endtask
endclass
