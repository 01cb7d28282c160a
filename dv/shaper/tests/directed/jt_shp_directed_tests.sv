// Directed top-level tests of the shaper: ops that meet on one queue or node, limits and errors.

// Trials on one queue or node: packets and a command placed at chosen cycles.
virtual class jt_shp_trial_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // Cycles from a command write to its slot while nothing is selectable.
  task command_lag(int queue, output longint lag);
    longint start;
    longint slot;
    bit okay;
    start = env.cycle();
    env.command(JT_SHP_OP_READ, JT_SHP_TARGET_QUEUE, queue, okay);
    wait_slot(slot);
    lag = slot - start;
    $display("%s: command write to slot %0d cycles", env.test_name, lag);
  endtask

  // Waits until the queue and its node are due with their flags settled and the queue is empty.
  task wait_quiet(int queue);
    longint guard = 0;
    forever begin
      longint due_cycle = env.sb.epoch + max_of(queue_bucket[queue].wake() + queue_lateness,
                                                node_bucket[queue / 16].wake() + node_lateness);
      if (env.cycle() > due_cycle + 16 && env.cycle() > last_selection[queue] + 16 &&
          env.qm.fifo[queue].size() == 0 && !env.qm.outstanding[queue])
        break;
      env.wait_cycles(1);
      if (++guard > 2_000_000) begin
        env.fail($sformatf("queue %0d never went quiet", queue));
        break;
      end
    end
  endtask

  // Waits until the cycle count reaches the given cycle.
  task wait_until(longint cycle);
    while (env.cycle() < cycle) env.wait_cycles(1);
  endtask
endclass

// COMMIT AND DEQUEUE OF ONE QUEUE
// Each trial offers two heads and commits the other of two profiles, with or without refill, so
// that the first selection lands from about 16 cycles before the slot to 16 after it.
class jt_shp_h1_commit_dequeue_test extends jt_shp_trial_test;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    int queue = 5;
    jt_shp_profile_s profiles[2];
    int current = 0;
    longint slot;
    longint lag;
    int before_seen[9];
    int after_seen[9];
    bit okay;
    bring_up_open();
    profiles[0] = shaped(4.0, 0);
    profiles[1] = shaped(2.5, 0);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, profiles[0], 1, slot);
    env.host.random_timing = 0;
    command_lag(queue, lag);

    for (int refill = 0; refill < 2; refill++) begin
      for (int offset = -16; offset <= 16; offset++) begin
        int next = 1 - current;
        longint start;
        longint count;
        longint found[$];
        int lengths[$];
        wait_quiet(queue);
        env.stage(profiles[next]);
        start = env.cycle();
        count = dequeue_count[queue];
        env.qm.push_packet(queue, 100, start + 20 + lag + ((offset > 0) ? offset : 0));
        env.qm.push_packet(queue, 100, start);
        wait_until(start + 20 + ((offset < 0) ? -offset : 0));
        env.command(refill ? JT_SHP_OP_COMMIT_REFILL : JT_SHP_OP_COMMIT, JT_SHP_TARGET_QUEUE, queue,
                    okay);
        if (!okay) begin
          env.fail("commit refused");
          continue;
        end
        wait_dequeues(queue, count + 2, 4000, $sformatf("offset %0d", offset));
        wait_slot(slot);
        replay(start, JT_SHP_TARGET_QUEUE, queue, profiles[next], refill, slot, WAIT_QUEUE,
               $sformatf("refill %0d offset %0d", refill, offset));
        selections_of(queue, start, found, lengths);
        if (found.size() != 0) begin
          longint distance = found[0] - slot;
          if (distance >= 1 && distance <= 8) before_seen[distance]++;
          if (-distance >= 1 && -distance <= 8) after_seen[-distance]++;
        end
        current = next;
      end
    end

    // Both orders at every distance from 1 to 8 cycles
    for (int distance = 1; distance <= 8; distance++) begin
      check(before_seen[distance] != 0, $sformatf("no selection %0d cycles after a slot",
                                                  distance));
      check(after_seen[distance] != 0, $sformatf("no slot %0d cycles after a selection",
                                                 distance));
    end
    env.host.random_timing = 1;
    expect_tat(JT_SHP_TARGET_QUEUE, queue, "after the trials");
    env.final_check();
  endtask
