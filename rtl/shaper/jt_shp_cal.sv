// Calendar of queues or nodes: wake times, slot lists, the insert port and two walkers.
module jt_shp_cal
  import jt_shp_pkg::*;
#(
    parameter int ENTITIES  = 4096,
    parameter int CAL_SLOTS = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic       [TIME_W-1:0] csr_time,
    input writeback_t              upd_cal_wb,

    // FLAGS OF THE ENTITIES
    input logic [ENTITIES-1:0] sel_cal_service,
    input logic [ENTITIES-1:0] sel_cal_enable,

    // RELEASES AND CALENDAR FLAGS
    output release_t [ WALKERS-1:0] cal_sel_release,
    output logic     [ENTITIES-1:0] cal_sel_calendar
);

  localparam int INDEX_W = index_bits(ENTITIES);
  localparam int RING_W = $clog2(CAL_SLOTS);
  localparam int SLOT_NUMBER_W = TIME_W - SLOT_SHIFT;
  localparam int REINSERT_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(REINSERT_DEPTH + 1);
  localparam int HEAD_W = WALKERS * INDEX_W;

  logic [INDEX_W-1:0] writeback_index;

  assign writeback_index = INDEX_W'(upd_cal_wb.index);

  // WALKER SIGNALS
  logic [WALKERS-1:0]                    walker_idle;
  logic [WALKERS-1:0]                    walker_clear_flag;
  logic [WALKERS-1:0][      INDEX_W-1:0] walker_decide_entity;
  logic [WALKERS-1:0]                    walker_reinsert_valid;
  logic [WALKERS-1:0][      INDEX_W-1:0] walker_reinsert_entity;
  logic [WALKERS-1:0][SLOT_NUMBER_W-1:0] walker_reinsert_slot;
  logic [WALKERS-1:0]                    walker_reinsert_pop;

  // The bound checker reads these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WALKERS-1:0]                    walker_visit;
  logic [WALKERS-1:0][      INDEX_W-1:0] walker_visit_entity;
  logic [WALKERS-1:0]                    walker_read_valid;
  logic [WALKERS-1:0][      INDEX_W-1:0] walker_read_entity;
  logic [WALKERS-1:0]                    walker_decide_valid;
  logic [WALKERS-1:0]                    walker_decide_reinsert;
  logic [WALKERS-1:0][QUEUE_COUNT_W-1:0] walker_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // CALENDAR FLAGS
  // An entity keeps its flag from its insert until a walker releases or drops
  // it, so a write-back that finds the flag set never inserts a second entry.
  logic [ENTITIES-1:0] calendar;
  logic [ENTITIES-1:0] calendar_next;
  logic                writeback_insert;

  assign writeback_insert = upd_cal_wb.valid && !upd_cal_wb.due && !calendar[writeback_index];

  always_comb begin
    calendar_next = calendar;
    for (int walker = 0; walker < WALKERS; walker++) begin
      if (walker_clear_flag[walker]) begin
        calendar_next[walker_decide_entity[walker]] = 1'b0;
      end
    end
    if (writeback_insert) begin
      calendar_next[writeback_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calendar <= '0;
    end else begin
      calendar <= calendar_next;
    end
  end

  assign cal_sel_calendar = calendar;

  // WRITE-BACK INSERT REGISTER
  logic                     pending_valid;
  logic [      INDEX_W-1:0] pending_entity;
  logic [SLOT_NUMBER_W-1:0] pending_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else begin
      pending_valid <= writeback_insert;
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_insert) begin
      pending_entity <= writeback_index;
      pending_slot   <= upd_cal_wb.wake[TIME_W-1:SLOT_SHIFT];
    end
  end

  // INSERT PORT, FIRST CYCLE
  // Write-back inserts go first. The walkers' queues take the other cycles in
  // turn.
  logic                            reinsert_turn;
  logic                            insert_valid;
  logic        [      INDEX_W-1:0] insert_entity;
  logic        [SLOT_NUMBER_W-1:0] walk_slot;
  logic        [       RING_W-1:0] walk_ring;
  logic        [SLOT_NUMBER_W-1:0] wake_slot;
  logic        [  SLOT_NUMBER_W:0] slot_distance;
  logic                            insert_behind;
  logic                            insert_far;
  logic        [       RING_W-1:0] insert_ring;
  logic        [    CAL_SLOTS-1:0] toggle;
  logic                            insert_list;
  logic        [       HEAD_W-1:0] insert_head_data;

  assign walk_ring = walk_slot[RING_W-1:0];

  always_comb begin
    walker_reinsert_pop = '0;
    insert_entity = pending_entity;
    wake_slot = pending_slot;
    if (!pending_valid) begin
      if (walker_reinsert_valid[0] && (!walker_reinsert_valid[1] || !reinsert_turn)) begin
        walker_reinsert_pop[0] = 1'b1;
        insert_entity = walker_reinsert_entity[0];
        wake_slot = walker_reinsert_slot[0];
      end else if (walker_reinsert_valid[1]) begin
        walker_reinsert_pop[1] = 1'b1;
        insert_entity = walker_reinsert_entity[1];
        wake_slot = walker_reinsert_slot[1];
      end
    end
  end

  assign insert_valid = pending_valid || (|walker_reinsert_valid);

  // A re-insert turned away by a write-back insert stops both walkers. Without
  // visits there are no releases, and every write-back insert needs an entity
  // with no entry, so the port comes free within E cycles.
  logic walk_hold;

  assign walk_hold = pending_valid && (|walker_reinsert_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinsert_turn <= 1'b0;
    end else if (|walker_reinsert_pop) begin
      reinsert_turn <= walker_reinsert_pop[0];
    end
  end

  // The slot of the wake, counted from the walker's slot. A wake in a slot
  // already passed (a re-insert that waited) goes to the walker's slot, and
  // one beyond the wheel to the farthest slot from it.
  assign slot_distance = {1'b0, wake_slot} - {1'b0, walk_slot};
  assign insert_behind = slot_distance[SLOT_NUMBER_W];
  assign insert_far = !insert_behind &&
      slot_distance[SLOT_NUMBER_W-1:0] >= SLOT_NUMBER_W'(CAL_SLOTS - 1);

  always_comb begin
    if (insert_behind) begin
      insert_ring = walk_ring;
    end else if (insert_far) begin
      insert_ring = walk_ring - 1'b1;
    end else begin
      insert_ring = wake_slot[RING_W-1:0];
    end
  end

  // Inserts into one slot alternate between its two lists.
  assign insert_list = toggle[insert_ring];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle <= '0;
    end else if (insert_valid) begin
      toggle[insert_ring] <= !toggle[insert_ring];
    end
  end

  // INSERT PORT, SECOND CYCLE
  // Back-to-back inserts into one slot go to different lists, so the head read
  // never misses the write of the insert ahead.
  logic                      place_valid;
  logic        [INDEX_W-1:0] place_entity;
  logic        [ RING_W-1:0] place_ring;
  logic                      place_list;
  logic        [INDEX_W-1:0] place_old_head;
  logic                      place_more;
  logic        [ HEAD_W-1:0] place_mask;
  logic        [CAL_SLOTS-1:0] occupied[WALKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid <= 1'b0;
    end else begin
      place_valid <= insert_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      place_entity <= insert_entity;
      place_ring   <= insert_ring;
      place_list   <= insert_list;
    end
  end

  assign place_old_head = insert_head_data[place_list*INDEX_W+:INDEX_W];
  assign place_more = occupied[place_list][place_ring];
  assign place_mask = place_list ? {{INDEX_W{1'b1}}, {INDEX_W{1'b0}}} :
      {{INDEX_W{1'b0}}, {INDEX_W{1'b1}}};

  // SLOT TAKE
  // The walkers take the oldest slot not yet walked once its last clock has
  // passed and both lists of the slot before are done. An empty slot costs one
  // clock. A slot that the insert port is writing waits, so no insert is lost.
  logic                slot_passed;
  logic                ring_busy;
  logic                advance;
  logic                take;
  logic [WALKERS-1:0]  take_occupied;
  logic [ HEAD_W-1:0]  walk_head_data;

  assign slot_passed = csr_time[TIME_W-1:SLOT_SHIFT] > walk_slot;
  assign ring_busy = (insert_valid && insert_ring == walk_ring) ||
      (place_valid && place_ring == walk_ring);
  assign advance = (&walker_idle) && slot_passed && !ring_busy;

  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_take
    assign take_occupied[walker] = occupied[walker][walk_ring];
  end

  assign take = advance && (|take_occupied);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot <= '0;
    end else if (advance) begin
      walk_slot <= walk_slot + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int list = 0; list < WALKERS; list++) begin
        occupied[list] <= '0;
      end
    end else begin
      if (take) begin
        for (int list = 0; list < WALKERS; list++) begin
          occupied[list][walk_ring] <= 1'b0;
        end
      end
      if (place_valid) begin
        occupied[place_list][place_ring] <= 1'b1;
      end
    end
  end

  // SLOT HEADS
  // One copy serves the insert port and one the slot take. A row holds the
  // heads of both lists of a slot.
  jt_shp_ram_fast #(
      .DEPTH(CAL_SLOTS),
      .WIDTH(HEAD_W)
  ) u_head_insert (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (insert_valid),
      .read_address (insert_ring),
      .read_data    (insert_head_data),
      .write_enable (place_valid),
      .write_address(place_ring),
      .write_data   ({WALKERS{place_entity}}),
      .write_mask   (place_mask)
  );

  jt_shp_ram_fast #(
      .DEPTH(CAL_SLOTS),
      .WIDTH(HEAD_W)
  ) u_head_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (take),
      .read_address (walk_ring),
      .read_data    (walk_head_data),
      .write_enable (place_valid),
      .write_address(place_ring),
      .write_data   ({WALKERS{place_entity}}),
      .write_mask   (place_mask)
  );

  // WALKERS
  for (genvar walker = 0; walker < WALKERS; walker++) begin : g_walker
    jt_shp_cal_walker #(
        .ENTITIES   (ENTITIES),
        .QUEUE_DEPTH(REINSERT_DEPTH)
    ) u_walker (
        .clk               (clk),
        .rst_n             (rst_n),
        .csr_time          (csr_time),
        .upd_cal_wb        (upd_cal_wb),
        .sel_cal_service   (sel_cal_service),
        .sel_cal_enable    (sel_cal_enable),
        .hold              (walk_hold),
        .take              (take),
        .take_occupied     (take_occupied[walker]),
        .head_entity       (walk_head_data[walker*INDEX_W+:INDEX_W]),
        .idle              (walker_idle[walker]),
        .next_write        (place_valid),
        .next_write_entity (place_entity),
        .next_write_more   (place_more),
        .next_write_pointer(place_old_head),
        .release_out       (cal_sel_release[walker]),
        .clear_flag        (walker_clear_flag[walker]),
        .decide_entity     (walker_decide_entity[walker]),
        .reinsert_valid    (walker_reinsert_valid[walker]),
        .reinsert_entity   (walker_reinsert_entity[walker]),
        .reinsert_slot     (walker_reinsert_slot[walker]),
        .reinsert_pop      (walker_reinsert_pop[walker]),
        .visit             (walker_visit[walker]),
        .visit_entity      (walker_visit_entity[walker]),
        .read_valid        (walker_read_valid[walker]),
        .read_entity       (walker_read_entity[walker]),
        .decide_valid      (walker_decide_valid[walker]),
        .decide_reinsert   (walker_decide_reinsert[walker]),
        .queue_count       (walker_queue_count[walker])
    );
  end

endmodule
