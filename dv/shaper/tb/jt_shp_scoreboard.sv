// Head tracking, op ordering, host slot inference and the checks of every dequeue.

class jt_shp_host_op;
  int opcode;
  int target;
  int index;
  jt_shp_profile_s profile;  // staged profile when the command was accepted
  longint accept_cycle;  // first cycle with its BVALID high
  bit results_valid;
  jt_shp_readback_s results;
  bit resolved;
  longint slot;

  function new(int opcode, int target, int index, jt_shp_profile_s profile, longint accept_cycle);
    this.opcode = opcode;
    this.target = target;
    this.index = index;
    this.profile = profile;
    this.accept_cycle = accept_cycle;
  endfunction

  function string text();
    string names[4] = '{"?", "commit", "commit with refill", "read"};
    return $sformatf("%s of %s %0d accepted at cycle %0d", names[opcode], jt_shp_target_name(
                     target), index, accept_cycle);
  endfunction
endclass

typedef struct {
  longint cycle;
  jt_shp_tat_t prior;
} jt_shp_history_s;

typedef struct {
  longint taken;
  longint selected;
} jt_shp_head_s;

class jt_shp_scoreboard;
  jt_shp_model model;
  jt_shp_coverage coverage;
  int num_queues;
  int num_nodes;
  string name = "scoreboard";
  int unsigned errors;

  // BOUNDS
  longint queue_lateness;
  longint node_lateness;
  longint selection_bound;
  longint calendar_span;  // clocks, set by the env
  longint host_wait_bound;

  // TIME
  bit running;
  longint epoch;  // cycle whose time base is zero
  longint port_cycle;  // last cycle whose dequeue port was seen

  // HEADS
  jt_shp_head_s head_log[][$];
  bit head_valid[];
  int head_length[];
  longint head_cycle[];
  longint unsigned duplicate_expected;
  longint unsigned range_expected;
  longint last_illegal_cycle;

  // SELECTIONS AND PAUSE
  int selected_queue[longint];
  int selected_length[longint];
  bit pause_at[longint];
  longint last_pause_high;
  longint last_select[];
  longint last_any_select;
  longint pause_rise;
  bit pause_rise_dequeue;

  // MODEL ORDER
  longint model_cycle;  // next cycle to apply
  jt_shp_host_op ops[$];
  int hold_count;
  longint hold_cycle;

  // SET-ASIDE HISTORIES
  jt_shp_history_s node_history[][$];
  jt_shp_history_s port_history[$];

  // ELIGIBILITY
  // Each stamp is the cycle from which its condition has held without a break.
  longint queue_due_from[];
  longint node_due_from[];
  longint port_due_from;
  longint queue_enable_from[];
  longint node_enable_from[];
  int held_level[];
  longint reported_head[];
  longint queue_commit_cycle[];
  longint node_commit_cycle[];

  // ROUND ROBIN
  int last_node;
  int last_queue[];
  bit round_robin_exact;
  bit verbose;
  longint round_robin_from;

  // STATISTICS
  longint unsigned dequeues;
  longint unsigned dequeues_checked;
  longint unsigned host_ops;
  longint unsigned ambiguous_slots;
  longint unsigned round_robin_checks;
  longint unsigned liveness_checks;
  longint unsigned unchecked;
  longint unsigned resets;
  longint longest_host_wait;
  int lag_low;
  int lag_high = JT_SHP_REQUEST_LAG;

  function new(jt_shp_model model, jt_shp_coverage coverage, int num_queues);
    this.model = model;
    this.coverage = coverage;
    this.num_queues = num_queues;
    num_nodes = num_queues / 16;
    verbose = $test$plusargs("VERBOSE");
    queue_lateness = longint'(jt_shp_pkg::lateness_bound(num_queues));
    node_lateness = longint'(jt_shp_pkg::lateness_bound(num_nodes));
    selection_bound = queue_lateness + node_lateness + num_queues + num_queues / 1024 + 1 + 16;
    host_wait_bound = jt_shp_pkg::HOST_WAIT_LIMIT + JT_SHP_REQUEST_LAG + 2;
    head_log = new[num_queues];
    head_valid = new[num_queues];
    head_length = new[num_queues];
    head_cycle = new[num_queues];
    last_select = new[num_queues];
    node_history = new[num_nodes];
    queue_due_from = new[num_queues];
    node_due_from = new[num_nodes];
    queue_enable_from = new[num_queues];
    node_enable_from = new[num_nodes];
    held_level = new[num_queues];
    reported_head = new[num_queues];
    queue_commit_cycle = new[num_queues];
    node_commit_cycle = new[num_nodes];
    last_queue = new[num_nodes];
    clear_state(0);
  endfunction

  function void error(string message);
    errors++;
    $error("%s: %s", name, message);
    if (errors == 200) $fatal(1, "%s: too many errors", name);
  endfunction

  function longint time_of(longint cycle);
    return cycle - epoch;
  endfunction

  function longint wake_cycle(jt_shp_tat_t tat);
    return epoch + jt_shp_model::wake(tat);
  endfunction

  // RESET
  function void clear_state(longint cycle);
    epoch = cycle;
    model_cycle = cycle;
    port_cycle = cycle - 1;
    foreach (head_valid[q]) begin
      head_log[q].delete();
      head_valid[q] = 0;
      head_length[q] = 0;
      head_cycle[q] = 0;
      last_select[q] = -100;
      queue_due_from[q] = cycle;
      queue_enable_from[q] = JT_SHP_NEVER;
      held_level[q] = jt_shp_coverage::HELD_NONE;
      reported_head[q] = -1;
      queue_commit_cycle[q] = -JT_SHP_NEVER;
    end
    foreach (node_history[n]) begin
      node_history[n].delete();
      node_due_from[n] = cycle;
      node_enable_from[n] = JT_SHP_NEVER;
      node_commit_cycle[n] = -JT_SHP_NEVER;
      last_queue[n] = 15;
    end
    port_history.delete();
    port_due_from = cycle;
    last_node = num_nodes - 1;
    selected_queue.delete();
    selected_length.delete();
    pause_at.delete();
    last_pause_high = cycle - 100;
    last_any_select = -100;
    pause_rise = -1;
    ops.delete();
    hold_count = 0;
    duplicate_expected = 0;
    range_expected = 0;
    last_illegal_cycle = -100;
    round_robin_from = JT_SHP_NEVER;
    model.reset();
  endfunction

  // Reset asserted in this cycle. Dequeues selected in the five cycles before it never leave.
  function void on_reset_start(longint cycle);
    if (!running) return;
    advance(cycle - 1);
    if (ops.size() != 0 || model_cycle < cycle - 6) begin
      unchecked += cycle - 6 - model_cycle;
      $display("%s: reset with %0d host ops unresolved, cycles %0d to %0d not checked", name,
               ops.size(), model_cycle, cycle - 6);
    end
    running = 0;
    resets++;
  endfunction

  // First cycle after reset: the time base is zero.
  function void on_reset_end(longint cycle);
    clear_state(cycle);
    running = 1;
  endfunction

  // OBSERVATION
  function int head_entry(int queue, longint taken);
    for (int position = 0; position < head_log[queue].size(); position++) if (head_log[queue][position].taken == taken) return position;
    return -1;
  endfunction

  function void observe_dequeue(longint cycle, bit valid, int queue, int length);
    longint selection = cycle - 5;
    port_cycle = cycle;
    if (!valid) return;
    dequeues++;
    if (queue >= num_queues) begin
      error($sformatf("dequeue of queue %0d at t=%0d, beyond the %0d queues", queue, time_of(
                      cycle), num_queues));
      return;
    end
    if (!head_valid[queue]) begin
      error($sformatf("dequeue of queue %0d (length %0d) at t=%0d with no outstanding head", queue,
                      length, time_of(cycle)));
    end else begin
      int position = head_entry(queue, head_cycle[queue]);
      if (head_cycle[queue] > selection - 2)
        error($sformatf(
              "queue %0d dequeued at t=%0d for a head taken at t=%0d: selected before t=%0d",
              queue, time_of(cycle), time_of(head_cycle[queue]), time_of(head_cycle[queue] + 2)));
      if (head_length[queue] != length)
        error($sformatf("queue %0d dequeued at t=%0d with length %0d, its head has %0d", queue,
                        time_of(cycle), length, head_length[queue]));
      head_valid[queue] = 0;
      if (position >= 0) head_log[queue][position].selected = selection;
    end
    if (selection < model_cycle) begin
      error($sformatf("dequeue of queue %0d at t=%0d selected in a cycle already applied", queue,
                      time_of(cycle)));
      return;
    end
    selected_queue[selection] = queue;
    selected_length[selection] = length;
  endfunction

  function void observe_head(longint cycle, bit valid, int queue, int length);
    jt_shp_head_s entry;
    if (!valid) return;
    if (queue >= num_queues) begin
      if (range_expected < 64'hFFFF_FFFF) range_expected++;
      last_illegal_cycle = cycle;
      return;
    end
    if (head_valid[queue]) begin
      if (duplicate_expected < 64'hFFFF_FFFF) duplicate_expected++;
      last_illegal_cycle = cycle;
      return;
    end
    head_valid[queue] = 1;
    head_length[queue] = length;
    head_cycle[queue] = cycle;
    entry.taken = cycle;
    entry.selected = JT_SHP_NEVER;
    head_log[queue].push_back(entry);
  endfunction

  function void observe_pause(longint cycle, bit pause);
    pause_at[cycle] = pause;
    if (pause) last_pause_high = cycle;
  endfunction

  function bit paused(longint cycle);
    return pause_at.exists(cycle) && pause_at[cycle];
  endfunction

  // A head of the queue taken by cycle - 2 and not selected before the cycle.
  function longint waiting_head(int queue, longint cycle);
    for (int position = 0; position < head_log[queue].size(); position++) begin
      if (head_log[queue][position].taken <= cycle - 2 &&
          head_log[queue][position].selected >= cycle)
        return head_log[queue][position].taken;
    end
    return -1;
  endfunction

  // HOST OPS
  // A command write holds the model before its own cycle until its response is known.
  function void hold_model(longint cycle);
    if (hold_count == 0 || cycle < hold_cycle) hold_cycle = cycle;
    hold_count++;
  endfunction

  function void release_model();
    if (hold_count > 0) hold_count--;
  endfunction

  function jt_shp_host_op add_op(int opcode, int target, int index, jt_shp_profile_s profile,
                                 longint accept_cycle);
    jt_shp_host_op op = new(opcode, target, index, profile, accept_cycle);
    if (accept_cycle < model_cycle)
      error($sformatf("%s: the model already passed cycle %0d", op.text(), model_cycle));
    ops.push_back(op);
    return op;
  endfunction

  function void attach_results(jt_shp_host_op op, jt_shp_readback_s results);
    op.results = results;
    op.results_valid = 1;
  endfunction

  function bit host_busy();
    return ops.size() != 0;
  endfunction

  // WINDOW HELPERS
  // Between model_cycle and the cycles already seen, the selections are known but not applied.
  function jt_shp_tat_t tat_before(int target, int index, longint cycle);
    jt_shp_tat_t tat = model.tat(target, index);
    for (longint step = model_cycle; step < cycle; step++) begin
      if (selected_queue.exists(step) && model.touches(target, index, selected_queue[step]))
        tat = model.debit_of(target, index, tat, selected_queue[step], selected_length[step],
                             time_of(step));
    end
    return tat;
  endfunction

  // TAT after every op of the given cycle or earlier.
  function jt_shp_tat_t node_tat_through(int node, longint cycle);
    if (cycle >= model_cycle - 1) return tat_before(JT_SHP_TARGET_NODE, node, cycle + 1);
    for (int position = 0; position < node_history[node].size(); position++)
    if (node_history[node][position].cycle > cycle) return node_history[node][position].prior;
    return model.node_tat[node];
  endfunction

  function jt_shp_tat_t port_tat_through(longint cycle);
    if (cycle >= model_cycle - 1) return tat_before(JT_SHP_TARGET_PORT, 0, cycle + 1);
    foreach (port_history[position])
    if (port_history[position].cycle > cycle) return port_history[position].prior;
    return model.port_tat;
  endfunction

  // Whether the queue was selected in any cycle from first to last.
  function bit selected_between(int queue, longint first, longint last);
    if (last_select[queue] >= first && last_select[queue] <= last) return 1;
    for (longint step = (first > model_cycle) ? first : model_cycle; step <= last; step++)
    if (selected_queue.exists(step) && selected_queue[step] == queue) return 1;
    return 0;
  endfunction

  function bit node_selected_between(int node, longint first, longint last);
    for (int queue = node * 16; queue < node * 16 + 16 && queue < num_queues; queue++)
    if (selected_between(queue, first, last)) return 1;
    return 0;
  endfunction

  // Checks one candidate slot against the READ_* results. Returns 2 on a full match, 1 when only
  // the flags disagree and 0 when the profile or TAT does.
  function int check_candidate(jt_shp_host_op op, longint slot, bit report);
    longint time_value = time_of(slot);
    jt_shp_readback_s seen = op.results;
    jt_shp_profile_s old_profile = model.profile(op.target, op.index);
    jt_shp_profile_s expected_profile = (op.opcode == JT_SHP_OP_READ) ? old_profile : op.profile;
    jt_shp_profile_s seen_profile;
    jt_shp_tat_t tat = tat_before(op.target, op.index, slot);
    jt_shp_tat_t expected_tat;
    jt_shp_tat_t seen_tat;
    bit [4:0] flags = seen.flags[4:0];
    bit [4:0] mask = 0;
    bit [4:0] expected_flags = 0;
    bit profile_ok;
    bit tat_ok;
    bit flags_ok;
    string what = $sformatf("%s, slot t=%0d", op.text(), time_value);

    expected_tat = (op.opcode == JT_SHP_OP_COMMIT_REFILL) ?
        jt_shp_model::refill_tat(time_value, op.profile.tolerance) : tat;
    seen_profile = jt_shp_profile_of_words(seen.interval, seen.tolerance_lo, seen.tolerance_hi,
                                           seen.control);
    seen_tat = jt_shp_tat_of_words(seen.tat_frac, seen.tat_lo, seen.tat_hi);
    if (op.target == JT_SHP_TARGET_PORT) seen_profile.enable = expected_profile.enable;
    profile_ok = jt_shp_same_profile(seen_profile, expected_profile);
    tat_ok = (seen_tat == expected_tat);

    // FLAGS
    case (op.target)
      JT_SHP_TARGET_QUEUE: begin
        int queue = op.index;
        longint waiting = waiting_head(queue, slot);
        bit settled = 1;
        mask[JT_SHP_FLAG_ENABLE] = 1;
        expected_flags[JT_SHP_FLAG_ENABLE] = old_profile.enable;
        if (selected_between(queue, slot - 6, slot - 1)) begin
          mask[JT_SHP_FLAG_SERVICE] = 1;
          expected_flags[JT_SHP_FLAG_SERVICE] = 1;
        end else if (!selected_between(queue, slot - 8, slot)) begin
          mask[JT_SHP_FLAG_SERVICE] = 1;
        end
        if (waiting >= 0 && !selected_between(queue, slot - 8, slot)) begin
          mask[JT_SHP_FLAG_HEAD] = 1;
          expected_flags[JT_SHP_FLAG_HEAD] = 1;
        end else begin
          for (int position = 0; position < head_log[queue].size(); position++)
          if (head_log[queue][position].taken <= slot &&
              head_log[queue][position].selected + 6 >= slot)
            settled = 0;
          if (settled) mask[JT_SHP_FLAG_HEAD] = 1;
        end
        if (flags[JT_SHP_FLAG_OK] && !selected_between(queue, slot - 8, slot - 1) &&
            !jt_shp_model::due(tat, time_value)) begin
          mask[JT_SHP_FLAG_OK] = 1;
          if (report)
            error($sformatf("%s: ok flag set, TAT %s not due", what, jt_shp_tat_text(tat)));
        end
      end
      JT_SHP_TARGET_NODE: begin
        jt_shp_tat_t through = node_tat_through(op.index, slot - 8);
        mask = 5'b01011;
        expected_flags[JT_SHP_FLAG_ENABLE] = old_profile.enable;
        if (flags[JT_SHP_FLAG_OK] && !jt_shp_model::due(through, time_value)) begin
          mask[JT_SHP_FLAG_OK] = 1;
          if (report)
            error($sformatf("%s: ok flag set, TAT %s not due", what, jt_shp_tat_text(through)));
        end
      end
      default: begin
        mask = 5'b11111;
        expected_flags[JT_SHP_FLAG_ENABLE] = 1;
        expected_flags[JT_SHP_FLAG_OK] = jt_shp_model::due(port_tat_through(slot - 8), time_value);
      end
    endcase
    flags_ok = ((flags ^ expected_flags) & mask) == 0 && !(mask[JT_SHP_FLAG_OK] &&
        op.target != JT_SHP_TARGET_PORT);

    if (report) begin
      if (!profile_ok)
        error($sformatf("%s: READ profile %s, expected %s", what, jt_shp_profile_text(
                        seen_profile), jt_shp_profile_text(expected_profile)));
      if (!tat_ok)
        error($sformatf("%s: READ TAT %s, expected %s", what, jt_shp_tat_text(seen_tat),
                        jt_shp_tat_text(expected_tat)));
      if (((flags ^ expected_flags) & mask) != 0)
        error($sformatf("%s: READ_FLAGS %05b, expected %05b on bits %05b", what, flags,
                        expected_flags, mask));
      if ((seen.interval & ~JT_SHP_INTERVAL_MASK) != 0 ||
          (seen.tolerance_hi & ~JT_SHP_TOLERANCE_HI_MASK) != 0 ||
          (seen.control & ~JT_SHP_CONTROL_MASK) != 0 || seen.tat_frac[31:24] != 0 ||
          seen.flags[31:5] != 0)
        error($sformatf("%s: reserved READ_* bits set", what));
      check_stuck(op, slot, old_profile);
    end
    return (!profile_ok || !tat_ok) ? 0 : flags_ok ? 2 : 1;
  endfunction

  // An enabled entity with its ok flag clear must be on its calendar, or nothing would set the
  // flag again.
  function void check_stuck(jt_shp_host_op op, longint slot, jt_shp_profile_s old_profile);
    bit [4:0] flags = op.results.flags[4:0];
    bit quiet;
    if (op.target == JT_SHP_TARGET_PORT || !old_profile.enable || flags[JT_SHP_FLAG_OK] ||
        flags[JT_SHP_FLAG_CALENDAR])
      return;
    if (op.target == JT_SHP_TARGET_QUEUE) quiet = !selected_between(op.index, slot - 9, slot);
    else quiet = !node_selected_between(op.index, slot - 9, slot);
    if (quiet)
      error($sformatf("%s, slot t=%0d: enabled, ok flag clear and not on the calendar", op.text(),
                      time_of(slot)));
  endfunction

  // The slot is the first idle cycle once the request reaches the selector, a fixed delay of at
  // most JT_SHP_REQUEST_LAG cycles after the first cycle of the response. Until results that fit
  // one candidate only have pinned that delay, every candidate is tried and the earliest one
  // whose results match is taken.
  function void try_resolve(longint cycle);
    jt_shp_host_op op;
    longint known = cycle - 5;
    longint end_limit;
    longint idle[$];
    longint candidates[$];
    bit complete = 0;
    int best_score = -1;
    int match_count = 0;
    longint best = 0;
    longint last_idle_before = -1;
    if (ops.size() == 0) return;
    op = ops[0];
    if (op.resolved || !op.results_valid || model_cycle != op.accept_cycle) return;
    end_limit = (ops.size() > 1) ? ops[1].accept_cycle - 8 : JT_SHP_NEVER;
    for (longint step = op.accept_cycle; step <= known; step++) begin
      if (step > end_limit || step > op.accept_cycle + host_wait_bound) begin
        complete = 1;
        break;
      end
      if (!selected_queue.exists(step)) begin
        idle.push_back(step);
        if (step >= op.accept_cycle + lag_high) begin
          complete = 1;
          break;
        end
      end
    end
    if (!complete) return;
    for (int lag = lag_low; lag <= lag_high; lag++) begin
      foreach (idle[position]) begin
        if (idle[position] >= op.accept_cycle + lag) begin
          if (candidates.size() == 0 || candidates[$] != idle[position])
            candidates.push_back(idle[position]);
          break;
        end
      end
    end
    if (candidates.size() == 0) begin
      error($sformatf("%s: no idle cycle for its slot within %0d cycles", op.text(),
                      host_wait_bound));
      void'(ops.pop_front());
      return;
    end
    foreach (candidates[position]) begin
      int score = check_candidate(op, candidates[position], 0);
      if (score == 2) match_count++;
      if (score > best_score) begin
        best_score = score;
        best = candidates[position];
      end
    end
    if (match_count > 1) begin
      ambiguous_slots++;
      if (!equivalent_slots(op, candidates[0], candidates[$]))
        $display("%s: %s: slots t=%0d to t=%0d all match and differ for later ops, took t=%0d",
                 name, op.text(), time_of(candidates[0]), time_of(candidates[$]), time_of(best));
    end
    void'(check_candidate(op, best, 1));
    if (best_score < 2)
      $display("%s: %s: candidate slots t=%0d to t=%0d, none matches", name, op.text(), time_of(
               candidates[0]), time_of(candidates[$]));

    // LEARN THE DELAY
    if (match_count == 1) begin
      foreach (idle[position]) if (idle[position] < best) last_idle_before = idle[position];
      if (last_idle_before >= 0 && last_idle_before - op.accept_cycle + 1 > lag_low)
        lag_low = int'(last_idle_before - op.accept_cycle + 1);
      if (best - op.accept_cycle < lag_high) lag_high = int'(best - op.accept_cycle);
      if (lag_low > lag_high) begin
        error($sformatf("%s: slot t=%0d does not fit one request delay for every command",
                        op.text(), time_of(best)));
        lag_low = 0;
        lag_high = JT_SHP_REQUEST_LAG;
      end
    end

    if (best - op.accept_cycle > host_wait_bound)
      error($sformatf("%s: slot %0d cycles after acceptance", op.text(), best - op.accept_cycle));
    op.slot = best;
    op.resolved = 1;
    if (verbose)
      $display("%s: %s: slot t=%0d of %0d candidates, flags %05b, TAT %s", name, op.text(),
               time_of(best), candidates.size(), op.results.flags[4:0], jt_shp_tat_text(
               jt_shp_tat_of_words(op.results.tat_frac, op.results.tat_lo, op.results.tat_hi)));
    if (best - op.accept_cycle > longest_host_wait) longest_host_wait = best - op.accept_cycle;
  endfunction

  // Whether every slot from first to last gives later ops the same state: no dequeue between
  // them uses a bucket or adjust that the op changes.
  function bit equivalent_slots(jt_shp_host_op op, longint first, longint last);
    if (op.opcode == JT_SHP_OP_READ) return 1;
    for (longint step = first; step < last; step++) begin
      if (!selected_queue.exists(step)) continue;
      case (op.target)
        JT_SHP_TARGET_QUEUE: if (selected_queue[step] == op.index) return 0;
        JT_SHP_TARGET_NODE: if (selected_queue[step] / 16 == op.index) return 0;
        default: return 0;
      endcase
    end
    return 1;
  endfunction

  // MODEL STEPPING
  function void advance(longint cycle);
    if (!running) return;
    forever begin
      try_resolve(cycle);
      if (model_cycle > cycle - 5) break;
      if (hold_count > 0 && model_cycle >= hold_cycle) break;
      if (ops.size() != 0 && !ops[0].resolved && model_cycle >= ops[0].accept_cycle) break;
      process_cycle(model_cycle);
      model_cycle++;
    end
  endfunction

  static function longint next_due_from(longint old_from, longint visible, longint wake_at);
    if (old_from <= visible && wake_at <= visible) return old_from;
    return (wake_at > visible) ? wake_at : visible;
  endfunction

  function void process_cycle(longint cycle);
    int queue = -1;
    bit slot_here = 0;
    if (ops.size() != 0 && ops[0].resolved && ops[0].slot == cycle) begin
      apply_op(ops.pop_front(), cycle);
      slot_here = 1;
    end
    if (selected_queue.exists(cycle)) queue = selected_queue[cycle];
    if (round_robin_exact && cycle >= round_robin_from) check_round_robin(cycle, queue, slot_here);
    if ((cycle & 15) == 0) check_liveness(cycle);
    sample_pause(cycle, queue >= 0);
    if (queue >= 0) check_dequeue(cycle, queue, selected_length[cycle]);
    selected_queue.delete(cycle);
    selected_length.delete(cycle);
    pause_at.delete(cycle - 32);
  endfunction

  function void sample_pause(longint cycle, bit selected);
    if (paused(cycle) && !paused(cycle - 1)) begin
      pause_rise = cycle;
      pause_rise_dequeue = selected;
    end else if (!paused(cycle) && paused(cycle - 1) && pause_rise >= 0) begin
      coverage.sample_pause(cycle - pause_rise, pause_rise_dequeue, ops.size() != 0);
      pause_rise = -1;
    end
  endfunction

  function void check_dequeue(longint cycle, int queue, int length);
    int node = queue / 16;
    longint time_value = time_of(cycle);
    jt_shp_tat_t node_tat = node_tat_through(node, cycle - 8);
    jt_shp_tat_t port_tat = port_tat_through(cycle - 8);
    longint taken = waiting_head(queue, cycle);
    string what = $sformatf("queue %0d selected at t=%0d", queue, time_value);

    if (last_select[queue] > cycle - 8)
      error($sformatf("%s with its dequeue of t=%0d in flight", what, time_of(last_select[queue])));
    if (paused(cycle - 1)) error($sformatf("%s after the pause was high at t=%0d", what,
                                           time_value - 1));
    if (!model.queue_profile[queue].enable) error($sformatf("%s while disabled", what));
    if (!model.node_profile[node].enable) error($sformatf("%s while node %0d is disabled", what,
                                                          node));
    if (!jt_shp_model::due(model.queue_tat[queue], time_value))
      error($sformatf("%s: queue TAT %s not due", what, jt_shp_tat_text(model.queue_tat[queue])));
    if (!jt_shp_model::due(node_tat, time_value))
      error($sformatf("%s: node %0d TAT %s not due", what, node, jt_shp_tat_text(node_tat)));
    if (!jt_shp_model::due(port_tat, time_value))
      error($sformatf("%s: port TAT %s not due", what, jt_shp_tat_text(port_tat)));
    dequeues_checked++;
    if (verbose)
      $display("%s: t=%0d select queue %0d length %0d, TAT queue %s node %s port %s", name,
               time_value, queue, length, jt_shp_tat_text(model.queue_tat[queue]),
               jt_shp_tat_text(node_tat), jt_shp_tat_text(port_tat));
    coverage.sample_dequeue(held_level[queue], (taken >= 0) ? cycle - taken : 0);
    held_level[queue] = jt_shp_coverage::HELD_NONE;

    node_history[node].push_back('{cycle, model.node_tat[node]});
    port_history.push_back('{cycle, model.port_tat});
    while (node_history[node][0].cycle < cycle - 32) void'(node_history[node].pop_front());
    while (port_history[0].cycle < cycle - 32) void'(port_history.pop_front());
    model.dequeue(queue, length, time_value);
    queue_due_from[queue] = wake_cycle(model.queue_tat[queue]);
    node_due_from[node] = next_due_from(node_due_from[node], cycle + 8, wake_cycle(
                                        model.node_tat[node]));
    port_due_from = next_due_from(port_due_from, cycle + 8, wake_cycle(model.port_tat));
    last_select[queue] = cycle;
    last_any_select = cycle;
    last_node = node;
    last_queue[node] = queue % 16;
    while (head_log[queue].size() != 0 && head_log[queue][0].selected < cycle - 32)
      void'(head_log[queue].pop_front());
  endfunction

  function int target_state(int target, int index, longint cycle);
    longint time_value = time_of(cycle);
    case (target)
      JT_SHP_TARGET_QUEUE: begin
        if (last_select[index] >= cycle - 7) return jt_shp_coverage::STATE_SERVICE;
        if (!jt_shp_model::due(model.queue_tat[index], time_value))
          return jt_shp_coverage::STATE_DEBT;
        if (waiting_head(index, cycle) >= 0) return jt_shp_coverage::STATE_HEAD;
      end
      JT_SHP_TARGET_NODE: begin
        if (node_selected_between(index, cycle - 7, cycle - 1))
          return jt_shp_coverage::STATE_SERVICE;
        if (!jt_shp_model::due(model.node_tat[index], time_value))
          return jt_shp_coverage::STATE_DEBT;
        for (int queue = index * 16; queue < index * 16 + 16; queue++)
        if (waiting_head(queue, cycle) >= 0) return jt_shp_coverage::STATE_HEAD;
      end
      default: begin
        if (last_any_select >= cycle - 7) return jt_shp_coverage::STATE_SERVICE;
        if (!jt_shp_model::due(model.port_tat, time_value)) return jt_shp_coverage::STATE_DEBT;
      end
    endcase
    return jt_shp_coverage::STATE_IDLE;
  endfunction

  function void apply_op(jt_shp_host_op op, longint cycle);
    longint time_value = time_of(cycle);
    jt_shp_profile_s old_profile = model.profile(op.target, op.index);
    host_ops++;
    coverage.sample_command(op.target, op.opcode, target_state(op.target, op.index, cycle));
    if (op.opcode == JT_SHP_OP_READ) return;
    case (op.target)
      JT_SHP_TARGET_NODE: node_history[op.index].push_back('{cycle, model.node_tat[op.index]});
      JT_SHP_TARGET_PORT: port_history.push_back('{cycle, model.port_tat});
      default: ;
    endcase
    model.commit(op.target, op.index, op.profile, op.opcode == JT_SHP_OP_COMMIT_REFILL,
                 time_value);
    case (op.target)
      JT_SHP_TARGET_QUEUE: begin
        queue_commit_cycle[op.index] = cycle;
        queue_due_from[op.index] = next_due_from(queue_due_from[op.index], cycle + 8, wake_cycle(
                                                 model.queue_tat[op.index]));
        if (!op.profile.enable) queue_enable_from[op.index] = JT_SHP_NEVER;
        else if (!old_profile.enable) queue_enable_from[op.index] = cycle + 8;
      end
      JT_SHP_TARGET_NODE: begin
        node_commit_cycle[op.index] = cycle;
        node_due_from[op.index] = next_due_from(node_due_from[op.index], cycle + 8, wake_cycle(
                                                model.node_tat[op.index]));
        if (!op.profile.enable) node_enable_from[op.index] = JT_SHP_NEVER;
        else if (!old_profile.enable) node_enable_from[op.index] = cycle + 8;
      end
      default: port_due_from = next_due_from(port_due_from, cycle + 8, wake_cycle(model.port_tat));
    endcase
    round_robin_from = all_unshaped_due(time_value) ? cycle + 16 : JT_SHP_NEVER;
  endfunction

  // Every flag is certain when every bucket is unshaped and due.
  function bit all_unshaped_due(longint time_value);
    if (model.port_profile.mant != 0 || !jt_shp_model::due(model.port_tat, time_value)) return 0;
    foreach (model.node_profile[n])
    if (model.node_profile[n].mant != 0 || !jt_shp_model::due(model.node_tat[n], time_value))
      return 0;
    foreach (model.queue_profile[q])
    if (model.queue_profile[q].mant != 0 || !jt_shp_model::due(model.queue_tat[q], time_value))
      return 0;
    return 1;
  endfunction

  // ROUND ROBIN
  function void check_round_robin(longint cycle, int actual, bit slot_here);
    int expected = -1;
    if (!paused(cycle - 1)) begin
      for (int step = 1; step <= num_nodes && expected < 0; step++) begin
        int node = (last_node + step) % num_nodes;
        if (!model.node_profile[node].enable) continue;
        for (int offset = 1; offset <= 16; offset++) begin
          int queue = node * 16 + (last_queue[node] + offset) % 16;
          if (model.queue_profile[queue].enable && last_select[queue] <= cycle - 8 &&
              waiting_head(queue, cycle) >= 0) begin
            expected = queue;
            break;
          end
        end
      end
    end
    round_robin_checks++;
    if (expected != actual && !(actual < 0 && slot_here))
      error($sformatf("round robin at t=%0d chose queue %0d, expected %0d (last node %0d)",
                      time_of(cycle), actual, expected, last_node));
  endfunction

  // LIVENESS
  // A queue whose conditions have all held for the bound must have been chosen.
  function void check_liveness(longint cycle);
    longint pause_from = last_pause_high + 2;
    liveness_checks++;
    if (paused(cycle - 1)) return;
    for (int queue = 0; queue < num_queues; queue++) begin
      int node = queue / 16;
      longint taken = waiting_head(queue, cycle);
      longint from;
      int level = jt_shp_coverage::HELD_NONE;
      longint parts[7];
      int levels[7];
      longint bound;
      if (taken < 0) continue;
      from = taken + 2;
      parts = '{last_select[queue] + 8, queue_enable_from[queue], node_enable_from[node],
                queue_due_from[queue], node_due_from[node], port_due_from, pause_from};
      levels = '{jt_shp_coverage::HELD_SERVICE, jt_shp_coverage::HELD_DISABLED,
                 jt_shp_coverage::HELD_DISABLED, jt_shp_coverage::HELD_QUEUE,
                 jt_shp_coverage::HELD_NODE, jt_shp_coverage::HELD_PORT,
                 jt_shp_coverage::HELD_PAUSE};
      foreach (parts[position]) begin
        if (parts[position] > from) begin
          from = parts[position];
          level = levels[position];
        end
      end
      if (level != jt_shp_coverage::HELD_NONE && from > cycle) held_level[queue] = level;
      // A commit leaves any old calendar entry where it is, and the entity is only re-checked
      // when that entry comes up, up to one calendar span later.
      bound = selection_bound;
      if (queue_commit_cycle[queue] + calendar_span + queue_lateness >= from ||
          node_commit_cycle[node] + calendar_span + node_lateness >= from)
        bound += calendar_span;
      if (cycle - from > bound && reported_head[queue] != taken) begin
        reported_head[queue] = taken;
        error($sformatf("queue %0d selectable since t=%0d and not chosen by t=%0d (bound %0d)",
                        queue, time_of(from), time_of(cycle), bound));
      end
    end
  endfunction

  // END
  function void final_check(longint cycle);
    advance(cycle);
    if (ops.size() != 0) error($sformatf("%0d host ops never resolved, first %s", ops.size(),
                                         ops[0].text()));
    if (hold_count != 0) error("a command write never finished");
    if (running) check_liveness(model_cycle - 1);
  endfunction

  function void report();
    $display(
        "%s: %0d dequeues (%0d checked), %0d host ops (%0d with several matching slots), %0d round robin checks, %0d liveness scans, %0d cycles unchecked across %0d resets",
        name, dequeues, dequeues_checked, host_ops, ambiguous_slots, round_robin_checks,
        liveness_checks, unchecked, resets);
    $display("%s: request delay %0d to %0d cycles, longest host wait %0d cycles", name, lag_low,
             lag_high, longest_host_wait);
  endfunction
endclass