endclass

// WRITE-BACKS AROUND THE CALENDAR WALK
// Without commits: a lone queue and a backlogged node whose debts end from zero to a few hundred
// clocks after each write-back. With commits: a commit to a queue or a node in debt placed at
// every cycle from 48 before its wake to 80 after it, then in coarser steps past the lateness
// bound.
class jt_shp_h2_walk_test extends jt_shp_trial_test;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  task queue_trains(int queue);
    longint start = env.cycle();
    longint total = 0;
    int count = 0;
    longint longest = ((queue_lateness < 400) ? queue_lateness : 400) + 80;
    for (int length = 0; length <= longest; length++) begin
      env.qm.push_packet(queue, length, start);
      total += length + 16;
      count++;
    end
    wait_dequeues(queue, count, total + count * (queue_lateness + 16), "queue trains");
    replay_plain(start, WAIT_QUEUE, "queue trains");
    env.wait_cycles(16);
    expect_tat(JT_SHP_TARGET_QUEUE, queue, "queue trains");
  endtask

  task node_trains(int node);
    longint start = env.cycle();
    for (int queue = node * 16; queue < node * 16 + 16; queue++)
      repeat (24) env.qm.push_packet(queue, $urandom_range(0, 40), start);
    for (int queue = node * 16; queue < node * 16 + 16; queue++)
      wait_dequeues(queue, 24, 100000, "node trains");
    replay_plain(start, WAIT_NODE, "node trains");
    env.wait_cycles(16);
    expect_tat(JT_SHP_TARGET_NODE, node, "node trains");
  endtask

  // One dequeue puts the entity 600 clocks in debt, a command lands near its wake, and a second
  // packet waits for it.
  task commit_sweep(int target, int index, int queue, longint lateness_limit);
    jt_shp_profile_s profile = shaped(1.0, 0);
    longint lag;
    longint nearest = 1 << 30;
    longint farthest = -(1 << 30);
    int trial = 0;
    command_lag(queue, lag);
    for (longint offset = -48; offset <= lateness_limit + 16;
         offset += (offset < 80) ? 1 : 1 + lateness_limit / 64) begin
      bit refill = trial[0];
      longint start;
      longint count;
      longint wake_cycle;
      longint slot;
      bit okay;
      string what = $sformatf("%s %0d, commit at wake %0d", jt_shp_target_name(target), index,
                              offset);
      wait_quiet(queue);
      start = env.cycle();
      count = dequeue_count[queue];
      env.qm.push_packet(queue, 600, start);
      env.qm.push_packet(queue, 100, start);
      wait_dequeues(queue, count + 1, 1000, what);
      replay_plain(start, WAIT_QUEUE, what);
      wake_cycle = env.sb.epoch + bucket_of(target, index).wake();
      env.stage(profile);
      if (env.cycle() > wake_cycle + offset - lag) begin
        env.fail($sformatf("%s: too late to place the command", what));
        continue;
      end
      wait_until(wake_cycle + offset - lag);
      env.command(refill ? JT_SHP_OP_COMMIT_REFILL : JT_SHP_OP_COMMIT, target, index, okay);
      if (!okay) begin
        env.fail({what, ": commit refused"});
        continue;
      end
      wait_dequeues(queue, count + 2, 2000, what);
      wait_slot(slot);
      if (slot - wake_cycle < nearest) nearest = slot - wake_cycle;
      if (slot - wake_cycle > farthest) farthest = slot - wake_cycle;
      replay(start, target, index, profile, refill, slot, WAIT_QUEUE, what);
      trial++;
    end
    $display("%s: %s %0d commits from %0d to %0d cycles after the wake", env.test_name,
             jt_shp_target_name(target), index, nearest, farthest);
    check(nearest <= -40 && farthest >= lateness_limit,
          $sformatf("commits to %s %0d did not span the walk", jt_shp_target_name(target), index));
  endtask

  virtual task run();
    longint slot;
    int queue_a = 20;
    int queue_b = 21;
    int node_a = 2;
    int node_b = 3;
    bring_up_open();
    env.host.random_timing = 0;
    commit_tracked(JT_SHP_TARGET_QUEUE, queue_a, shaped(1.0, 0), 1, slot);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue_b, shaped(1.0, 0), 1, slot);
    commit_tracked(JT_SHP_TARGET_NODE, node_a, shaped(1.0, 0), 1, slot);
    commit_tracked(JT_SHP_TARGET_NODE, node_b, shaped(1.0, 0), 1, slot);
    for (int queue = node_a * 16; queue < node_a * 16 + 16; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    commit_tracked(JT_SHP_TARGET_QUEUE, node_b * 16, make_profile(0, 0, 0, 0), 1, slot);

    queue_trains(queue_a);
    node_trains(node_a);
    commit_sweep(JT_SHP_TARGET_QUEUE, queue_b, queue_b, queue_lateness);
    commit_sweep(JT_SHP_TARGET_NODE, node_b, node_b * 16, node_lateness);
    $display("%s: worst wait once due %0d cycles over %0d dequeues", env.test_name, worst_delay,
             replayed);
    env.host.random_timing = 1;
    env.final_check();
  endtask
endclass

// CALENDAR UNDER LOAD
// Fast queues in three quarters of the nodes keep about 0.9 calendar inserts a clock (+LOAD in
// percent of one dequeue a clock), slow queues with full-size heads wake beyond the calendar span,
// and the port is unshaped. The wait of every shaped queue from its due time to its selection is
// measured from outside. Below full load the fast queues must also keep their rates.
class jt_shp_h3_calendar_test extends jt_shp_directed_base;
  int fast_count;
  real fast_interval;
  longint fast_tolerance;

  function new(jt_shp_env env);
    super.new(env);
  endfunction

  virtual task run();
    longint slot;
    longint cycles = plusarg("CYCLES", (num_queues <= 64) ? 60000 : 300000);
    int load = plusarg("LOAD", 90);
    longint span = 32 * longint'(env.cal_slots);
    longint start;
    longint end_time;
    longint worst_fast = 0;
    longint worst_floors = 0;
    longint limit;
    int slow_first;

    bring_up_open();
    fast_count = num_queues * 3 / 4;
    slow_first = fast_count;

    // PROFILES
    // Fast queues: 64-byte packets, 0.9 dequeues a clock over all of them, and a tolerance above
    // the worst wait so that lateness costs them nothing.
    fast_interval = real'(fast_count) / (load / 100.0) / 64.0;
    fast_tolerance = queue_lateness + selection_bound + 16;
    for (int queue = 0; queue < fast_count; queue++)
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(fast_interval, fast_tolerance), 1, slot);
    for (int queue = slow_first; queue < num_queues - 1; queue++) begin
      real share = real'(queue - slow_first) / (num_queues - slow_first);
      real wake_clocks = real'(span) * (1.5 + 8.0 * share);
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, shaped(wake_clocks / 9216.0, 0), 1, slot);
    end
    commit_tracked(JT_SHP_TARGET_QUEUE, num_queues - 1, shaped(2.0, 0), 1, slot);

    // TRAFFIC
    start = env.cycle();
    for (int queue = 0; queue < fast_count; queue++) backlog(queue, 4, 64);
    for (int queue = slow_first; queue < num_queues - 1; queue++) backlog(queue, 3, 9216);
    backlog(num_queues - 1, 4, 64);
    env.wait_cycles(int'(cycles));
    foreach (refilled[queue]) stop_backlog(queue);
    end_time = time_of(env.cycle());
    replay_plain(start, WAIT_QUEUE, "calendar load");
    limit = queue_lateness + selection_bound;

    // FAST QUEUE RATES
    // Once in debt a fast queue must lose no credit to the floor, and from its first dequeue it
    // must pass its rate less one packet and the wait bound.
    for (int queue = 0; queue < fast_count; queue++) begin
      jt_shp_bucket bucket = queue_bucket[queue];
      longint first = -1;
      longint shortfall;
      foreach (selections[position])
      if (selections[position].queue == queue) begin
        first = time_of(selections[position].selection);
        break;
      end
      if (first < 0) begin
        env.fail($sformatf("fast queue %0d never dequeued", queue));
        continue;
      end
      worst_floors = max_of(worst_floors, bucket.debt_floors);
      shortfall = longint'(real'(end_time - first) / bucket.interval()) - longint'(
          (bucket.packets - 1) * 64);
      worst_fast = max_of(worst_fast, shortfall);
    end
    figure("queue_wait_after_due", worst_delay, limit);
    if (load < 100) begin
      figure("fast_queue_lateness_losses", worst_floors, 0);
      figure("fast_queue_shortfall_bytes", worst_fast,
             64 + longint'(real'(limit) / fast_interval) + 1);
    end else begin
      $display("%s: fast queues offered %0d%% of the port, so their rates are not checked",
               env.test_name, load);
    end
    $display("%s: %0d dequeues replayed, %0d slow queue dequeues", env.test_name, replayed,
             slow_dequeues(slow_first));
    env.final_check();
  endtask

  function longint slow_dequeues(int slow_first);
    longint total = 0;
    for (int queue = slow_first; queue < num_queues - 1; queue++) total += dequeue_count[queue];
    return total;
  endfunction
