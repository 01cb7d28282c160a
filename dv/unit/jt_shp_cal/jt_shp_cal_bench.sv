// Calendar unit bench of one size: stimulus, an entity-level model of the calendar and its checks.
module jt_shp_cal_bench
  import jt_shp_pkg::*;
#(
    parameter int ENTITIES  = 64,
    parameter int CAL_SLOTS = 64
) (
    input  bit enable,
    output bit done,
    output int errors
);

  localparam int INDEX_W = index_bits(ENTITIES);
  localparam longint BOUND = 64 + 2 * ENTITIES + ENTITIES / 16;
  localparam longint WHEEL = 32 * CAL_SLOTS;
  localparam int SCAN = (ENTITIES < 64) ? ENTITIES : 64;
  localparam int PHASES = 5;

  typedef enum int {
    WAKE_DUE,
    WAKE_FAR_PAST,
    WAKE_NEAR,
    WAKE_MID,
    WAKE_EDGE,
    WAKE_FAR,
    WAKE_KEEP,
    WAKE_LATER,
    WAKE_EARLIER,
    WAKE_SOON,
    WAKE_FIXED
  } wake_kind_e;

  typedef struct {
    longint     at;
    int         entity;
    bit         dequeue;
    wake_kind_e kind;
    longint     wake;  // WAKE_FIXED only
  } request_t;

  // DUT PORTS
  bit                          clk;
  logic                        rst_n;
  logic       [  TIME_W-1:0]   csr_time;
  writeback_t                  upd_cal_wb;
  logic       [ENTITIES-1:0]   sel_cal_service;
  logic       [ENTITIES-1:0]   sel_cal_enable;
  release_t   [ WALKERS-1:0]   cal_sel_release;
  logic       [ENTITIES-1:0]   cal_sel_calendar;

  jt_shp_cal #(
      .ENTITIES (ENTITIES),
      .CAL_SLOTS(CAL_SLOTS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_time        (csr_time),
      .upd_cal_wb      (upd_cal_wb),
      .sel_cal_service (sel_cal_service),
      .sel_cal_enable  (sel_cal_enable),
      .cal_sel_release (cal_sel_release),
      .cal_sel_calendar(cal_sel_calendar)
  );

  initial begin
    clk = 1'b0;
    wait (enable);
    forever #2 clk = !clk;
  end

  // MODEL
  // The expected calendar flag of every entity and the wakes it was given.
  // A flag may fall without a release only where the walker may drop.
  bit       [ENTITIES-1:0] model_flag;
  bit       [ENTITIES-1:0] drop_ok;
  bit       [ENTITIES-1:0] drop_disabled;
  longint                  newest_wake    [ENTITIES];
  longint                  peak_wake      [ENTITIES];
  longint                  now;
  longint                  worst_lateness;
  longint                  phase_worst    [string];
  string                   phase_name;
  int                      scan_position;

  // STIMULUS STATE
  request_t                dequeue_plan   [$];  // exact cycles, in time order
  request_t                backlog        [$];  // issued when the port is free
  bit       [ENTITIES-1:0] service_set_next;
  bit       [ENTITIES-1:0] service_clear_next;
  bit       [ENTITIES-1:0] dequeue_pending;
  bit                      loop_mode;
  bit                      saturate_mode;
  bit                      flood_mode;      // saturation with wakes in the next few clocks
  int                      saturate_first;  // lowest entity the saturation inserts
  int                      loop_far_permille;

  // COUNTS
  int                      cycles;
  int                      writebacks;
  int                      inserts;
  int                      releases;
  int                      drops;
  int                      service_drops;
  int                      disable_drops;
  int                      same_cycle_releases;
  int                      phase_hits     [2][PHASES];
  int                      flood_cycles;
  int                      flood_inserts;
  int                      turned_away;     // cycles a re-insert waits behind a write-back insert
  int                      turned_away_run;
  int                      turned_away_longest;

  // RANDOM VALUES
  function automatic longint random_range(longint low, longint high);
    longint span;
    span = high - low + 1;
    if (span <= 1) return low;
    return low + longint'({$urandom(), $urandom()} % 64'(span));
  endfunction

  function automatic longint wake_for(wake_kind_e kind, int entity);
    case (kind)
      WAKE_DUE: return now - random_range(0, 200);
      WAKE_FAR_PAST: return now - random_range(1000, 64'd1 << 44);
      WAKE_NEAR: return now + random_range(1, 64);
      WAKE_MID: return now + random_range(65, WHEEL - 65);
      WAKE_EDGE: return now + random_range(WHEEL - 96, WHEEL + 96);
      WAKE_FAR: return now + random_range(WHEEL + 97, 2 * WHEEL + WHEEL / 2);
      WAKE_KEEP: return (newest_wake[entity] > now) ? newest_wake[entity] : now + 1;
      WAKE_LATER: return ((newest_wake[entity] > now) ? newest_wake[entity] : now) + random_range(1, 80);
      WAKE_EARLIER: return now + random_range(1, 6);
      WAKE_SOON: return now + random_range(1, 16);
      default: return 0;
    endcase
  endfunction

  function automatic wake_kind_e random_kind();
    int pick;
    pick = $urandom_range(99, 0);
    if (pick < 25) return WAKE_DUE;
    if (pick < 28) return WAKE_FAR_PAST;
    if (pick < 55) return WAKE_NEAR;
    if (pick < 75) return WAKE_MID;
    if (pick < 82) return WAKE_EDGE;
    if (pick < 90) return WAKE_FAR;
    if (pick < 94) return WAKE_KEEP;
    if (pick < 97) return WAKE_LATER;
    return WAKE_EARLIER;
  endfunction

  function automatic longint request_wake(request_t request);
    return (request.kind == WAKE_FIXED) ? request.wake : wake_for(request.kind, request.entity);
  endfunction

  // Write-back of a wake with a TAT that rounds up to it
  function automatic writeback_t make_writeback(int entity, bit dequeue, longint wake);
    writeback_t writeback;
    logic signed [TAT_W-1:0] tat;
    logic [FRAC_W-1:0] fraction;
    fraction = ($urandom_range(3, 0) == 0) ? '0 : FRAC_W'($urandom());
    tat = (TAT_W'(wake) <<< FRAC_W) - TAT_W'(fraction);
    writeback.valid = 1'b1;
    writeback.index = QUEUE_W'(entity);
    writeback.dequeue = dequeue;
    writeback.tat = tat;
    writeback.wake = wake;
    writeback.due = tat <= (TAT_W'(now) <<< FRAC_W);
    return writeback;
  endfunction

  // RESET
  task automatic apply_reset();
    rst_n = 1'b0;
    upd_cal_wb = '0;
    sel_cal_service = '0;
    csr_time = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    now = 0;
    csr_time = '0;
    model_flag = '0;
    drop_ok = '0;
    service_set_next = '0;
    service_clear_next = '0;
    dequeue_pending = '0;
    dequeue_plan.delete();
    backlog.delete();
    for (int entity = 0; entity < ENTITIES; entity++) begin
      newest_wake[entity] = 0;
      peak_wake[entity] = 0;
    end
  endtask

  // CHECKS OF ONE CYCLE
  task automatic check_cycle();
    bit [ENTITIES-1:0] released;
    bit [ENTITIES-1:0] same_onehot;
    bit [ENTITIES-1:0] difference;
    bit                insert;
    int                entity;

    // Unknown outputs
    if ($isunknown(cal_sel_calendar)) begin
      errors++;
      $error("%m: t=%0d calendar flags unknown: %b", now, cal_sel_calendar);
    end
    for (int walker = 0; walker < WALKERS; walker++) begin
      if ($isunknown(cal_sel_release[walker].valid) ||
          (cal_sel_release[walker].valid && $isunknown(cal_sel_release[walker].index))) begin
        errors++;
        $error("%m: t=%0d walker %0d release unknown: %b", now, walker, cal_sel_release[walker]);
      end
    end

    // Flags at the start of the cycle
    difference = cal_sel_calendar ^ model_flag;
    if (difference != '0) begin
      for (int index = 0; index < ENTITIES; index++) begin
        if (difference[index]) begin
          if (model_flag[index] && drop_ok[index]) begin
            model_flag[index] = 1'b0;
            drops++;
            if (drop_disabled[index]) begin
              disable_drops++;
            end else begin
              service_drops++;
            end
          end else begin
            errors++;
            $error("%m: t=%0d entity %0d calendar flag %0b, expected %0b", now, index,
                   cal_sel_calendar[index], model_flag[index]);
            model_flag[index] = cal_sel_calendar[index];
          end
        end
      end
    end

    // Releases
    released = '0;
    same_onehot = '0;
    if (upd_cal_wb.valid) same_onehot[upd_cal_wb.index] = 1'b1;
    for (int walker = 0; walker < WALKERS; walker++) begin
      if (cal_sel_release[walker].valid) begin
        automatic longint wake;
        automatic longint peak;
        automatic bit same;
        automatic bit due;
        entity = int'(cal_sel_release[walker].index);
        if (entity >= ENTITIES) begin
          errors++;
          $error("%m: t=%0d release of entity %0d out of range", now, entity);
          continue;
        end
        if (released[entity]) begin
          errors++;
          $error("%m: t=%0d entity %0d released by both walkers", now, entity);
        end
        released[entity] = 1'b1;
        releases++;
        same = same_onehot[entity];
        wake = same ? longint'(upd_cal_wb.wake) : newest_wake[entity];
        due = same ? upd_cal_wb.due : (wake <= now);
        peak = (same && wake > peak_wake[entity]) ? wake : peak_wake[entity];
        if (same) same_cycle_releases++;
        if (!model_flag[entity]) begin
          errors++;
          $error("%m: t=%0d entity %0d released without a calendar entry", now, entity);
        end
        if (!due) begin
          errors++;
          $error("%m: t=%0d entity %0d released early, newest wake %0d", now, entity, wake);
        end
        if (!sel_cal_enable[entity]) begin
          errors++;
          $error("%m: t=%0d entity %0d released while disabled", now, entity);
        end
        if (sel_cal_service[entity] && !same) begin
          errors++;
          $error("%m: t=%0d entity %0d released while in service", now, entity);
        end
        if (model_flag[entity]) begin
          if (now - peak > worst_lateness) worst_lateness = now - peak;
          if (!phase_worst.exists(phase_name) || now - peak > phase_worst[phase_name]) begin
            phase_worst[phase_name] = now - peak;
          end
          if (now - peak > BOUND) begin
            errors++;
            $error("%m: t=%0d entity %0d released %0d clocks after wake %0d, bound %0d", now,
                   entity, now - peak, peak, BOUND);
          end
        end
      end
    end

    // Entries past their bound
    for (int count = 0; count < SCAN; count++) begin
      entity = scan_position;
      scan_position = (scan_position + 1) % ENTITIES;
      if (model_flag[entity] && !released[entity] && now > peak_wake[entity] + BOUND) begin
        errors++;
        $error("%m: t=%0d entity %0d still on the calendar, wake %0d, bound %0d", now, entity,
               peak_wake[entity], BOUND);
        model_flag[entity] = 1'b0;
      end
    end

    // Write-back and the flags expected at the start of the next cycle
    drop_ok = model_flag & ~released & (~sel_cal_enable | (sel_cal_service & ~same_onehot));
    drop_disabled = ~sel_cal_enable;
    insert = 1'b0;
    if (upd_cal_wb.valid) begin
      entity = int'(upd_cal_wb.index);
      writebacks++;
      insert = !upd_cal_wb.due && !model_flag[entity];
      newest_wake[entity] = upd_cal_wb.wake;
      if (insert) begin
        peak_wake[entity] = upd_cal_wb.wake;
        inserts++;
      end else if (model_flag[entity] && upd_cal_wb.wake > peak_wake[entity]) begin
        peak_wake[entity] = upd_cal_wb.wake;
      end
      if (upd_cal_wb.dequeue) service_clear_next[entity] = 1'b1;
    end
    model_flag = model_flag & ~released;
    if (insert) model_flag[entity] = 1'b1;

    if (loop_mode) begin
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (cal_sel_release[walker].valid) begin
          schedule_loop(int'(cal_sel_release[walker].index));
        end
      end
    end
  endtask

  // A released entity comes back in debt after a round trip, as under full load
  task automatic schedule_loop(int entity);
    request_t request;
    request.at = now + random_range(8, 16);
    request.entity = entity;
    request.dequeue = 1'b1;
    if ($urandom_range(999, 0) < loop_far_permille) begin
      request.kind = WAKE_FAR;
    end else begin
      request.kind = ($urandom_range(1, 0) == 0) ? WAKE_NEAR : WAKE_MID;
    end
    request.wake = 0;
    backlog.push_back(request);
  endtask

  // DRIVE ONE CYCLE
  // Inputs change just after the clock edge, and the checks run at the
  // falling edge, when the walkers' releases have settled.
  task automatic next_cycle();
    writeback_t writeback;
    bit issued;

    @(negedge clk);
    check_phase();
    check_cycle();
    @(posedge clk);
    #1;
    now++;
    cycles++;
    csr_time = TIME_W'(now);

    // Edge effects
    sel_cal_service = (sel_cal_service | service_set_next) & ~service_clear_next;
    dequeue_pending = dequeue_pending & ~service_clear_next;
    service_set_next = '0;
    service_clear_next = '0;

    // Write-back of this cycle
    issued = 1'b0;
    writeback = '0;
    if (dequeue_plan.size() != 0 && dequeue_plan[0].at <= now) begin
      automatic request_t request = dequeue_plan.pop_front();
      writeback = make_writeback(request.entity, 1'b1, request_wake(request));
      issued = 1'b1;
    end else begin
      for (int index = 0; index < backlog.size(); index++) begin
        if (backlog[index].at <= now) begin
          automatic request_t request = backlog[index];
          backlog.delete(index);
          writeback = make_writeback(request.entity, request.dequeue, request_wake(request));
          issued = 1'b1;
          break;
        end
      end
    end
    // Under saturation every free cycle inserts an entity without an entry
    if (!issued && saturate_mode) begin
      automatic int span = ENTITIES - saturate_first;
      automatic int start = $urandom_range(span - 1, 0);
      for (int count = 0; count < span; count++) begin
        automatic int entity = saturate_first + (start + count) % span;
        if (!model_flag[entity]) begin
          automatic wake_kind_e kind = ($urandom_range(999, 0) < loop_far_permille) ? WAKE_FAR :
              ($urandom_range(1, 0) == 0) ? WAKE_NEAR : WAKE_MID;
          if (flood_mode) kind = WAKE_SOON;
          writeback = make_writeback(entity, 1'b0, wake_for(kind, entity));
          break;
        end
      end
    end
    upd_cal_wb = writeback;
  endtask

  // Selection of an entity: in service from the next cycle to its write-back
  task automatic select(int entity, wake_kind_e kind, int delay);
    request_t request;
    service_set_next[entity] = 1'b1;
    dequeue_pending[entity] = 1'b1;
    request.at = now + delay;
    request.entity = entity;
    request.dequeue = 1'b1;
    request.kind = kind;
    request.wake = 0;
    dequeue_plan.push_back(request);
  endtask

  task automatic request_writeback(int entity, bit dequeue, wake_kind_e kind, longint at);
    request_t request;
    request.at = at;
    request.entity = entity;
    request.dequeue = dequeue;
    request.kind = kind;
    request.wake = 0;
    backlog.push_back(request);
  endtask

  // WALK PHASE COVERAGE
  // The cycle of a directed write-back against the walker's visit of its
  // entity: before the visit, at the read edge, between read and decision, in
  // the decision cycle and after it. The visit is seen through the walker's
  // own signals, for coverage only.
  int      phase_entity;
  bit      phase_dequeue;
  longint  phase_writeback_time;
  longint  phase_visits        [$];

  task automatic check_phase();
    if (phase_entity < 0) return;
    for (int walker = 0; walker < WALKERS; walker++) begin
      if (u_dut.walker_visit[walker] && int'(u_dut.walker_visit_entity[walker]) == phase_entity) begin
        phase_visits.push_back(now);
      end
    end
  endtask

  task automatic close_phase();
    foreach (phase_visits[index]) begin
      automatic longint distance = phase_writeback_time - phase_visits[index];
      if (distance >= -8 && distance <= 8) begin
        automatic int phase = (distance < 0) ? 0 : (distance >= 3) ? 4 : int'(distance) + 1;
        phase_hits[phase_dequeue][phase]++;
      end
    end
    phase_visits.delete();
    phase_entity = -1;
  endtask

  task automatic wait_quiet(int limit);
    int waited;
    waited = 0;
    while ((model_flag != '0 || dequeue_plan.size() != 0 || backlog.size() != 0 ||
            upd_cal_wb.valid) && waited < limit) begin
      next_cycle();
      waited++;
    end
    repeat (8) next_cycle();
  endtask

  // DIRECTED WALK RACES
  // One entity is inserted with a near wake, with up to three others in its
  // slot, and a second write-back of it lands at each offset around the
  // walk of the slot.
  task automatic run_races();
    wake_kind_e kinds[6] = '{WAKE_DUE, WAKE_FAR_PAST, WAKE_LATER, WAKE_FAR, WAKE_KEEP, WAKE_EARLIER};
    for (int offset = -4; offset <= 10; offset++) begin
      for (int kind = 0; kind < 6; kind++) begin
        for (int dequeue = 0; dequeue < 2; dequeue++) begin
          automatic int entity = $urandom_range(ENTITIES - 1, 0);
          automatic int fillers = $urandom_range(3, 0);
          automatic longint wake;
          automatic longint slot_end;
          automatic longint race_time;
          wait_quiet(8 * int'(WHEEL) + 1000);
          sel_cal_enable = '1;

          // Insert the entity and its slot mates
          wake = now + 40 + random_range(0, 31);
          slot_end = ((wake >> SLOT_SHIFT) + 1) << SLOT_SHIFT;
          upd_cal_wb = make_writeback(entity, 1'b0, wake);
          next_cycle();
          for (int filler = 0; filler < fillers; filler++) begin
            automatic int mate = (entity + 1 + filler) % ENTITIES;
            upd_cal_wb = make_writeback(mate, 1'b0, (wake & ~64'd31) + random_range(0, 31));
            next_cycle();
          end
          upd_cal_wb = '0;

          // Race write-back
          race_time = slot_end + offset;
          phase_entity = entity;
          phase_dequeue = dequeue[0];
          phase_writeback_time = race_time;
          while (now < race_time - 7) next_cycle();
          if (dequeue != 0) begin
            select(entity, kinds[kind], int'(race_time - now));
          end else begin
            request_writeback(entity, 1'b0, kinds[kind], race_time);
          end
          while (now < race_time + 8) next_cycle();
          close_phase();
        end
      end
    end
  endtask

  // RANDOM TRAFFIC
  task automatic run_random(int count, int writeback_permille, int select_permille,
                            int enable_permille);
    for (int step = 0; step < count; step++) begin
      if ($urandom_range(999, 0) < writeback_permille && backlog.size() < 4) begin
        request_writeback($urandom_range(ENTITIES - 1, 0), 1'b0, random_kind(), now + 1);
      end
      if ($urandom_range(999, 0) < select_permille) begin
        automatic int entity = $urandom_range(ENTITIES - 1, 0);
        if (!dequeue_pending[entity] && !sel_cal_service[entity] && !service_set_next[entity]) begin
          select(entity, random_kind(), 7);
        end
      end
      if ($urandom_range(999, 0) < enable_permille) begin
        automatic int entity = $urandom_range(ENTITIES - 1, 0);
        sel_cal_enable[entity] = !sel_cal_enable[entity];
        if (sel_cal_enable[entity]) begin
          request_writeback(entity, 1'b0, random_kind(), now + 7);
        end
      end
      next_cycle();
    end
  endtask

  // FULL LOAD
  // Every entity starts in debt in one slot, then each release comes back in
  // debt after a round trip, with some wakes beyond the wheel.
  task automatic run_load(int count, int far_permille);
    sel_cal_enable = '1;
    loop_mode = 1'b1;
    loop_far_permille = far_permille;
    for (int entity = 0; entity < ENTITIES; entity++) begin
      request_writeback(entity, 1'b0, WAKE_FIXED, now + 1);
      backlog[$].wake = now + ENTITIES + 32;
    end
    repeat (count) next_cycle();
    loop_mode = 1'b0;
  endtask

  // Saturation: an insert in every cycle in which some entity has no entry
  task automatic run_saturate(int count, int far_permille);
    sel_cal_enable = '1;
    saturate_mode = 1'b1;
    saturate_first = 0;
    loop_far_permille = far_permille;
    repeat (count) next_cycle();
    saturate_mode = 1'b0;
  endtask

  // Starvation: half of the entities wait beyond the wheel and all fall into
  // the walker's farthest slot, so each of their walks needs a re-insert,
  // while the other half keep the insert port busy with near wakes.
  task automatic run_starve(int count);
    sel_cal_enable = '1;
    for (int entity = 0; entity < ENTITIES / 2; entity++) begin
      request_writeback(entity, 1'b0, WAKE_FIXED, now + 1);
      backlog[$].wake = now + 4 * WHEEL;
    end
    while (backlog.size() != 0) next_cycle();
    saturate_mode = 1'b1;
    saturate_first = ENTITIES / 2;
    loop_far_permille = 0;
    repeat (count) next_cycle();
    saturate_mode = 1'b0;
  endtask

  // Flood: a few entities wait beyond the wheel, so each needs a re-insert when
  // its parked entry comes up, while all others are put back in debt as soon
  // as they are released, with wakes a few clocks ahead. The insert port then
  // sees a write-back insert in every cycle that it can, and a re-insert may
  // wait only until the entities without an entry run out.
  task automatic run_flood(int far_count, int count);
    sel_cal_enable = '1;
    for (int entity = 0; entity < far_count; entity++) begin
      request_writeback(entity, 1'b0, WAKE_FIXED, now + 1);
      backlog[$].wake = now + WHEEL + random_range(64, WHEEL);
    end
    while (backlog.size() != 0) next_cycle();
    saturate_mode = 1'b1;
    flood_mode = 1'b1;
    saturate_first = far_count;
    loop_far_permille = 0;
    repeat (count) begin
      next_cycle();
      flood_cycles++;
      if (upd_cal_wb.valid && !upd_cal_wb.due) flood_inserts++;
    end
    saturate_mode = 1'b0;
    flood_mode = 1'b0;
  endtask

  // Re-inserts turned away by write-back inserts during a flood, seen at the
  // port for coverage only
  always @(negedge clk) begin
    if (flood_mode && rst_n === 1'b1) begin
      if (u_dut.pending_valid && (|u_dut.walker_reinsert_valid)) begin
        turned_away++;
        turned_away_run++;
        if (turned_away_run > turned_away_longest) turned_away_longest = turned_away_run;
      end else begin
        turned_away_run = 0;
      end
    end
  end

  // Drain: no new write-backs until every entry has been released
  task automatic drain();
    longint latest;
    latest = now;
    for (int entity = 0; entity < ENTITIES; entity++) begin
      if (model_flag[entity] && peak_wake[entity] > latest) latest = peak_wake[entity];
    end
    while (dequeue_plan.size() != 0 || backlog.size() != 0) next_cycle();
    for (int entity = 0; entity < ENTITIES; entity++) begin
      if (model_flag[entity] && peak_wake[entity] > latest) latest = peak_wake[entity];
    end
    while (now <= latest + BOUND + 2) next_cycle();
    if (model_flag != '0 || cal_sel_calendar !== '0) begin
      errors++;
      $error("%m: t=%0d entries left after the drain: %0d", now, $countones(cal_sel_calendar));
    end
  endtask

  initial begin
    int random_cycles;
    int load_cycles;
    errors = 0;
    done = 1'b0;
    cycles = 0;
    writebacks = 0;
    inserts = 0;
    releases = 0;
    drops = 0;
    service_drops = 0;
    disable_drops = 0;
    same_cycle_releases = 0;
    worst_lateness = 0;
    scan_position = 0;
    loop_mode = 1'b0;
    saturate_mode = 1'b0;
    flood_mode = 1'b0;
    saturate_first = 0;
    loop_far_permille = 0;
    flood_cycles = 0;
    flood_inserts = 0;
    turned_away = 0;
    turned_away_run = 0;
    turned_away_longest = 0;
    phase_entity = -1;
    foreach (phase_hits[dequeue, phase]) phase_hits[dequeue][phase] = 0;
    sel_cal_enable = '1;
    sel_cal_service = '0;
    upd_cal_wb = '0;
    rst_n = 1'b0;
    csr_time = '0;
    wait (enable);
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 40000;
    load_cycles = random_cycles / 2;

    apply_reset();

    // Directed races around the walk
    phase_name = "races";
    run_races();
    wait_quiet(8 * int'(WHEEL) + 1000);

    // Random traffic with service and enables, then a reset in mid-traffic
    phase_name = "random";
    run_random(random_cycles / 2, 500, 60, 3);
    apply_reset();
    sel_cal_enable = '1;
    run_random(random_cycles / 2, 900, 120, 2);
    sel_cal_enable = '1;
    drain();

    // Full load
    phase_name = "load";
    run_load(load_cycles, 0);
    drain();
    run_load(load_cycles, 100);
    drain();
    phase_name = "saturate";
    run_saturate(load_cycles, 100);
    drain();
    run_saturate(load_cycles, 600);
    drain();
    phase_name = "starve";
    run_starve(2 * int'(WHEEL) + load_cycles);
    drain();

    // Re-inserts against a write-back insert in every cycle, first with too
    // few far entries to fill a re-insert queue, then with many
    phase_name = "flood";
    run_flood(3, 2 * int'(WHEEL) + 4 * int'(BOUND));
    drain();
    run_flood(ENTITIES / 8, 2 * int'(WHEEL) + 4 * int'(BOUND));
    drain();
    if (turned_away == 0) begin
      errors++;
      $error("%m: no re-insert waited behind a write-back insert");
    end

    for (int dequeue = 0; dequeue < 2; dequeue++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        if (phase_hits[dequeue][phase] == 0) begin
          errors++;
          $error("%m: no race write-back (dequeue %0d) in walk phase %0d", dequeue, phase);
        end
      end
    end
    $display("jt_shp_cal %0d entities %0d slots: %0d cycles, %0d write-backs, %0d inserts, %0d releases (%0d with a same-cycle write-back), %0d drops, worst lateness %0d clocks (bound %0d), %0d errors",
             ENTITIES, CAL_SLOTS, cycles, writebacks, inserts, releases, same_cycle_releases,
             drops, worst_lateness, BOUND, errors);
    $display("  drops: %0d of disabled entities, %0d of queues in service", disable_drops,
             service_drops);
    $display("  flood: write-back inserts in %0d of %0d cycles, a re-insert turned away in %0d cycles, at most %0d in a row",
             flood_inserts, flood_cycles, turned_away, turned_away_longest);
    foreach (phase_worst[name]) $display("  worst lateness in %s: %0d clocks", name, phase_worst[name]);
    for (int dequeue = 0; dequeue < 2; dequeue++) begin
      $display("  race write-backs (dequeue %0d) by walk phase: before %0d, read %0d, between %0d, decision %0d, after %0d",
               dequeue, phase_hits[dequeue][0], phase_hits[dequeue][1], phase_hits[dequeue][2],
               phase_hits[dequeue][3], phase_hits[dequeue][4]);
    end
    done = 1'b1;
  end

endmodule
