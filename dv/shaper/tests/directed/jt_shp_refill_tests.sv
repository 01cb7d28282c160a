// Refills of queues parked beyond the calendar span.

// REFILL WHILE PARKED
// Two queues of one node are parked beyond the wheel at 8 kb/s, with their entries in one slot. A
// refill with a faster profile makes a queue due at once, and its first dequeue after the refill
// leaves it in debt while the old entry is still ahead, so its second dequeue waits for that entry.
// The first queue is refilled at a random point of its entry's turn. The second is refilled just
// after the first was released, when its own entry has just been put back a whole span ahead.
class jt_shp_refill_parked_test extends jt_shp_trial_test;
  longint span;
  longint bound;  // 32 S + L max
  jt_shp_profile_s parked;
  jt_shp_profile_s faster;  // 384 clocks of debt after the first dequeue
  jt_shp_profile_s nearest;  // 32 clocks of debt

  function new(jt_shp_env env);
    super.new(env);
    span = 32 * longint'(env.cal_slots);
    bound = span + queue_lateness;

    // Both faster profiles cost 640 clocks for a 64-byte packet. Against their tolerances the
    // first dequeue after the refill leaves the queue in debt well past its write-back, and the
    // smaller debt puts the next wake as far as it can be ahead of the old entry.
    parked = make_profile(166500, 25, 0, 0);
    faster = shaped(10.0, 256);
    nearest = shaped(10.0, 608);
  endfunction

  // Refills the queue, then returns the delay of its second dequeue after the wake that the
  // reference model gives once the first is applied. The flags are read between the two where the
  // debt leaves time for it.
  task refill(int queue, jt_shp_profile_s profile, bit check_flags, string what,
              output longint delay);
    longint slot;
    longint read_slot;
    longint count = dequeue_count[queue];
    longint first;
    longint wake_time;
    longint old_wake = queue_bucket[queue].wake();
    longint limit;
    jt_shp_tat_t seen;
    bit [4:0] flags;
    delay = -1;

    // REFILL
    commit_tracked(JT_SHP_TARGET_QUEUE, queue, profile, 1, slot);
    $display("%s: %s: queue %0d refilled at t=%0d, its parked wake t=%0d", env.test_name, what,
             queue, time_of(slot), old_wake);
    check(old_wake > time_of(slot) + span, $sformatf("%s: wake t=%0d not beyond the wheel", what,
                                                     old_wake));

    // FIRST DEQUEUE, DUE AT ONCE
    wait_dequeues(queue, count + 1, 8 + queue_lateness + selection_bound, {what, ": first"});
    if (dequeue_count[queue] != count + 1) return;
    first = last_selection[queue];
    env.wait_cycles(8);
    replay_plain(0, WAIT_NONE, what);
    wake_time = jt_shp_model::wake(env.model.queue_tat[queue]);
    check(env.model.queue_tat[queue] == queue_bucket[queue].tat, $sformatf(
          "%s: model TAT %s, own bucket %s", what, jt_shp_tat_text(env.model.queue_tat[queue]),
          jt_shp_tat_text(queue_bucket[queue].tat)));
    check(wake_time > time_of(first) + 7, $sformatf(
          "%s: wake t=%0d is due at the write-back of the selection at t=%0d", what, wake_time,
          time_of(first)));
    $display("%s: %s: first dequeue selected at t=%0d, next wake t=%0d", env.test_name, what,
             time_of(first), wake_time);

    // The queue is in debt and still holds its old entry, so its ok flag stays clear.
    if (check_flags) begin
      read_tat(JT_SHP_TARGET_QUEUE, queue, seen, flags);
      wait_slot(read_slot);
      check(read_slot >= 0 && time_of(read_slot) < wake_time, $sformatf(
            "%s: flags read at the slot of t=%0d, not before the wake", what, time_of(read_slot)));
      if (seen !== queue_bucket[queue].tat)
        env.fail($sformatf("%s: TAT read %s, own bucket %s", what, jt_shp_tat_text(seen),
                           jt_shp_tat_text(queue_bucket[queue].tat)));
      if (flags[JT_SHP_FLAG_OK] || !flags[JT_SHP_FLAG_CALENDAR] || !flags[JT_SHP_FLAG_HEAD])
        env.fail($sformatf("%s: flags %05b at t=%0d, expected head and calendar without ok", what,
                           flags, time_of(read_slot)));
    end

    // SECOND DEQUEUE
    // The wait runs to twice the bound, so that a delay past the bound is still measured.
    limit = env.sb.epoch + wake_time + 2 * bound;
    while (dequeue_count[queue] == count + 1 && env.cycle() < limit) env.wait_cycles(1);
    if (dequeue_count[queue] == count + 1) begin
      env.fail($sformatf("%s: queue %0d due at t=%0d not selected by t=%0d", what, queue,
                         wake_time, time_of(env.cycle())));
      return;
    end
    delay = time_of(last_selection[queue]) - wake_time;
    $display("%s: %s: second dequeue selected at t=%0d, %0d clocks after its wake (bound %0d)",
             env.test_name, what, time_of(last_selection[queue]), delay, bound);
    check(delay >= 0, $sformatf("%s: selected before its wake", what));
    env.wait_cycles(8);
    replay_plain(0, WAIT_NONE, what);
  endtask

  virtual task run();
    longint slot;
    longint delay;
    int first_queue = 5;
    int second_queue = 6;
    bring_up_open();
    env.host.random_timing = 0;
    $display("%s: span %0d clocks, L max %0d, bound %0d", env.test_name, span, queue_lateness,
             bound);

    // PARK
    // Both heads go in on consecutive cycles, so the two write-backs fall in one slot but for one
    // time in 32.
    commit_tracked(JT_SHP_TARGET_QUEUE, first_queue, parked, 1, slot);
    commit_tracked(JT_SHP_TARGET_QUEUE, second_queue, parked, 1, slot);
    for (int packet = 0; packet < 3; packet++) begin
      env.qm.push_packet(first_queue, 64, env.cycle());
      env.qm.push_packet(second_queue, 64, env.cycle());
    end
    wait_dequeues(first_queue, 1, 200, "park");
    wait_dequeues(second_queue, 1, 200, "park");
    env.wait_cycles(8);
    replay_plain(0, WAIT_NONE, "park");
    $display("%s: parked at t=%0d and t=%0d", env.test_name, time_of(last_selection[first_queue]),
             time_of(last_selection[second_queue]));

    // REFILL AT A RANDOM POINT
    env.wait_cycles(int'(span / 2) + $urandom_range(0, int'(span)));
    refill(first_queue, faster, 1, "random point", delay);
    if (delay >= 0) figure("second_dequeue_delay", delay, bound);

    // REFILL JUST AFTER THE ENTRY WAS PUT BACK
    // The first queue's release is its entry coming up, and the second queue's entry in the same
    // or the next slot has been put back a span ahead within 64 clocks of it.
    wait_until(last_selection[first_queue] + 64);
    refill(second_queue, nearest, 0, "entry just put back", delay);
    if (delay >= 0) figure("second_dequeue_delay_far_entry", delay, bound);

    env.wait_cycles(20);
    replay_plain(0, WAIT_NONE, "end");
    expect_tat(JT_SHP_TARGET_QUEUE, first_queue, "end");
    expect_tat(JT_SHP_TARGET_QUEUE, second_queue, "end");
    env.final_check();
  endtask
endclass

function automatic jt_shp_test_base jt_shp_refill_test_create(string name, jt_shp_env env);
  jt_shp_refill_parked_test refill_parked;
  case (name)
    "refill_parked": begin
      refill_parked = new(env);
      return refill_parked;
    end
    default: return null;
  endcase
endfunction