endclass

// DISABLE UNDER FULL TRAFFIC
// Every queue is unshaped and backlogged. A node and a queue are disabled in turn: nothing of
// theirs may be selected after the slot of the commit. Once enabled again, every one of their
// queues must be chosen within the selection bound.
class jt_shp_h4_disable_test extends jt_shp_directed_base;
  function new(jt_shp_env env);
    super.new(env);
  endfunction

  function bit member(int target, int index, int queue);
    return (target == JT_SHP_TARGET_NODE) ? (queue / 16 == index) : (queue == index);
  endfunction

  task disable_enable(int target, int index, bit refill);
    longint slot;
    longint start = env.cycle();
    int window = 0;
    string what = $sformatf("%s %0d", jt_shp_target_name(target), index);
    commit_tracked(target, index, make_profile(0, 0, 0, 0, 0), refill, slot);
    env.wait_cycles(2000);
    foreach (selections[position]) begin
      jt_shp_selection_s entry = selections[position];
      if (entry.selection < start || !member(target, index, entry.queue)) continue;
      if (entry.selection > slot)
        env.fail($sformatf("%s: queue %0d selected at t=%0d after its disable at t=%0d", what,
                           entry.queue, time_of(entry.selection), time_of(slot)));
      else if (entry.selection >= slot - 8) window++;
    end
    $display("%s: %s disabled at t=%0d with %0d of its selections in the 8 cycles before",
             env.test_name, what, time_of(slot), window);
    check(busy_since(start + 100) >= 1900 * 9 / 10, {what, ": the other queues slowed down"});

    // ENABLE AGAIN
    start = env.cycle();
    commit_tracked(target, index, make_profile(0, 0, 0, 0, 1), !refill, slot);
    env.wait_cycles(8 + int'(selection_bound) + 16);
    for (int queue = 0; queue < num_queues; queue++) begin
      longint first = -1;
      if (!member(target, index, queue)) continue;
      foreach (selections[position])
      if (selections[position].queue == queue && selections[position].selection > slot) begin
        first = selections[position].selection;
        break;
      end
      if (first < 0 || first > slot + 8 + selection_bound)
        env.fail($sformatf("%s: queue %0d not chosen within %0d cycles of its enable at t=%0d",
                           what, queue, 8 + selection_bound, time_of(slot)));
    end
    clear_log();
  endtask

  function longint busy_since(longint from);
    longint count = 0;
    foreach (selections[position]) if (selections[position].selection >= from) count++;
    return count;
  endfunction

  virtual task run();
    longint slot;
    bring_up_open();
    refill_max = 1500;
    for (int queue = 0; queue < num_queues; queue++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
      backlog(queue, 4);
    end
    env.wait_cycles(1000);
    clear_log();
    for (int round = 0; round < 3; round++) begin
      int node = $urandom_range(0, num_nodes - 1);
      int queue = $urandom_range(0, num_queues - 1);
      disable_enable(JT_SHP_TARGET_NODE, node, round[0]);
      disable_enable(JT_SHP_TARGET_QUEUE, queue, !round[0]);
    end
    foreach (refilled[queue]) stop_backlog(queue);
    env.final_check();
  endtask
endclass

// DUPLICATE HEADS AROUND THE SELECTION
// A lone unshaped queue takes a head in cycle x, is selected in x + 2 and dequeued in x + 7, when
// its second head follows. Duplicates with another length go in at x + 1 to x + 6 and x + 8, one
// a trial and then all of them in one trial.
class jt_shp_h5_duplicate_test extends jt_shp_trial_test;
  longint injected;

  function new(jt_shp_env env);
    super.new(env);
  endfunction

  // Offers a duplicate for the queue in the given cycle, with another length. The queue manager's
  // state is changed just after the cycle count moves on, which is ahead of the falling edge where
  // the head of that cycle is driven.
  task inject(int queue, longint cycle);
    int length;
    int saved;
    while (longint'(env.vif.cycle) < cycle) @(env.vif.cycle);
    if (longint'(env.vif.cycle) != cycle || !env.qm.outstanding[queue] ||
        env.qm.fifo[queue].size() == 0) begin
      env.fail($sformatf("duplicate for queue %0d at cycle %0d could not be placed", queue, cycle));
      return;
    end
    saved = env.qm.fifo[queue][0];
    length = (saved + 1 + $urandom_range(0, 500)) % 16384;
    env.qm.fifo[queue][0] = length;
    env.qm.outstanding[queue] = 0;
    env.qm.make_ready(queue, cycle);
    @(env.vif.cycle);
    env.qm.fifo[queue][0] = saved;
    if (head_cycle[queue] == cycle) injected++;
    else env.fail($sformatf("duplicate for queue %0d not offered at cycle %0d", queue, cycle));
  endtask

  task trial(int queue, int offsets[$]);
    longint start;
    longint head;
    longint count = dequeue_count[queue];
    wait_quiet(queue);
    start = env.cycle();
    head = start + 3;
    env.qm.push_packet(queue, $urandom_range(64, 1500), head);
    env.qm.push_packet(queue, $urandom_range(64, 1500), head);
    foreach (offsets[position]) inject(queue, head + offsets[position]);
    wait_dequeues(queue, count + 2, 200, "duplicate trial");
    env.wait_cycles(40);
    check(dequeue_count[queue] == count + 2,
          $sformatf("queue %0d dequeued %0d times for 2 heads", queue,
                    dequeue_count[queue] - count));
    check(last_selection[queue] - 5 >= head, "dequeue before its head");
  endtask

  virtual task run();
    longint slot;
    int queue = 9;
    bit [31:0] data;
    bit [1:0] resp;
    int all_offsets[$] = '{1, 2, 3, 4, 5, 6, 8};
    bring_up_open();
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, make_profile(0, 0, 0, 0), 1, slot);
    env.wait_cycles(20);
    foreach (all_offsets[position]) begin
      int one[$];
      one.push_back(all_offsets[position]);
      trial(queue, one);
    end
    trial(queue, all_offsets);
    env.wait_cycles(30);
    env.read_reg(JT_SHP_REG_DUPLICATE_COUNT, data, resp);
    check(resp == 2'b00 && longint'(data) == injected,
          $sformatf("DUPLICATE_COUNT %0d after %0d duplicates", data, injected));
    figure("duplicates_counted", longint'(data), injected, 1);

    // RANDOM DUPLICATES UNDER TRAFFIC
    for (int other = 0; other < 16; other++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, 16 + other, make_profile(0, 0, 0, 0), 1, slot);
      backlog(16 + other, 4);
    end
    env.qm.duplicate_percent = 30;
    env.wait_cycles(5000);
    env.qm.duplicate_percent = 0;
    foreach (refilled[other]) stop_backlog(other);
    env.check_counts(1);
    env.final_check();
  endtask
endclass
