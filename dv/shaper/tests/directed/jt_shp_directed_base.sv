// Bucket arithmetic, port monitors and helpers shared by the directed and measuring tests.

// One token bucket, kept apart from the reference model so that a test can predict its own
// entity from its own record of ops.
class jt_shp_bucket;
  int unsigned mant;
  int unsigned expo;
  longint unsigned tolerance;
  int adjust;
  jt_shp_tat_t tat = 0;
  jt_shp_tat_t credit_lost = 0;  // raised by the floor at t - tau, 2^-24 clocks
  int unsigned floors;
  longint unsigned bytes;
  longint unsigned packets;

  // FROM THE FIRST DEBT
  // Once a debit has left the bucket in debt, every later floor is credit lost to lateness, and
  // without one the TAT moves by exactly the sum of the debits.
  bit in_debt_seen;
  jt_shp_tat_t debt_tat = 0;  // TAT after that first debit
  jt_shp_tat_t debt_debits = 0;  // sum of the debits since
  int unsigned debt_floors;

  // TAT after every op of a cycle, for the set-aside check of nodes and the port
  longint history_cycle[$];
  jt_shp_tat_t history_tat[$];
  jt_shp_tat_t history_base = 0;  // TAT before the oldest entry kept

  function void set_profile(jt_shp_profile_s profile);
    mant = profile.mant;
    expo = profile.expo;
    tolerance = profile.tolerance;
    adjust = profile.adjust;
  endfunction

  static function jt_shp_tat_t clocks(longint value);
    jt_shp_tat_t result = value;
    return result * (jt_shp_tat_t'(1) <<< 24);
  endfunction

  function jt_shp_tat_t cost(int length, int length_adjust);
    jt_shp_tat_t weight = length + length_adjust;
    jt_shp_tat_t step = mant;
    if (weight < 0) weight = 0;
    for (int bit_index = 0; bit_index < expo; bit_index++) step = step * 2;
    return weight * step;
  endfunction

  function void remember(longint cycle);
    history_cycle.push_back(cycle);
    history_tat.push_back(tat);
    while (history_cycle.size() > 64) begin
      void'(history_cycle.pop_front());
      history_base = history_tat.pop_front();
    end
  endfunction

  function void commit(jt_shp_profile_s profile, bit refill, longint time_value, longint cycle);
    set_profile(profile);
    if (refill) tat = clocks(time_value - longint'(tolerance));
    remember(cycle);
  endfunction

  // Debit of one dequeue. Returns the credit the floor dropped.
  function jt_shp_tat_t debit(int length, int length_adjust, longint time_value, longint cycle);
    jt_shp_tat_t floor = clocks(time_value - longint'(tolerance));
    jt_shp_tat_t lost = 0;
    if (tat < floor) begin
      lost = floor - tat;
      tat = floor;
      floors++;
      credit_lost += lost;
    end
    tat += cost(length, length_adjust);
    if (in_debt_seen) begin
      debt_debits += cost(length, length_adjust);
      if (lost != 0) debt_floors++;
    end else if (tat > clocks(time_value)) begin
      in_debt_seen = 1;
      debt_tat = tat;
    end
    bytes += length;
    packets++;
    remember(cycle);
    return lost;
  endfunction

  function bit due(longint time_value);
    return tat <= clocks(time_value);
  endfunction

  // An unknown TAT returns 0, so that it is never taken as due.
  function bit due_through(longint cycle, longint time_value);
    return tat_through(cycle) <= clocks(time_value);
  endfunction

  // TAT after every op of the given cycle or earlier
  function jt_shp_tat_t tat_through(longint cycle);
    jt_shp_tat_t result = history_base;
    foreach (history_cycle[position])
    if (history_cycle[position] <= cycle) result = history_tat[position];
    return result;
  endfunction

  static function longint wake_of(jt_shp_tat_t value);
    jt_shp_tat_t whole = value >>> 24;
    if ((whole <<< 24) != value) whole += 1;
    return longint'(whole);
  endfunction

  function longint wake();
    return wake_of(tat);
  endfunction

  // Clocks per byte of the interval
  function real interval();
    return real'(mant) * (2.0 ** expo) / (2.0 ** 24);
  endfunction
endclass

typedef struct {
  longint selection;  // cycle
  int queue;
  int length;
} jt_shp_selection_s;

virtual class jt_shp_directed_base extends jt_shp_test_base;
  // WAIT CHECKS OF A REPLAY
  localparam int WAIT_NONE = 0;
  localparam int WAIT_QUEUE = 1;
  localparam int WAIT_NODE = 2;

  int num_queues;
  int num_nodes;
  longint queue_lateness;
  longint node_lateness;
  longint selection_bound;

  // SEEN AT THE PORTS
  bit keep_log = 1;
  jt_shp_selection_s selections[$];
  longint last_selection[];
  longint dequeue_count[];
  longint head_cycle[];  // last head offered for the queue
  bit pause_seen;
  longint pause_rises[$];
  longint pause_falls[$];
  longint busy_port_cycles;

  // REFILLED QUEUES
  // A refilled queue gets a new packet for each one dequeued, so that it never runs empty.
  bit refilled[];
  int refill_min = 64;
  int refill_max = 9216;
  int refill_fixed[];  // a fixed length, or -1

  // BUCKETS OF THE TEST
  jt_shp_bucket queue_bucket[];
  jt_shp_bucket node_bucket[];
  jt_shp_bucket port_bucket;
  longint worst_delay;
  longint replayed;
  longint replay_mark = -1;  // last selection cycle replayed
  int replay_index;  // first log entry not yet replayed
  int node_extra_run[];  // dequeues of the node since a debit left it in debt
  int worst_node_extra;
  longint replayed_queue[];  // last selection replayed, or -1
  longint replayed_node[];
  longint last_commit_cycle = -100;

  function new(jt_shp_env env);
    super.new(env);
    num_queues = env.num_queues;
    num_nodes = env.num_nodes;
    queue_lateness = lateness(num_queues);
    node_lateness = lateness(num_nodes);
    selection_bound = num_queues + num_queues / 1024 + 1;
    last_selection = new[num_queues];
    dequeue_count = new[num_queues];
    head_cycle = new[num_queues];
    refilled = new[num_queues];
    refill_fixed = new[num_queues];
    queue_bucket = new[num_queues];
    node_bucket = new[num_nodes];
    foreach (queue_bucket[queue]) queue_bucket[queue] = new();
    foreach (node_bucket[node]) node_bucket[node] = new();
    port_bucket = new();
    node_extra_run = new[num_nodes];
    replayed_queue = new[num_queues];
    replayed_node = new[num_nodes];
    forget_waits();
    foreach (last_selection[queue]) begin
      last_selection[queue] = -100;
      head_cycle[queue] = -100;
      refill_fixed[queue] = -1;
    end
  endfunction

  static function longint lateness(longint entities);
    return 64 + 2 * entities + entities / 16;
  endfunction

  // CHECKS AND FIGURES
  function void check(bit condition, string message);
    if (!condition) env.fail(message);
  endfunction

  // One parsable line per measured figure; a missed limit fails the test.
  function void figure(string name, longint value, longint limit, bit is_floor = 0);
    bit met = is_floor ? (value >= limit) : (value <= limit);
    string kind = is_floor ? "min" : "max";
    string verdict = met ? "met" : "missed";
    $display("figure: %s %s %0d %s %0d %s", env.test_name, name, value, kind, limit, verdict);
    if (!met)
      env.fail($sformatf("%s is %0d, limit %s %0d", name, value, is_floor ? "at least" : "at most",
                         limit));
  endfunction

  function longint time_of(longint cycle);
    return cycle - env.sb.epoch;
  endfunction

  // MONITOR
  // The ports are sampled at the rising edge, before any register takes its new value, so that
  // the values seen and the cycle count both belong to the cycle that edge closes.
  task start_monitor();
    fork
      monitor();
    join_none
  endtask

  task monitor();
    forever begin
      longint cycle;
      @(posedge env.vif.clk);
      cycle = longint'(env.vif.cycle);
      if (env.vif.rst_n !== 1'b1) continue;

      // DEQUEUE PORT
      if (env.vif.deq_valid === 1'b1) begin
        int queue = int'(env.vif.deq_queue);
        int length = int'(env.vif.deq_length);
        busy_port_cycles++;
        if (queue < num_queues) begin
          last_selection[queue] = cycle - 5;
          dequeue_count[queue]++;
          if (keep_log) selections.push_back('{cycle - 5, queue, length});
          if (refilled[queue]) env.qm.push_packet(queue, pick_length(queue), cycle);
          seen_dequeue(cycle - 5, queue, length);
        end
      end

      // HEAD PORT
      if (env.vif.head_valid === 1'b1) begin
        int queue = int'(env.vif.head_queue);
        if (queue < num_queues) head_cycle[queue] = cycle;
        seen_head(cycle, queue, int'(env.vif.head_length));
      end

      // PAUSE
      if (env.vif.pause === 1'b1 && !pause_seen) begin
        pause_seen = 1;
        pause_rises.push_back(cycle);
      end else if (env.vif.pause !== 1'b1 && pause_seen) begin
        pause_seen = 0;
        pause_falls.push_back(cycle);
      end
    end
  endtask

  virtual function void seen_dequeue(longint selection, int queue, int length);
  endfunction

  virtual function void seen_head(longint cycle, int queue, int length);
  endfunction

  function int pick_length(int queue);
    if (refill_fixed[queue] >= 0) return refill_fixed[queue];
    return $urandom_range(refill_min, refill_max);
  endfunction

  // Keeps the queue backlogged with the given number of packets from now on.
  function void backlog(int queue, int depth = 8, int fixed_length = -1);
    refilled[queue] = 1;
    refill_fixed[queue] = fixed_length;
    env.qm.depth_max = (depth + 4 > env.qm.depth_max) ? depth + 4 : env.qm.depth_max;
    while (env.qm.fifo[queue].size() < depth)
      env.qm.push_packet(queue, pick_length(queue), env.cycle());
  endfunction

  function void stop_backlog(int queue);
    refilled[queue] = 0;
  endfunction

  // STIMULUS DEFAULTS
  // Arrivals only where a test pushes packets, every next head in the cycle of the dequeue, no
  // pause and no illegal head.
  function void quiet();
    env.qm.enabled = 0;
    env.qm.head_now_percent = 100;
    env.qm.duplicate_percent = 0;
    env.qm.range_percent = 0;
    env.qm.active_queues.delete();
    env.qm.depth_max = 1 << 20;
    env.pause_force = 0;
  endfunction

  // Bring-up with every node enabled and unshaped and the port unshaped.
  task bring_up_open();
    longint slot;
    quiet();
    start_monitor();
    env.bring_up();
    commit_tracked(JT_SHP_TARGET_PORT, 0, make_profile(0, 0, 0, 0), 1, slot);
    for (int node = 0; node < num_nodes; node++)
      commit_tracked(JT_SHP_TARGET_NODE, node, make_profile(0, 0, 0, 0), 1, slot);
  endtask

  // PROFILES
  static function jt_shp_profile_s make_profile(int unsigned mant, int unsigned expo,
                                                longint unsigned tolerance, int adjust,
                                                bit enable = 1);
    jt_shp_profile_s profile;
    profile.enable = enable;
    profile.adjust = adjust;
    profile.tolerance = tolerance;
    profile.mant = mant;
    profile.expo = expo;
    return profile;
  endfunction

  // Mantissa and exponent nearest to the given clocks per byte: the smallest exponent whose
  // mantissa fits in 18 bits keeps the most precision.
  static function void interval_of(real clocks_per_byte, output int unsigned mant,
                                   output int unsigned expo);
    real scaled = clocks_per_byte * (2.0 ** 24);
    longint rounded;
    expo = 0;
    forever begin
      rounded = longint'(scaled / (2.0 ** expo));  // the cast rounds to nearest
      if (rounded <= 262143 || expo == 31) break;
      expo++;
    end
    if (rounded > 262143) rounded = 262143;
    if (rounded < 1) rounded = 1;
    mant = int'(rounded);
  endfunction

  static function jt_shp_profile_s shaped(real clocks_per_byte, longint unsigned tolerance,
                                          int adjust = 0, bit enable = 1);
    int unsigned mant;
    int unsigned expo;
    interval_of(clocks_per_byte, mant, expo);
    return make_profile(mant, expo, tolerance, adjust, enable);
  endfunction

  // HOST
  // Commit that also keeps a bucket of the test in step, once its slot is known.
  task commit_tracked(int target, int index, jt_shp_profile_s profile, bit refill,
                      output longint slot);
    env.commit(target, index, profile, refill);
    wait_slot(slot);
    if (slot < 0) return;
    replay(-1, 0, 0, profile, 0, -1, WAIT_NONE, "before a commit", slot);
    bucket_of(target, index).commit(profile, refill, time_of(slot), slot);
    last_commit_cycle = slot;
  endtask

  function jt_shp_bucket bucket_of(int target, int index);
    case (target)
      JT_SHP_TARGET_QUEUE: return queue_bucket[index];
      JT_SHP_TARGET_NODE: return node_bucket[index];
      default: return port_bucket;
    endcase
  endfunction

  // Slot of the last accepted command, once the scoreboard has placed it.
  task wait_slot(output longint slot);
    jt_shp_host_op op = env.command_op;
    int guard = 0;
    slot = -1;
    if (op == null) begin
      env.fail("no command to wait for");
      return;
    end
    while (!op.resolved && guard < 4000) begin
      env.wait_cycles(1);
      guard++;
    end
    if (!op.resolved) env.fail({op.text(), ": slot never placed by the scoreboard"});
    else slot = op.slot;
  endtask

  task read_tat(int target, int index, output jt_shp_tat_t tat, output bit [4:0] flags);
    jt_shp_readback_s result;
    env.read_entity(target, index, result);
    tat = jt_shp_tat_of_words(result.tat_frac, result.tat_lo, result.tat_hi);
    flags = result.flags[4:0];
  endtask

  // Waits until the queue has been dequeued the given number of times, or fails.
  task wait_dequeues(int queue, longint count, longint limit_cycles, string what);
    longint start = env.cycle();
    while (dequeue_count[queue] < count && env.cycle() - start < limit_cycles) env.wait_cycles(1);
    if (dequeue_count[queue] < count)
      env.fail($sformatf("%s: queue %0d dequeued %0d times in %0d cycles, %0d expected", what,
                         queue, dequeue_count[queue], limit_cycles, count));
  endtask

  // Selection cycles of one queue at or after the given cycle.
  function void selections_of(int queue, longint from, ref longint found[$], ref int lengths[$]);
    found.delete();
    lengths.delete();
    foreach (selections[position]) begin
      if (selections[position].queue == queue && selections[position].selection >= from) begin
        found.push_back(selections[position].selection);
        lengths.push_back(selections[position].length);
      end
    end
  endfunction

  function void clear_log();
    selections.delete();
    replay_index = 0;
  endfunction

  // REPLAY
  // Runs the logged selections from the given cycle, with at most one commit (slot below zero for
  // none), through the test's own buckets. Every dequeue must find its queue due, and its node and
  // the port due once the debits of the seven cycles before it are set aside. The wait check bounds
  // how long a lone queue (per queue) or a backlogged node (per node) waits once it is due.

  function void replay(longint from, int target, int index, jt_shp_profile_s profile, bit refill,
                       longint slot, int wait_kind, string what,
                       longint stop_before = JT_SHP_NEVER);
    bit pending = (slot >= 0);
    longint limit = queue_lateness + node_lateness + selection_bound;
    for (; replay_index < selections.size(); replay_index++) begin
      jt_shp_selection_s entry = selections[replay_index];
      int queue = entry.queue;
      int node = queue / 16;
      longint cycle = entry.selection;
      longint time_value = time_of(cycle);
      jt_shp_bucket queue_state = queue_bucket[queue];
      jt_shp_bucket node_state = node_bucket[node];
      longint ready = -1;
      if (cycle >= stop_before) break;
      if (cycle < from || cycle <= replay_mark) continue;
      replay_mark = cycle;
      if (pending && slot < cycle) begin
        bucket_of(target, index).commit(profile, refill, time_of(slot), slot);
        last_commit_cycle = slot;
        pending = 0;
      end

      // ELIGIBILITY
      if (!queue_state.due(time_value))
        env.fail($sformatf("%s: queue %0d selected at t=%0d, its TAT %s is not due", what, queue,
                           time_value, jt_shp_tat_text(queue_state.tat)));
      if (!node_state.due_through(cycle - 8, time_value))
        env.fail($sformatf("%s: queue %0d selected at t=%0d, node %0d TAT %s is not due", what,
                           queue, time_value, node, jt_shp_tat_text(node_state.tat_through(
                           cycle - 8))));
      if (!port_bucket.due_through(cycle - 8, time_value))
        env.fail($sformatf("%s: queue %0d selected at t=%0d, port TAT %s is not due", what, queue,
                           time_value, jt_shp_tat_text(port_bucket.tat_through(cycle - 8))));

      // WAIT ONCE DUE
      if (wait_kind == WAIT_QUEUE && replayed_queue[queue] >= 0) ready = replayed_queue[queue] + 8;
      if (wait_kind == WAIT_NODE && replayed_node[node] >= 0) ready = replayed_node[node] + 1;
      if (ready >= 0) begin
        longint delay;
        ready = max_of(ready, env.sb.epoch + queue_state.wake());
        ready = max_of(ready, env.sb.epoch + node_state.wake());
        ready = max_of(ready, env.sb.epoch + port_bucket.wake());
        if (last_commit_cycle > ready - 8) ready = last_commit_cycle + 8;
        delay = cycle - ready;
        if (delay > worst_delay) worst_delay = delay;
        if (delay > limit)
          env.fail($sformatf("%s: queue %0d selected at t=%0d, %0d cycles after it was due (%0d)",
                             what, queue, time_value, delay, limit));
      end

      // DEQUEUES OF A NODE IN DEBT
      if (node_state.due(time_value)) node_extra_run[node] = 0;
      else begin
        node_extra_run[node]++;
        if (node_extra_run[node] > worst_node_extra) worst_node_extra = node_extra_run[node];
      end

      void'(queue_state.debit(entry.length, node_state.adjust, time_value, cycle));
      void'(node_state.debit(entry.length, node_state.adjust, time_value, cycle));
      void'(port_bucket.debit(entry.length, port_bucket.adjust, time_value, cycle));
      replayed_queue[queue] = cycle;
      replayed_node[node] = cycle;
      replayed++;
    end
    if (pending) begin
      bucket_of(target, index).commit(profile, refill, time_of(slot), slot);
      last_commit_cycle = slot;
    end
  endfunction

  function void replay_plain(longint from, int wait_kind, string what);
    replay(from, 0, 0, make_profile(0, 0, 0, 0), 0, -1, wait_kind, what);
  endfunction

  // Forgets the last selections, so that the next wait check starts afresh.
  function void forget_waits();
    foreach (replayed_queue[queue]) replayed_queue[queue] = -1;
    foreach (replayed_node[node]) replayed_node[node] = -1;
  endfunction

  static function longint max_of(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Compares a TAT read from the block with the test's own bucket.
  task expect_tat(int target, int index, string what);
    jt_shp_tat_t seen;
    bit [4:0] flags;
    read_tat(target, index, seen, flags);
    if (seen !== bucket_of(target, index).tat)
      env.fail($sformatf("%s: %s %0d TAT read %s, own bucket %s", what, jt_shp_target_name(
                         target), index, jt_shp_tat_text(seen), jt_shp_tat_text(bucket_of(
                         target, index).tat)));
  endtask
endclass
