// Proof harness for the calendar: one place per entry, list structure and release lateness.

// The proof files prove the invariants in seven parts, each taking the earlier parts as given:
// places and lists, the walkers' lag, the re-insert wait, the latest wake, the slot of the entry,
// the lateness, and the lateness after a refill.
`define PART(number, expression) \
  if (PART > number) assume (expression); else if (PART == number) assert (expression)
// The list memories are not needed by the later parts, which are faster without them.
`define LIST(expression) if (PART == 0) assert (expression)

module jt_shp_cal_formal
  import jt_shp_pkg::*;
#(
    parameter int ENTITIES  = 4,
    parameter int CAL_SLOTS = 16,
    parameter int PART      = 6  // the invariants proved, 0 to 6
) (
    input logic clk,

    // FREE INPUTS
    input logic                                wb_valid,
    input logic        [index_bits(ENTITIES)-1:0] wb_index,
    input logic                                wb_dequeue,
    input logic signed [           TIME_W-1:0] wb_wake,
    input logic        [         ENTITIES-1:0] service,
    input logic        [         ENTITIES-1:0] enable,
    input logic        [index_bits(ENTITIES)-1:0] watched
);

  localparam int INDEX_W = index_bits(ENTITIES);
  localparam int RING_W = $clog2(CAL_SLOTS);
  localparam int SLOT_NUMBER_W = TIME_W - SLOT_SHIFT;
  localparam int QUEUE_DEPTH = 4;
  localparam int COUNT_W = INDEX_W + 1;
  localparam logic signed [TIME_W:0] BOUND = (TIME_W + 1)'(lateness_bound(64'(ENTITIES)));

  // RESET AND TIME BASE
  // Reset is applied in the first cycle only. The time base counts every cycle and stays below
  // 2^62, far beyond any time in service. It starts anywhere in the first slot rather than at zero,
  // which includes the design's start and lets the cover traces pass a slot in a few steps.
  logic               started_r = 1'b0;
  logic               rst_n;
  logic [TIME_W-1:0]  time_r;
  logic [INDEX_W-1:0] watched_first_r;

  always_ff @(posedge clk) begin
    started_r       <= 1'b1;
    watched_first_r <= watched;
  end

  assign rst_n = started_r;

  always_ff @(posedge clk) begin
    time_r <= time_r + 1'b1;
  end

  // Time limits, and the watched entity, which the solver picks and then keeps
  always_comb begin
    assume (time_r[TIME_W-1:TIME_W-2] == 2'b00);
    if (!started_r) assume (time_r < TIME_W'(32));
    assume (32'(watched) < ENTITIES);
    if (started_r) assume (watched == watched_first_r);
  end

  // WRITE-BACKS
  // The update pipeline writes back at most one entity of a calendar a cycle, within range, with
  // the wake rounded up from the TAT and due when the TAT is at most the time of the write-back
  // cycle. Due is therefore formed here from the wake. The TAT itself and the dequeue flag are not
  // read by the calendar. Wakes stay within 2^62 of zero.
  writeback_t writeback;
  logic       writeback_due;

  assign writeback_due = $signed({wb_wake[TIME_W-1], wb_wake}) <= $signed({1'b0, time_r});

  always_comb begin
    writeback         = '0;
    writeback.valid   = wb_valid;
    writeback.index   = QUEUE_W'(wb_index);
    writeback.dequeue = wb_dequeue;
    writeback.due     = writeback_due;
    writeback.wake    = wb_wake;
    assume (32'(wb_index) < ENTITIES);
    assume (wb_wake[TIME_W-1] == wb_wake[TIME_W-2]);
  end

  // DESIGN
  release_t [ WALKERS-1:0] releases;
  logic     [ENTITIES-1:0] calendar;

  jt_shp_cal #(
      .ENTITIES (ENTITIES),
      .CAL_SLOTS(CAL_SLOTS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_time        (time_r),
      .upd_cal_wb      (writeback),
      .sel_cal_service (service),
      .sel_cal_enable  (enable),
      .cal_sel_release (releases),
      .cal_sel_calendar(calendar)
  );

  // DESIGN STATE
  logic [SLOT_NUMBER_W-1:0] walk_slot;
  logic [RING_W-1:0] walk_ring;
  logic [WALKERS-1:0][CAL_SLOTS-1:0] occupied;
  logic [CAL_SLOTS-1:0][WALKERS-1:0][INDEX_W-1:0] head_insert_memory;
  logic [CAL_SLOTS-1:0][WALKERS-1:0][INDEX_W-1:0] head_walk_memory;
  logic [WALKERS-1:0][INDEX_W-1:0] head_insert_read;
  logic [WALKERS-1:0][INDEX_W-1:0] head_walk_read;
  logic [WALKERS-1:0][1:0] list_state;
  logic [WALKERS-1:0] next_more;
  logic [WALKERS-1:0][INDEX_W-1:0] next_pointer;
  logic [WALKERS-1:0][ENTITIES-1:0] memory_more;
  logic [WALKERS-1:0][ENTITIES-1:0][INDEX_W-1:0] memory_pointer;
  logic [WALKERS-1:0][ENTITIES-1:0][TIME_W-1:0] memory_wake;
  logic [WALKERS-1:0] visit;
  logic [WALKERS-1:0][INDEX_W-1:0] visit_entity;
  logic [WALKERS-1:0] read_valid;
  logic [WALKERS-1:0][INDEX_W-1:0] read_entity;
  logic [WALKERS-1:0][TIME_W-1:0] read_stored_wake;
  logic [WALKERS-1:0] decide_valid;
  logic [WALKERS-1:0][INDEX_W-1:0] decide_entity;
  logic [WALKERS-1:0][SLOT_NUMBER_W-1:0] decide_slot;
  logic [WALKERS-1:0] decide_due;
  logic [WALKERS-1:0] clear_flag;
  logic [WALKERS-1:0][2:0] queue_count;
  logic [WALKERS-1:0][1:0] queue_read;
  logic [WALKERS-1:0][1:0] queue_write;
  logic [WALKERS-1:0][QUEUE_DEPTH-1:0][INDEX_W-1:0] queue_entity;
  logic [WALKERS-1:0][QUEUE_DEPTH-1:0][SLOT_NUMBER_W-1:0] queue_slot;
  logic [WALKERS-1:0] reinsert_pop;

  assign walk_slot = dut.walk_slot;
  assign walk_ring = dut.walk_ring;
  assign occupied[0] = dut.occupied[0];
  assign occupied[1] = dut.occupied[1];
  assign head_insert_read = dut.insert_head_data;
  assign head_walk_read = dut.walk_head_data;
  assign reinsert_pop = dut.walker_reinsert_pop;

  for (genvar ring = 0; ring < CAL_SLOTS; ring++) begin : g_heads
    assign head_insert_memory[ring] = dut.u_head_insert.g_flops.memory[ring];
    assign head_walk_memory[ring] = dut.u_head_walk.g_flops.memory[ring];
  end

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker_state
    for (genvar entity = 0; entity < ENTITIES; entity++) begin : g_entity
      assign {memory_more[walker][entity], memory_pointer[walker][entity]} =
          dut.g_walker[walker].u_walker.u_next.g_flops.memory[entity];
      assign memory_wake[walker][entity] =
          dut.g_walker[walker].u_walker.u_wake.g_flops.memory[entity];
    end
    for (genvar position = 0; position < QUEUE_DEPTH; position++) begin : g_queue
      assign queue_entity[walker][position] =
          dut.g_walker[walker].u_walker.queue_entry[position].entity;
      assign queue_slot[walker][position] =
          dut.g_walker[walker].u_walker.queue_entry[position].slot;
    end
    assign list_state[walker] = dut.g_walker[walker].u_walker.list_state;
    assign {next_more[walker], next_pointer[walker]} =
        dut.g_walker[walker].u_walker.u_next.read_data;
    assign visit[walker] = dut.walker_visit[walker];
    assign visit_entity[walker] = dut.walker_visit_entity[walker];
    assign read_valid[walker] = dut.walker_read_valid[walker];
    assign read_entity[walker] = dut.walker_read_entity[walker];
    assign read_stored_wake[walker] = dut.g_walker[walker].u_walker.read_forward ?
        dut.g_walker[walker].u_walker.read_forward_wake :
        dut.g_walker[walker].u_walker.u_wake.read_data;
    assign decide_valid[walker] = dut.walker_decide_valid[walker];
    assign decide_entity[walker] = dut.walker_decide_entity[walker];
    assign decide_slot[walker] = dut.g_walker[walker].u_walker.decide_slot_r;
    assign decide_due[walker] = dut.g_walker[walker].u_walker.decide_due_r;
    assign clear_flag[walker] = dut.walker_clear_flag[walker];
    assign queue_count[walker] = 3'(dut.walker_queue_count[walker]);
    assign queue_read[walker] = dut.g_walker[walker].u_walker.queue_read;
    assign queue_write[walker] = dut.g_walker[walker].u_walker.queue_write;
  end

  // GHOST PLACES
  // Every entry is placed by the events of the calendar itself: the list write of the insert port,
  // the slot take and the visit. Entries in the pending register, the insert port, the walker
  // stages and the re-insert queues are read from the design's own registers.
  logic [ENTITIES-1:0]                         listed_r;  // on the list of a ring slot
  logic [ENTITIES-1:0]                         taken_r;   // on a list taken by its walker
  logic [ENTITIES-1:0][RING_W-1:0]             ring_r;
  logic [ENTITIES-1:0]                         side_r;    // list, and the walker that follows it
  logic [ENTITIES-1:0][INDEX_W-1:0]            position_r;  // entries behind it on its list
  logic [ENTITIES-1:0][TIME_W-1:0]             wake_r;    // newest wake written

  logic [CAL_SLOTS-1:0][WALKERS-1:0][COUNT_W-1:0] list_count;
  logic [WALKERS-1:0][COUNT_W-1:0]                taken_count;

  always_comb begin
    list_count  = '0;
    taken_count = '0;
    for (int entity = 0; entity < ENTITIES; entity++) begin
      if (listed_r[entity]) begin
        list_count[ring_r[entity]][side_r[entity]] += 1'b1;
      end
      if (taken_r[entity]) begin
        taken_count[side_r[entity]] += 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_r <= '0;
      taken_r  <= '0;
    end else begin
      for (int entity = 0; entity < ENTITIES; entity++) begin
        if (dut.take && listed_r[entity] && ring_r[entity] == walk_ring) begin
          listed_r[entity] <= 1'b0;
          taken_r[entity]  <= 1'b1;
        end
        for (int walker = 0; walker < WALKERS; walker++) begin
          if (visit[walker] && visit_entity[walker] == INDEX_W'(entity)) begin
            taken_r[entity] <= 1'b0;
          end
        end
        if (dut.place_valid && dut.place_entity == INDEX_W'(entity)) begin
          listed_r[entity]   <= 1'b1;
          ring_r[entity]     <= dut.place_ring;
          side_r[entity]     <= dut.place_list;
          position_r[entity] <= INDEX_W'(list_count[dut.place_ring][dut.place_list]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entity = 0; entity < ENTITIES; entity++) begin
      if (wb_valid && wb_index == INDEX_W'(entity)) begin
        wake_r[entity] <= wb_wake;
      end
    end
  end

  // PLACE COUNT OF EVERY ENTITY
  logic [ENTITIES-1:0][3:0] places;

  always_comb begin
    for (int entity = 0; entity < ENTITIES; entity++) begin
      places[entity] = 4'(listed_r[entity]) + 4'(taken_r[entity]);
      if (dut.pending_valid && dut.pending_entity == INDEX_W'(entity)) places[entity] += 1'b1;
      if (dut.place_valid && dut.place_entity == INDEX_W'(entity)) places[entity] += 1'b1;
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (read_valid[walker] && read_entity[walker] == INDEX_W'(entity)) begin
          places[entity] += 1'b1;
        end
        if (decide_valid[walker] && decide_entity[walker] == INDEX_W'(entity)) begin
          places[entity] += 1'b1;
        end
        for (int offset = 0; offset < QUEUE_DEPTH; offset++) begin
          if (3'(offset) < queue_count[walker] &&
              queue_entity[walker][2'(queue_read[walker] + 2'(offset))] == INDEX_W'(entity)) begin
            places[entity] += 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES
  // A flagged entity is in exactly one place and an entity without a flag in none. A walker visits
  // only the front entry of the list it took, and both lists are empty when the next slot is taken.
  always_comb begin
    if (started_r) begin
      for (int entity = 0; entity < ENTITIES; entity++) begin
        `PART(0, places[entity] == (calendar[entity] ? 4'd1 : 4'd0));
      end
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (visit[walker]) begin
          `PART(0, taken_r[visit_entity[walker]] && side_r[visit_entity[walker]] == 1'(walker) &&
                  COUNT_W'(position_r[visit_entity[walker]]) == taken_count[walker] - 1'b1);
        end
      end
      if (dut.advance) begin
        `PART(0, taken_count == '0);
      end
    end
  end

  // LIST INVARIANTS
  // The heads, occupied bits, next pointers and held read data agree with the ghost lists, whose
  // positions run from zero at the tail to the count less one at the head.
  always_comb begin
    if (started_r) begin
      for (int ring = 0; ring < CAL_SLOTS; ring++) begin
        for (int list = 0; list < WALKERS; list++) begin
          `PART(0, occupied[list][ring] == (list_count[ring][list] != '0));
        end
      end
      for (int entity = 0; entity < ENTITIES; entity++) begin
        `PART(0, !(listed_r[entity] && taken_r[entity]));
        if (listed_r[entity]) begin
          `LIST(COUNT_W'(position_r[entity]) < list_count[ring_r[entity]][side_r[entity]]);
          if (COUNT_W'(position_r[entity]) ==
              list_count[ring_r[entity]][side_r[entity]] - 1'b1) begin
            `LIST(head_insert_memory[ring_r[entity]][side_r[entity]] == INDEX_W'(entity));
            `LIST(head_walk_memory[ring_r[entity]][side_r[entity]] == INDEX_W'(entity));
          end
        end
        if (taken_r[entity]) begin
          `LIST(COUNT_W'(position_r[entity]) < taken_count[side_r[entity]]);
        end
        if (listed_r[entity] || taken_r[entity]) begin
          `LIST(memory_more[side_r[entity]][entity] == (position_r[entity] != '0));
        end
        for (int other = 0; other < ENTITIES; other++) begin
          if (other != entity && side_r[other] == side_r[entity] &&
              ((listed_r[entity] && listed_r[other] && ring_r[entity] == ring_r[other]) ||
               (taken_r[entity] && taken_r[other]))) begin
            `LIST(position_r[other] != position_r[entity]);
            if (position_r[other] == position_r[entity] - 1'b1 && position_r[entity] != '0) begin
              `LIST(memory_pointer[side_r[entity]][entity] == INDEX_W'(other));
            end
          end
        end
      end

      // Walkers
      for (int walker = 0; walker < WALKERS; walker++) begin
        `PART(0, list_state[walker] != 2'd3);
        if (list_state[walker] == 2'd0) `PART(0, taken_count[walker] == '0);
        if (list_state[walker] == 2'd1) `PART(0, taken_count[walker] != '0);
        if (list_state[walker] == 2'd2) `PART(0, next_more[walker] == (taken_count[walker] != '0));
        for (int entity = 0; entity < ENTITIES; entity++) begin
          if (taken_r[entity] && side_r[entity] == 1'(walker) &&
              COUNT_W'(position_r[entity]) == taken_count[walker] - 1'b1) begin
            if (list_state[walker] == 2'd1) `LIST(head_walk_read[walker] == INDEX_W'(entity));
            if (list_state[walker] == 2'd2) `LIST(next_pointer[walker] == INDEX_W'(entity));
          end
        end
      end

      // Insert port
      if (dut.place_valid) begin
        `LIST(dut.toggle[dut.place_ring] != dut.place_list);
        for (int entity = 0; entity < ENTITIES; entity++) begin
          if (listed_r[entity] && ring_r[entity] == dut.place_ring &&
              side_r[entity] == dut.place_list &&
              COUNT_W'(position_r[entity]) ==
              list_count[dut.place_ring][dut.place_list] - 1'b1) begin
            `LIST(head_insert_read[dut.place_list] == INDEX_W'(entity));
          end
        end
      end

      // Re-insert queues and the walker stages
      for (int walker = 0; walker < WALKERS; walker++) begin
        `PART(0, queue_count[walker] <= 3'(QUEUE_DEPTH));
        `PART(0, queue_write[walker] == 2'(queue_read[walker] + 2'(queue_count[walker])));
        `PART(0, 32'(queue_count[walker]) + 32'(read_valid[walker]) + 32'(decide_valid[walker]) <=
                QUEUE_DEPTH);
      end
    end
  end

  // WAKE INVARIANTS
  // Both walkers hold the newest wake of every flagged entity, and the walker stages carry it.
  always_comb begin
    if (started_r) begin
      for (int entity = 0; entity < ENTITIES; entity++) begin
        if (calendar[entity]) begin
          `LIST(memory_wake[0][entity] == wake_r[entity]);
          `LIST(memory_wake[1][entity] == wake_r[entity]);
        end
      end
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (read_valid[walker]) begin
          `LIST(read_stored_wake[walker] == wake_r[read_entity[walker]]);
        end
        if (decide_valid[walker]) begin
          `PART(0, decide_slot[walker] == wake_r[decide_entity[walker]][TIME_W-1:SLOT_SHIFT]);
          `PART(0, decide_due[walker] == ($signed({wake_r[decide_entity[walker]][TIME_W-1],
                                                  wake_r[decide_entity[walker]]}) <=
                                         $signed({1'b0, time_r})));
        end
      end
    end
  end

  // REACHED CASES
  logic [WALKERS-1:0] decide_match;

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_match
    assign decide_match[walker] = dut.g_walker[walker].u_walker.decide_match;
  end

  always_comb begin
    if (started_r && PART == 0) begin
      cover (visit == 2'b11);
      cover (|visit && (taken_count[0] == 3'd2 || taken_count[1] == 3'd2));
      cover (dut.place_valid && dut.insert_valid && dut.insert_ring == dut.place_ring);
      cover (dut.insert_valid && dut.insert_far);
      cover (dut.insert_valid && !dut.pending_valid);
      cover ((releases[0].valid && decide_match[0]) || (releases[1].valid && decide_match[1]));
      cover (|(clear_flag & ~{releases[1].valid, releases[0].valid}));
    end
  end

  // LATENESS
  // The watched entity is released or dropped by its latest wake since the insert plus L max. While
  // no write-back moves the wake earlier, the latest wake is the newest.
  logic [TIME_W-1:0]        peak_r;
  logic signed [TIME_W+1:0] lateness;

  always_ff @(posedge clk) begin
    if (wb_valid && wb_index == watched &&
        (dut.writeback_insert || (calendar[watched] && $signed(wb_wake) > $signed(peak_r)))) begin
      peak_r <= wb_wake;
    end
  end

  assign lateness = $signed({2'b00, time_r}) - $signed({{2{peak_r[TIME_W-1]}}, peak_r});

  // WORK AHEAD OF THE WALKERS
  // work counts the entities that the walkers or the insert port may still spend a cycle on before
  // the next slot is taken: all but those on untaken lists and in the list write. While a walker
  // follows a list, every cycle either visits on the longer list or uses the insert port, which
  // takes one unit of work, so lag + longest + work never grows. While both are idle, a cycle
  // that does not pass a slot whose last clock has passed is one in which the insert port reads
  // or writes that ring slot, so lag + 2 work + place never grows.
  localparam int LAG_WALKING = 4 * ENTITIES + 1;
  localparam int LAG_IDLE = 32 + 2 * ENTITIES;
  // Cycles a re-insert can wait, and the lateness of an entry placed behind the walkers
  localparam int WAIT_MAX = 5 * ENTITIES + 4;
  localparam int PLACE_MARGIN = WAIT_MAX - 3;
  localparam int DECIDE_LATE = LAG_WALKING + 32 + PLACE_MARGIN;

  logic [TIME_W-1:0] lag;
  logic [COUNT_W-1:0] listed_count;
  logic [COUNT_W-1:0] flagged_count;
  logic [COUNT_W-1:0] work;
  logic [COUNT_W-1:0] longest;
  logic [7:0] unflagged;
  logic [7:0] staged;  // pending, read and decision stages

  assign lag = time_r - {walk_slot, SLOT_SHIFT'(0)};
  assign longest = (taken_count[0] > taken_count[1]) ? taken_count[0] : taken_count[1];

  always_comb begin
    listed_count  = '0;
    flagged_count = '0;
    for (int entity = 0; entity < ENTITIES; entity++) begin
      listed_count  += COUNT_W'(listed_r[entity]);
      flagged_count += COUNT_W'(calendar[entity]);
    end
    work = COUNT_W'(ENTITIES) - listed_count - COUNT_W'(dut.place_valid);
    unflagged = 8'(ENTITIES) - 8'(flagged_count);
    staged = 8'(dut.pending_valid) + 8'(read_valid[0]) + 8'(read_valid[1]) + 8'(decide_valid[0]) +
        8'(decide_valid[1]);
  end

  // Slot start of a ring slot, counted from the walkers' slot, against the latest wake
  function automatic logic early_enough(logic [SLOT_NUMBER_W-1:0] slot);
    return $signed({2'b00, slot, SLOT_SHIFT'(0)}) <=
        $signed({{2{peak_r[TIME_W-1]}}, peak_r}) + (TIME_W + 2)'(PLACE_MARGIN);
  endfunction

  function automatic logic [SLOT_NUMBER_W-1:0] slot_of(logic [RING_W-1:0] ring);
    return walk_slot + SLOT_NUMBER_W'(RING_W'(ring - walk_ring));
  endfunction

  // RE-INSERT WAIT
  // A queued entry waits only while the insert port is busy. Each write-back insert in that time
  // stops the walkers, and each pop frees two visits at most, so three per pop still ahead and
  // one per entity that could become a write-back insert bound the wait.
  logic                     queued;
  logic                     popped;
  logic [7:0]               ahead;
  logic [SLOT_NUMBER_W-1:0] queued_slot;
  logic [7:0]               wait_r;

  always_comb begin
    queued      = 1'b0;
    popped      = 1'b0;
    ahead       = '0;
    queued_slot = '0;
    for (int walker = 0; walker < WALKERS; walker++) begin
      for (int offset = 0; offset < QUEUE_DEPTH; offset++) begin
        automatic logic [1:0] position = 2'(queue_read[walker] + 2'(offset));
        automatic logic other_first = (walker == 0) ? dut.reinsert_turn : !dut.reinsert_turn;
        if (3'(offset) < queue_count[walker] && queue_entity[walker][position] == watched) begin
          queued      = 1'b1;
          popped      = offset == 0 && reinsert_pop[walker];
          ahead       = 8'(3 * (2 * offset + 1 + int'(other_first))) + unflagged + staged;
          queued_slot = queue_slot[walker][position];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_r <= '0;
    end else begin
      wait_r <= (queued && !popped) ? wait_r + 1'b1 : '0;
    end
  end

  // LATE CASES REACHED
  logic released_late;  // a release of the watched entity more than 12 clocks past its peak
  logic dropped_late;

  always_comb begin
    released_late = 1'b0;
    dropped_late  = 1'b0;
    for (int walker = 0; walker < WALKERS; walker++) begin
      if (decide_entity[walker] == watched && releases[walker].valid && lateness > 12) begin
        released_late = 1'b1;
      end
      if (decide_entity[walker] == watched && clear_flag[walker] && !releases[walker].valid &&
          lateness > 0) begin
        dropped_late = 1'b1;
      end
    end
  end

  always_comb begin
    if (started_r) begin
      if (PART == 1) begin
        cover (dut.advance && lag > 32);
        cover (taken_count != '0 && lag > 2);
      end
      if (PART == 2) begin
        cover (dut.walk_hold);
        cover (wait_r >= 8'd2);
      end
      if (PART == 3) begin
        cover (queued && lateness > -8);
        cover (calendar[watched] && $signed(wake_r[watched]) < $signed(peak_r));
      end
      if (PART == 4) begin
        cover (dut.insert_valid && dut.insert_entity == watched && !dut.pending_valid);
        cover (listed_r[watched] && slot_of(ring_r[watched]) == walk_slot && lag >= 32);
        cover (taken_r[watched] && lateness > 8);
      end
      if (PART == 5) begin
        cover (released_late);
        cover (dropped_late);
      end
    end
  end

  // Walkers against the time base
  always_comb begin
    if (started_r) begin
      `PART(1, {walk_slot, SLOT_SHIFT'(0)} <= time_r);
      if (taken_count != '0) begin
        `PART(1, walk_slot != '0);
        `PART(1, lag + TIME_W'(longest) + TIME_W'(work) <= TIME_W'(LAG_WALKING));
      end else begin
        `PART(1, lag + TIME_W'(2 * work) + TIME_W'(dut.place_valid) <= TIME_W'(LAG_IDLE));
      end
    end
  end

  // The watched entry against its latest wake
  always_comb begin
    if (started_r && calendar[watched]) begin
      `PART(3, $signed(wake_r[watched]) <= $signed(peak_r));
      if (dut.pending_valid && dut.pending_entity == watched) begin
        `PART(3, lateness <= 0);
        `PART(3, $signed({2'b00, dut.pending_slot, SLOT_SHIFT'(0)}) <=
                $signed({{2{peak_r[TIME_W-1]}}, peak_r}));
      end
      if (queued) begin
        `PART(2, 32'(wait_r) + 32'(ahead) <= WAIT_MAX);
        `PART(3, lateness <= $signed((TIME_W + 2)'(wait_r)));
        `PART(3, $signed({2'b00, queued_slot, SLOT_SHIFT'(0)}) <=
                $signed({{2{peak_r[TIME_W-1]}}, peak_r}));
      end
      if (listed_r[watched]) `PART(4, early_enough(slot_of(ring_r[watched])));
      if (taken_r[watched]) `PART(4, early_enough(walk_slot - 1'b1));
      if (dut.place_valid && dut.place_entity == watched) begin
        `PART(4, early_enough(slot_of(dut.place_ring)));
      end
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (read_valid[walker] && read_entity[walker] == watched) begin
          `PART(5, lateness <= (TIME_W + 2)'(DECIDE_LATE - 1));
        end
        if (decide_valid[walker] && decide_entity[walker] == watched) begin
          `PART(5, lateness <= (TIME_W + 2)'(DECIDE_LATE));
        end
      end
      `PART(5, lateness <= (TIME_W + 2)'(BOUND));
    end
  end

  // LATENESS AFTER A REFILL
  // A commit with refill can move the wake earlier than the slot of the entry. The entry still lies
  // within the wheel ahead of the walkers, so it comes up within a turn, and the entity is released
  // or dropped within 32 S + L max of its newest wake, or of the write-back itself when that one
  // was due.
  localparam int TURN = 32 * CAL_SLOTS;
  localparam int TURN_MARGIN = TURN - 32 + PLACE_MARGIN;
  localparam int TURN_DECIDE_LATE = LAG_WALKING + 32 + TURN_MARGIN;

  logic [TIME_W-1:0]        newest_r;
  logic signed [TIME_W+1:0] turn_lateness;

  always_ff @(posedge clk) begin
    if (wb_valid && wb_index == watched) begin
      newest_r <= writeback_due ? time_r : wb_wake;
    end
  end

  assign turn_lateness = $signed({2'b00, time_r}) - $signed({{2{newest_r[TIME_W-1]}}, newest_r});

  function automatic logic within_turn(logic [SLOT_NUMBER_W-1:0] slot);
    return $signed({2'b00, slot, SLOT_SHIFT'(0)}) <=
        $signed({{2{newest_r[TIME_W-1]}}, newest_r}) + (TIME_W + 2)'(TURN_MARGIN);
  endfunction

  always_comb begin
    if (started_r && PART == 6) begin
      cover (calendar[watched] && $signed(wake_r[watched]) < $signed(newest_r));
      cover (listed_r[watched] && $signed({2'b00, slot_of(ring_r[watched]), SLOT_SHIFT'(0)}) >
             $signed({{2{newest_r[TIME_W-1]}}, newest_r}) + 64);
    end
  end

  always_comb begin
    if (started_r && calendar[watched]) begin
      `PART(6, $signed(wake_r[watched]) <= $signed(newest_r));
      if (dut.pending_valid && dut.pending_entity == watched) `PART(6, turn_lateness <= 0);
      if (queued) `PART(6, turn_lateness <= $signed((TIME_W + 2)'(wait_r)));
      if (listed_r[watched]) `PART(6, within_turn(slot_of(ring_r[watched])));
      if (taken_r[watched]) `PART(6, within_turn(walk_slot - 1'b1));
      if (dut.place_valid && dut.place_entity == watched) begin
        `PART(6, within_turn(slot_of(dut.place_ring)));
      end
      for (int walker = 0; walker < WALKERS; walker++) begin
        if (read_valid[walker] && read_entity[walker] == watched) begin
          `PART(6, turn_lateness <= (TIME_W + 2)'(TURN_DECIDE_LATE - 1));
        end
        if (decide_valid[walker] && decide_entity[walker] == watched) begin
          `PART(6, turn_lateness <= (TIME_W + 2)'(TURN_DECIDE_LATE));
        end
      end
      `PART(6, turn_lateness <= (TIME_W + 2)'(TURN + BOUND));
    end
  end

endmodule

`undef PART
`undef LIST
