// Assertions for the calendar: one place per entity on the lists or the insert path, and release timing.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_shp_cal_checker
  import jt_shp_pkg::*;
#(
    parameter int ENTITIES  = 64,
    parameter int CAL_SLOTS = 64,
    parameter int INDEX_W   = index_bits(ENTITIES),
    parameter int RING_W    = $clog2(CAL_SLOTS)
) (
    input logic clk,
    input logic rst_n,

    input logic       [  TIME_W-1:0] csr_time,
    input writeback_t                upd_cal_wb,
    input logic       [ENTITIES-1:0] sel_cal_service,
    input logic       [ENTITIES-1:0] sel_cal_enable,
    input release_t   [ WALKERS-1:0] cal_sel_release,
    input logic       [ENTITIES-1:0] cal_sel_calendar,

    // INSERT PATH
    input logic                        writeback_insert,
    input logic                        pending_valid,
    input logic [         INDEX_W-1:0] pending_entity,
    input logic                        insert_valid,
    input logic [         INDEX_W-1:0] insert_entity,
    input logic [         WALKERS-1:0] walker_reinsert_pop,
    input logic                        place_valid,
    input logic [         INDEX_W-1:0] place_entity,
    input logic [          RING_W-1:0] place_ring,
    input logic                        place_list,
    input logic                        walk_hold,

    // SLOTS
    input logic                        advance,
    input logic                        take,
    input logic [TIME_W-SLOT_SHIFT-1:0] walk_slot,
    input logic [          RING_W-1:0] walk_ring,
    input logic [       CAL_SLOTS-1:0] occupied_list0,
    input logic [       CAL_SLOTS-1:0] occupied_list1,

    // WALKERS
    input logic [WALKERS-1:0]              walker_idle,
    input logic [WALKERS-1:0]              walker_visit,
    input logic [WALKERS-1:0][INDEX_W-1:0] walker_visit_entity,
    input logic [WALKERS-1:0]              walker_decide_valid,
    input logic [WALKERS-1:0][INDEX_W-1:0] walker_decide_entity,
    input logic [WALKERS-1:0]              walker_decide_reinsert,
    input logic [WALKERS-1:0]              walker_clear_flag,
    input logic [WALKERS-1:0]              walker_reinsert_valid
);

  // The shadow arrays take blocking assignments only.
  // verilator lint_off BLKSEQ

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam longint unsigned BOUND = lateness_bound(64'(ENTITIES));
  // A refill can leave the entry up to a turn ahead of the newest wake.
  localparam longint TURN_BOUND = (longint'(CAL_SLOTS) << SLOT_SHIFT) + longint'(BOUND);
  localparam int SCAN = (ENTITIES < 16) ? ENTITIES : 16;
  // Write-back inserts that turn a re-insert away each need an entity with no
  // entry, and the walkers release nothing new meanwhile, so a waiting
  // re-insert sees at most E of them plus a few from decisions in flight.
  localparam longint unsigned REINSERT_WAIT_MAX = 64'(ENTITIES) + 16;

  typedef enum int {
    PLACE_NONE,
    PLACE_PENDING,   // write-back insert register
    PLACE_QUEUE,     // a walker's re-insert queue
    PLACE_INSERT,    // insert port, between head read and write
    PLACE_LIST,      // on a slot list
    PLACE_HELD       // visited, decision not yet made
  } place_e;

  // SHADOW OF EVERY ENTRY
  // A list is named by its ring slot, its list and the number of times that
  // list has been taken, so the entries of a taken list stay apart from new
  // entries of the same ring slot.
  place_e  entry_place   [ENTITIES];
  int      entry_ring    [ENTITIES];
  int      entry_list    [ENTITIES];
  int      entry_round   [ENTITIES];
  int      entry_walker  [ENTITIES];
  int      list_round    [CAL_SLOTS][WALKERS];
  int      list_count    [CAL_SLOTS][WALKERS];
  int      taken_ring;
  int      taken_round   [WALKERS];
  int      taken_count   [WALKERS];
  longint  newest_wake   [ENTITIES];
  longint  newest_due    [ENTITIES];  // newest wake, or the write-back time when it was due
  longint  peak_wake     [ENTITIES];
  // The worst lateness starts at zero once and is kept across resets.
  // verilator lint_off PROCASSINIT
  longint  worst_lateness = 0;
  // verilator lint_on PROCASSINIT
  int      scan_position;
  bit      shadow_error;
  bit      move_error;      // an event found its entry elsewhere
  bit      visit_error;     // a visit found no entry at the front of the walker's list
  bit      unvisited_error; // a slot was passed with entries still on a taken list
  bit      flag_error;      // a flag disagrees with the place of its entry
  bit      decide_error;    // a release or drop after its latest wake plus L max
  bit      overdue_error;   // a flagged entity past its latest wake plus L max
  bit      turn_error;      // a flagged entity past its newest wake plus a turn and L max

  function automatic string place_name(place_e place);
    case (place)
      PLACE_NONE: return "none";
      PLACE_PENDING: return "write-back insert";
      PLACE_QUEUE: return "re-insert queue";
      PLACE_INSERT: return "insert port";
      PLACE_LIST: return "list";
      default: return "walker";
    endcase
  endfunction

  function automatic void move(int entity, place_e from, place_e to, string event_name);
    if (entry_place[entity] != from) begin
      shadow_error = 1'b1;
      move_error = 1'b1;
      $error("%m: t=%0d %s of entity %0d found it in %s, expected %s", csr_time, event_name,
             entity, place_name(entry_place[entity]), place_name(from));
    end
    entry_place[entity] = to;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entity = 0; entity < ENTITIES; entity++) begin
        entry_place[entity] = PLACE_NONE;
        newest_wake[entity] = 0;
        newest_due[entity] = 0;
        peak_wake[entity] = 0;
      end
      for (int ring = 0; ring < CAL_SLOTS; ring++) begin
        for (int list = 0; list < WALKERS; list++) begin
          list_round[ring][list] = 0;
          list_count[ring][list] = 0;
        end
      end
      for (int walker = 0; walker < WALKERS; walker++) begin
        taken_round[walker] = -1;
        taken_count[walker] = 0;
      end
      taken_ring = -1;
      scan_position = 0;
      shadow_error = 1'b0;
      move_error = 1'b0;
      visit_error = 1'b0;
      unvisited_error = 1'b0;
      flag_error = 1'b0;
      decide_error = 1'b0;
      overdue_error = 1'b0;
      turn_error = 1'b0;
    end else begin
      automatic bit [ENTITIES-1:0] released = '0;
      automatic longint now = longint'(csr_time);
      shadow_error = 1'b0;
      move_error = 1'b0;
      visit_error = 1'b0;
      unvisited_error = 1'b0;
      flag_error = 1'b0;
      decide_error = 1'b0;
      overdue_error = 1'b0;
      turn_error = 1'b0;

      // Releases against the newest wake
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (cal_sel_release[walker].valid) begin
          automatic int entity = int'(cal_sel_release[walker].index);
          automatic bit same = upd_cal_wb.valid && int'(upd_cal_wb.index) == entity;
          automatic longint wake = same ? longint'(upd_cal_wb.wake) : newest_wake[entity];
          automatic longint peak = (same && wake > peak_wake[entity]) ? wake : peak_wake[entity];
          released[entity] = 1'b1;
          a_release_due :
          assert (same ? upd_cal_wb.due : wake <= now)
          else $error("%m: t=%0d entity %0d released before its wake %0d", now, entity, wake);
          a_release_bound :
          assert (now - peak <= longint'(BOUND))
          else $error("%m: t=%0d entity %0d released %0d clocks after its wake", now, entity,
                      now - peak);
          if (now - peak > worst_lateness) worst_lateness = now - peak;
        end
      end

      // Decisions
      // A drop is held to the same bound as a release, against the latest wake before this cycle.
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (walker_decide_valid[walker]) begin
          automatic int entity = int'(walker_decide_entity[walker]);
          if (walker_clear_flag[walker]) begin
            if (now - peak_wake[entity] > longint'(BOUND)) begin
              decide_error = 1'b1;
              $error("%m: t=%0d entity %0d released or dropped %0d clocks after its wake", now,
                     entity, now - peak_wake[entity]);
            end
            move(entity, PLACE_HELD, PLACE_NONE, "release or drop");
          end else begin
            move(entity, PLACE_HELD, PLACE_QUEUE, "re-insert");
            entry_walker[entity] = walker;
          end
        end
      end

      // Visits of the taken lists
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (walker_visit[walker]) begin
          automatic int entity = int'(walker_visit_entity[walker]);
          if (entry_place[entity] != PLACE_LIST || entry_ring[entity] != taken_ring ||
              entry_list[entity] != walker || entry_round[entity] != taken_round[walker]) begin
            shadow_error = 1'b1;
            visit_error = 1'b1;
            $error("%m: t=%0d walker %0d visited entity %0d, which is not on its list", now, walker,
                   entity);
          end else begin
            taken_count[walker]--;
          end
          entry_place[entity] = PLACE_HELD;
        end
      end

      // Slot take and skip
      if (advance) begin
        for (int list = 0; list < WALKERS; list++) begin
          if (taken_count[list] != 0) begin
            shadow_error = 1'b1;
            unvisited_error = 1'b1;
            $error("%m: t=%0d %0d entities of list %0d of ring slot %0d were never visited", now,
                   taken_count[list], list, taken_ring);
          end
          if ((list == 0 ? occupied_list0[walk_ring] : occupied_list1[walk_ring]) !=
              (list_count[walk_ring][list] != 0)) begin
            shadow_error = 1'b1;
            $error("%m: t=%0d ring slot %0d list %0d occupied flag disagrees with %0d entries",
                   now, walk_ring, list, list_count[walk_ring][list]);
          end
        end
        if (take) begin
          taken_ring = int'(walk_ring);
          for (int list = 0; list < WALKERS; list++) begin
            taken_round[list] = list_round[walk_ring][list];
            taken_count[list] = list_count[walk_ring][list];
            list_round[walk_ring][list]++;
            list_count[walk_ring][list] = 0;
          end
        end
      end

      // Insert port
      if (place_valid) begin
        automatic int entity = int'(place_entity);
        move(entity, PLACE_INSERT, PLACE_LIST, "list write");
        entry_ring[entity] = int'(place_ring);
        entry_list[entity] = int'(place_list);
        entry_round[entity] = list_round[place_ring][place_list];
        list_count[place_ring][place_list]++;
      end
      if (insert_valid) begin
        automatic int entity = int'(insert_entity);
        if (pending_valid) begin
          move(entity, PLACE_PENDING, PLACE_INSERT, "insert");
        end else begin
          move(entity, PLACE_QUEUE, PLACE_INSERT, "re-insert");
          if (!walker_reinsert_pop[entry_walker[entity]]) begin
            shadow_error = 1'b1;
            $error("%m: t=%0d entity %0d left the wrong re-insert queue", now, entity);
          end
        end
      end

      // Write-backs
      if (upd_cal_wb.valid) begin
        automatic int entity = int'(upd_cal_wb.index);
        newest_wake[entity] = longint'(upd_cal_wb.wake);
        newest_due[entity] = upd_cal_wb.due ? now : longint'(upd_cal_wb.wake);
        if (writeback_insert) begin
          move(entity, PLACE_NONE, PLACE_PENDING, "write-back insert");
          peak_wake[entity] = longint'(upd_cal_wb.wake);
        end else if (cal_sel_calendar[entity] && !released[entity] &&
                     longint'(upd_cal_wb.wake) > peak_wake[entity]) begin
          peak_wake[entity] = longint'(upd_cal_wb.wake);
        end
      end

      // Flags against places, a few entities a cycle
      for (int count = 0; count < SCAN; count++) begin
        // The flag register changes at this edge, so its next value is compared.
        automatic int entity = scan_position;
        automatic bit flag_next = cal_sel_calendar[entity];
        scan_position = (scan_position + 1) % ENTITIES;
        if (writeback_insert && int'(upd_cal_wb.index) == entity) flag_next = 1'b1;
        for (int walker = 0; walker < WALKERS; walker++) begin
          if (walker_clear_flag[walker] && int'(walker_decide_entity[walker]) == entity) begin
            flag_next = 1'b0;
          end
        end
        if (flag_next != (entry_place[entity] != PLACE_NONE)) begin
          shadow_error = 1'b1;
          flag_error = 1'b1;
          $error("%m: t=%0d entity %0d calendar flag %0b but its place is %s", now, entity,
                 flag_next, place_name(entry_place[entity]));
        end
        if (flag_next && now + 1 - peak_wake[entity] > longint'(BOUND)) begin
          overdue_error = 1'b1;
          $error("%m: t=%0d entity %0d still has its entry %0d clocks after its wake", now + 1,
                 entity, now + 1 - peak_wake[entity]);
        end
        if (flag_next && now + 1 - newest_due[entity] > TURN_BOUND) begin
          turn_error = 1'b1;
          $error("%m: t=%0d entity %0d still has its entry %0d clocks after its newest wake",
                 now + 1, entity, now + 1 - newest_due[entity]);
        end
      end
    end
  end

  a_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_error)
  else $error("%m: calendar shadow mismatch");

  // PLACES AND LATENESS
  // The same properties are proved on a small calendar by the calendar proofs. Each is flagged by
  // the shadow at one edge and asserted at the next.
  a_entry_moves :
  assert property (@(posedge clk) disable iff (!rst_n) !move_error);

  a_visit_listed :
  assert property (@(posedge clk) disable iff (!rst_n) !visit_error);

  a_list_visited :
  assert property (@(posedge clk) disable iff (!rst_n) !unvisited_error);

  a_flag_place :
  assert property (@(posedge clk) disable iff (!rst_n) !flag_error);

  a_decide_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !decide_error);

  a_entry_overdue :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue_error);

  a_entry_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !turn_error);

  // PORT RULES
  a_writeback_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_cal_wb.valid |-> 32'(upd_cal_wb.index) < ENTITIES);

  a_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_sel_release[0].valid && cal_sel_release[1].valid
      |-> cal_sel_release[0].index != cal_sel_release[1].index);

  a_release_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_sel_release[0].valid |-> sel_cal_enable[cal_sel_release[0].index[INDEX_W-1:0]]);

  a_release_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_sel_release[0].valid |-> cal_sel_calendar[cal_sel_release[0].index[INDEX_W-1:0]]);

  a_release_enabled_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_sel_release[1].valid |-> sel_cal_enable[cal_sel_release[1].index[INDEX_W-1:0]]);

  a_release_entry_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_sel_release[1].valid |-> cal_sel_calendar[cal_sel_release[1].index[INDEX_W-1:0]]);

  // SLOT RULES
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> &walker_idle);

  a_take_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> !(place_valid && place_ring == walk_ring));

  a_insert_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({pending_valid, walker_reinsert_pop}));

  // RE-INSERT WAIT
  a_hold_no_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_valid && (|walker_reinsert_valid) |-> walk_hold && !(|walker_visit));

  longint unsigned reinsert_wait[WALKERS];
  // The worst wait starts at zero once and is kept across resets.
  // verilator lint_off PROCASSINIT
  longint unsigned worst_reinsert_wait = 0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int walker = 0; walker < WALKERS; walker++) reinsert_wait[walker] <= 0;
    end else begin
      automatic longint unsigned worst = worst_reinsert_wait;
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (walker_reinsert_valid[walker] && !walker_reinsert_pop[walker]) begin
          reinsert_wait[walker] <= reinsert_wait[walker] + 1;
          if (reinsert_wait[walker] + 1 > worst) worst = reinsert_wait[walker] + 1;
        end else begin
          reinsert_wait[walker] <= 0;
        end
      end
      worst_reinsert_wait <= worst;
    end
  end

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_reinsert_wait
    a_reinsert_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        reinsert_wait[walker] <= REINSERT_WAIT_MAX)
    else $error("%m: t=%0d re-insert of walker %0d waited %0d cycles", csr_time, walker,
                reinsert_wait[walker]);
  end

  // WALKER BACKLOG
  // Slots whose last clock has passed and that the walkers have not taken yet
  longint unsigned backlog;
  int unsigned     backlog_hits[6];

  assign backlog = 64'(csr_time[TIME_W-1:SLOT_SHIFT]) - 64'(walk_slot);

  covergroup backlog_cg @(posedge clk iff rst_n);
    backlog_cp: coverpoint backlog {
      bins current = {0};
      bins one = {1};
      bins few = {[2 : 3]};
      bins several = {[4 : 15]};
      bins many = {[16 : 63]};
      bins deep = {[64 : $]};
    }
  endgroup

  backlog_cg backlog_cover = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (backlog == 0) backlog_hits[0]++;
      else if (backlog == 1) backlog_hits[1]++;
      else if (backlog <= 3) backlog_hits[2]++;
      else if (backlog <= 15) backlog_hits[3]++;
      else if (backlog <= 63) backlog_hits[4]++;
      else backlog_hits[5]++;
    end
  end

  final begin
    $display("calendar %m worst lateness %0d clocks", worst_lateness);
    $display("calendar %m worst re-insert wait %0d cycles", worst_reinsert_wait);
    $display("calendar %m walker backlog cycles by slots behind: 0: %0d, 1: %0d, 2-3: %0d, 4-15: %0d, 16-63: %0d, 64+: %0d",
             backlog_hits[0], backlog_hits[1], backlog_hits[2], backlog_hits[3], backlog_hits[4],
             backlog_hits[5]);
  end

  // verilator lint_on SYNCASYNCNET
  // verilator lint_on BLKSEQ

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_shp_cal jt_shp_cal_checker #(
    .ENTITIES (ENTITIES),
    .CAL_SLOTS(CAL_SLOTS)
) u_cal_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .csr_time              (csr_time),
    .upd_cal_wb            (upd_cal_wb),
    .sel_cal_service       (sel_cal_service),
    .sel_cal_enable        (sel_cal_enable),
    .cal_sel_release       (cal_sel_release),
    .cal_sel_calendar      (cal_sel_calendar),
    .writeback_insert      (writeback_insert),
    .pending_valid         (pending_valid),
    .pending_entity        (pending_entity),
    .insert_valid          (insert_valid),
    .insert_entity         (insert_entity),
    .walker_reinsert_pop   (walker_reinsert_pop),
    .place_valid           (place_valid),
    .place_entity          (place_entity),
    .place_ring            (place_ring),
    .place_list            (place_list),
    .walk_hold             (walk_hold),
    .walk_slot             (walk_slot),
    .advance               (advance),
    .take                  (take),
    .walk_ring             (walk_ring),
    .occupied_list0        (occupied[0]),
    .occupied_list1        (occupied[1]),
    .walker_idle           (walker_idle),
    .walker_visit          (walker_visit),
    .walker_visit_entity   (walker_visit_entity),
    .walker_decide_valid   (walker_decide_valid),
    .walker_decide_entity  (walker_decide_entity),
    .walker_decide_reinsert(walker_decide_reinsert),
    .walker_clear_flag     (walker_clear_flag),
    .walker_reinsert_valid (walker_reinsert_valid)
);
