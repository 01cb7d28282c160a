// Dequeues after rare hold-backs: a late enable and a stale calendar entry.

// HELD LEVELS
// The enable trials offer a head around the slot of a commit that enables its queue or node, so
// that the 16-cycle scan sees the head held by the disable and the dequeue follows within 8 or 32
// cycles. The parked trials leave a head waiting for an old calendar entry far out while the
// reference model holds it by nothing, or only by the dequeue before it.
class jt_shp_held_levels_test extends jt_shp_trial_test;
  localparam int HELD_NONE = jt_shp_coverage::HELD_NONE;
  localparam int HELD_DISABLED = jt_shp_coverage::HELD_DISABLED;
  localparam int HELD_SERVICE = jt_shp_coverage::HELD_SERVICE;

  longint span;
  longint commit_lag;
  jt_shp_profile_s parked;
  jt_shp_profile_s faster;  // 384 clocks of debt after the first dequeue

  function new(jt_shp_env env);
    super.new(env);
    span = 32 * longint'(env.cal_slots);
    parked = make_profile(166500, 25, 0, 0);
    faster = shaped(10.0, 256);
  endfunction

  // Level and wait bin of the one held_cg sample taken since the snapshot.
  function bit new_sample(int unsigned earlier[7][6], output int level, output int wait_bin);
    int found = 0;
    level = -1;
    wait_bin = -1;
    foreach (earlier[h, w]) begin
      if (env.coverage.held_hits[h][w] == earlier[h][w]) continue;
      found += env.coverage.held_hits[h][w] - earlier[h][w];
      level = h;
      wait_bin = w;
    end
    return found == 1;
  endfunction

  // Enables the target with the head offered at the given offset from the predicted slot, with
  // the slot at the given phase of the 16-cycle scan.
  task enable_trial(int target, int index, int queue, int phase, int offset, output int level,
                    output int wait_bin);
    longint slot;
    longint start;
    longint count = dequeue_count[queue];
    int unsigned earlier[7][6];
    string what = $sformatf("%s %0d phase %0d offset %0d", jt_shp_target_name(target), index,
                            phase, offset);
    level = -1;
    wait_bin = -1;

    // DISABLE
    commit_tracked(target, index, make_profile(0, 0, 0, 0, 0), 1, slot);
    env.wait_cycles(24);
    while (((env.cycle() + commit_lag) & 15) != phase) env.wait_cycles(1);
    earlier = env.coverage.held_hits;

    // ENABLE AND OFFER
    start = env.cycle();
    fork
      commit_tracked(target, index, make_profile(0, 0, 0, 0, 1), 1, slot);
      begin
        env.wait_cycles(int'(commit_lag) + offset);
        env.qm.push_packet(queue, 64, env.cycle());
      end
    join
    wait_dequeues(queue, count + 1, 200 + selection_bound, what);
    if (dequeue_count[queue] != count + 1) return;
    env.wait_cycles(16);

    if (!new_sample(earlier, level, wait_bin)) begin
      env.fail($sformatf("%s: not exactly one held sample for the dequeue", what));
      return;
    end
    $display("%s: %s: slot %0d after the write, head t=%0d, selected t=%0d, held %0d, wait %0d",
             env.test_name, what, slot - start, time_of(head_cycle[queue]),
             time_of(last_selection[queue]), level, last_selection[queue] - head_cycle[queue]);
  endtask

  task enable_trials(int target, int index, int queue, ref int unsigned hits[6]);
    int offsets[6] = '{-20, -12, -1, 0, 1, 2};
    int phases[4] = '{9, 10, 12, 14};
    int level;
    int wait_bin;
    foreach (phases[p])
    foreach (offsets[o]) begin
      enable_trial(target, index, queue, phases[p], offsets[o], level, wait_bin);
      if (level == HELD_DISABLED) hits[wait_bin]++;
    end
  endtask

  // Parks the queue beyond the wheel, refills it and offers its next head after the new wake.
  task parked_trial(int queue, output int level, output int wait_bin);
    longint slot;
    longint wake_time;
    longint limit;
    int unsigned earlier[7][6];
    level = -1;
    wait_bin = -1;

    // PARK
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, parked, 1, slot);
    env.qm.push_packet(queue, 64, env.cycle());
    env.qm.push_packet(queue, 64, env.cycle());
    wait_dequeues(queue, 1, 200 + selection_bound, "park");
    if (dequeue_count[queue] != 1) return;
    env.wait_cycles(8);
    replay_plain(0, WAIT_NONE, "park");
    $display("%s: parked at t=%0d, wake t=%0d", env.test_name, time_of(last_selection[queue]),
             queue_bucket[queue].wake());

    // REFILL
    env.wait_cycles(1000);
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, faster, 1, slot);
    wait_dequeues(queue, 2, 8 + queue_lateness + selection_bound, "refill");
    if (dequeue_count[queue] != 2) return;
    env.wait_cycles(8);
    replay_plain(0, WAIT_NONE, "refill");
    wake_time = queue_bucket[queue].wake();
    check(env.model.queue_tat[queue] == queue_bucket[queue].tat, $sformatf(
          "refill: model TAT %s, own bucket %s", jt_shp_tat_text(env.model.queue_tat[queue]),
          jt_shp_tat_text(queue_bucket[queue].tat)));
    check(env.sb.epoch + wake_time > last_selection[queue] + 8,
          $sformatf("refill: wake t=%0d is not past the write-back", wake_time));
    $display("%s: refilled at t=%0d, first dequeue t=%0d, next wake t=%0d", env.test_name,
             time_of(slot), time_of(last_selection[queue]), wake_time);

    // OFFER AFTER THE WAKE
    wait_until(env.sb.epoch + wake_time + 32);
    earlier = env.coverage.held_hits;
    env.qm.push_packet(queue, 64, env.cycle());
    limit = env.cycle() + span + queue_lateness + selection_bound;
    while (dequeue_count[queue] == 2 && env.cycle() < limit) env.wait_cycles(1);
    if (dequeue_count[queue] == 2) begin
      env.fail($sformatf("parked: queue %0d not selected by t=%0d", queue, time_of(env.cycle())));
      return;
    end
    env.wait_cycles(16);
    replay_plain(0, WAIT_NONE, "parked");
    if (!new_sample(earlier, level, wait_bin)) begin
      env.fail("parked: not exactly one held sample for the dequeue");
      return;
    end
    $display("%s: parked: head t=%0d, selected t=%0d, held %0d, wait %0d", env.test_name,
             time_of(head_cycle[queue]), time_of(last_selection[queue]), level,
             last_selection[queue] - head_cycle[queue]);
  endtask

  // Parks the queues, then refills each so that its first dequeue leaves it due exactly from the
  // cycle after its write-back. The next head goes out with that dequeue and waits for the old
  // entry. The scan sees it held by the dequeue in flight only when it falls 7 cycles after the
  // selection. The commit is written so that the selection should land there, going by the last
  // trial's delay from write to selection, which varies by a few cycles.
  task service_trials(int first_queue, int trials);
    longint slot;
    longint limit;
    longint selection[];
    int level[];
    int service_hits = 0;
    longint selection_lag = 16;
    jt_shp_profile_s exact = shaped(10.0, 632);  // wake 8 clocks after the selection
    selection = new[trials];
    level = new[trials];

    // PARK
    for (int trial = 0; trial < trials; trial++) begin
      commit_tracked(JT_SHP_TARGET_QUEUE, first_queue + trial, parked, 1, slot);
      for (int packet = 0; packet < 3; packet++)
        env.qm.push_packet(first_queue + trial, 64, env.cycle());
    end
    for (int trial = 0; trial < trials; trial++)
      wait_dequeues(first_queue + trial, 1, 200 + selection_bound, "service park");
    env.wait_cycles(1000);

    // REFILL AT EACH PHASE
    for (int trial = 0; trial < trials; trial++) begin
      int queue = first_queue + trial;
      string what = $sformatf("service queue %0d", queue);
      longint start;
      while (((env.cycle() + selection_lag) & 15) != 9) env.wait_cycles(1);
      start = env.cycle();
      commit_tracked(JT_SHP_TARGET_QUEUE, queue, exact, 1, slot);
      wait_dequeues(queue, 2, 8 + queue_lateness + selection_bound, what);
      selection[trial] = last_selection[queue];
      selection_lag = selection[trial] - start;
      env.wait_cycles(64);
      level[trial] = env.sb.held_level[queue];
      check(env.sb.epoch + jt_shp_model::wake(env.model.queue_tat[queue]) == selection[trial] + 8,
            $sformatf("%s: wake t=%0d, selection t=%0d", what, jt_shp_model::wake(
                      env.model.queue_tat[queue]), time_of(selection[trial])));
    end

    // OLD ENTRIES
    limit = env.cycle() + span + queue_lateness + selection_bound;
    for (int trial = 0; trial < trials; trial++)
    while (dequeue_count[first_queue + trial] < 3 && env.cycle() < limit) env.wait_cycles(1);
    for (int trial = 0; trial < trials; trial++) begin
      int queue = first_queue + trial;
      longint wait_cycles = last_selection[queue] - head_cycle[queue];
      if (dequeue_count[queue] < 3) begin
        env.fail($sformatf("service queue %0d: third head not selected by t=%0d", queue,
                           time_of(env.cycle())));
        continue;
      end
      $display("%s: service queue %0d: selected t=%0d (%0d mod 16), head t=%0d, next t=%0d",
               env.test_name, queue, time_of(selection[trial]), selection[trial] % 16,
               time_of(head_cycle[queue]), time_of(last_selection[queue]));
      $display("%s: service queue %0d: held %0d, wait %0d", env.test_name, queue, level[trial],
               wait_cycles);
      if (level[trial] == HELD_SERVICE && wait_cycles > 2048) service_hits++;
    end
    $display("%s: %0d of %0d heads held by their own dequeue and waiting over 2048 cycles",
             env.test_name, service_hits, trials);
    check(service_hits != 0, "no head held by its own dequeue and waiting over 2048 cycles");
  endtask

  virtual task run();
    int unsigned queue_hits[6];
    int unsigned node_hits[6];
    longint start;
    longint slot;
    int level;
    int wait_bin;
    bring_up_open();
    env.host.random_timing = 0;
    start = env.cycle();
    commit_tracked(JT_SHP_TARGET_QUEUE, 3, make_profile(0, 0, 0, 0), 1, slot);
    commit_lag = slot - start;
    $display("%s: commit write to slot %0d cycles", env.test_name, commit_lag);

    // LATE ENABLE
    enable_trials(JT_SHP_TARGET_QUEUE, 3, 3, queue_hits);
    commit_tracked(JT_SHP_TARGET_QUEUE, 18, make_profile(0, 0, 0, 0), 1, slot);
    enable_trials(JT_SHP_TARGET_NODE, 1, 18, node_hits);
    $display("%s: held by a disabled queue, waits by bin %p", env.test_name, queue_hits);
    $display("%s: held by a disabled node, waits by bin %p", env.test_name, node_hits);
    check(queue_hits[1] + node_hits[1] != 0, "no dequeue held by a disable within 8 cycles");
    check(queue_hits[2] + node_hits[2] != 0, "no dequeue held by a disable within 32 cycles");

    // STALE ENTRY
    if (span > 4096) begin
      parked_trial(40, level, wait_bin);
      check(level == HELD_NONE && wait_bin == 5, $sformatf(
            "parked: held %0d wait bin %0d, expected nothing held and a wait over 2048", level,
            wait_bin));
      service_trials(64, 16);
    end else
      $display("%s: parked trials need a span over 4096 clocks, this build has %0d",
               env.test_name, span);

    env.wait_cycles(20);
    env.final_check();
  endtask
endclass

function automatic jt_shp_test_base jt_shp_held_test_create(string name, jt_shp_env env);
  jt_shp_held_levels_test held_levels;
  case (name)
    "held_levels": begin
      held_levels = new(env);
      return held_levels;
    end
    default: return null;
  endcase
endfunction
