// Calendar walker: follows one list of the taken slot and decides each entity against its newest wake.
module jt_shp_cal_walker
  import jt_shp_pkg::*;
#(
    parameter int ENTITIES = 64,
    parameter int QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] csr_time,
    // Only the index, the due flag and the wake are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input writeback_t        upd_cal_wb,
    /* verilator lint_on UNUSEDSIGNAL */

    // FLAGS OF THE ENTITIES
    input logic [ENTITIES-1:0] sel_cal_service,
    input logic [ENTITIES-1:0] sel_cal_enable,

    // SLOT TAKE
    input  logic                              hold,           // no visit this cycle
    input  logic                              take,           // slot taken at the end of this cycle
    input  logic                              take_occupied,  // this walker's list of it is not empty
    input  logic [index_bits(ENTITIES)-1:0] head_entity,    // the cycle after the take, held
    output logic                              idle,

    // NEXT POINTER WRITE
    input logic                              next_write,
    input logic [index_bits(ENTITIES)-1:0] next_write_entity,
    input logic                              next_write_more,
    input logic [index_bits(ENTITIES)-1:0] next_write_pointer,

    // DECISION
    output release_t                          release_out,
    output logic                              clear_flag,
    output logic [index_bits(ENTITIES)-1:0] decide_entity,

    // RE-INSERT QUEUE
    output logic                              reinsert_valid,
    output logic [index_bits(ENTITIES)-1:0] reinsert_entity,
    output logic [TIME_W-SLOT_SHIFT-1:0]      reinsert_slot,
    input  logic                              reinsert_pop,

    // HELD ENTITIES
    output logic                              visit,
    output logic [index_bits(ENTITIES)-1:0] visit_entity,
    output logic                              read_valid,
    output logic [index_bits(ENTITIES)-1:0] read_entity,
    output logic                              decide_valid,
    output logic                              decide_reinsert,
    output logic [$clog2(QUEUE_DEPTH+1)-1:0]  queue_count
);

  localparam int INDEX_W = index_bits(ENTITIES);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int POSITION_W = $clog2(QUEUE_DEPTH);

  typedef enum logic [1:0] {
    LIST_IDLE,
    LIST_FIRST,
    LIST_FOLLOW
  } list_state_e;

  typedef struct packed {
    logic               more;
    logic [INDEX_W-1:0] pointer;
  } next_t;

  typedef struct packed {
    logic [INDEX_W-1:0]              entity;
    logic [TIME_W-SLOT_SHIFT-1:0]    slot;
  } reinsert_t;

  list_state_e               list_state;
  next_t                     next_data;
  logic signed [TIME_W-1:0]  wake_data;
  logic                      candidate_valid;
  logic        [INDEX_W-1:0] candidate;
  logic                      room;
  logic        [INDEX_W-1:0] writeback_index;

  assign writeback_index = INDEX_W'(upd_cal_wb.index);

  // LIST FOLLOWING
  // The next pointer read is the one-cycle loop: the pointer read at the
  // visit edge is the address of the next visit.
  assign candidate = (list_state == LIST_FIRST) ? head_entity : next_data.pointer;
  assign candidate_valid = (list_state == LIST_FIRST) || (list_state == LIST_FOLLOW && next_data.more);
  assign idle = (list_state == LIST_IDLE) || (list_state == LIST_FOLLOW && !next_data.more);

  // A visit needs a place in the re-insert queue for itself and for every
  // entity still between its visit and its decision, so decisions never stall.
  assign room = (32'(queue_count) + 32'(read_valid) + 32'(decide_valid)) < QUEUE_DEPTH;
  assign visit = candidate_valid && room && !hold;
  assign visit_entity = candidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_state <= LIST_IDLE;
    end else if (take) begin
      list_state <= take_occupied ? LIST_FIRST : LIST_IDLE;
    end else if (visit) begin
      list_state <= LIST_FOLLOW;
    end else if (list_state == LIST_FOLLOW && !next_data.more) begin
      list_state <= LIST_IDLE;
    end
  end

  // NEXT POINTERS
  jt_shp_ram_fast #(
      .DEPTH(ENTITIES),
      .WIDTH($bits(next_t))
  ) u_next (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (visit),
      .read_address (candidate),
      .read_data    (next_data),
      .write_enable (next_write),
      .write_address(next_write_entity),
      .write_data   ({next_write_more, next_write_pointer}),
      .write_mask   ('1)
  );

  // WAKE TIMES
  // Every write-back writes its wake, so this copy matches the other walker's.
  jt_shp_ram_fast #(
      .DEPTH(ENTITIES),
      .WIDTH(TIME_W)
  ) u_wake (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_enable  (visit),
      .read_address (candidate),
      .read_data    (wake_data),
      .write_enable (upd_cal_wb.valid),
      .write_address(writeback_index),
      .write_data   (upd_cal_wb.wake),
      .write_mask   ('1)
  );

  // READ STAGE
  // A write-back in the visit cycle is written at the read edge and missed by
  // the read, so it is carried here.
  logic                     read_forward;
  logic signed [TIME_W-1:0] read_forward_wake;
  logic signed [TIME_W-1:0] read_wake;
  logic                     read_due;
  logic        [TIME_W:0]   decide_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= visit;
    end
  end

  always_ff @(posedge clk) begin
    if (visit) begin
      read_entity       <= candidate;
      read_forward      <= upd_cal_wb.valid && writeback_index == candidate;
      read_forward_wake <= upd_cal_wb.wake;
    end
  end

  // Newest wake and its compare with the time of the decision cycle
  always_comb begin
    if (upd_cal_wb.valid && writeback_index == read_entity) begin
      read_wake = upd_cal_wb.wake;
    end else if (read_forward) begin
      read_wake = read_forward_wake;
    end else begin
      read_wake = wake_data;
    end
  end

  assign decide_time = {1'b0, csr_time} + 1'b1;
  assign read_due = $signed({read_wake[TIME_W-1], read_wake}) <= $signed(decide_time);

  // DECISION STAGE
  logic [TIME_W-SLOT_SHIFT-1:0] decide_slot_r;
  logic                     decide_due_r;
  logic                     decide_match;
  logic                     decide_due;
  logic [TIME_W-SLOT_SHIFT-1:0] decide_slot;
  logic                     decide_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      decide_entity <= read_entity;
      decide_slot_r <= read_wake[TIME_W-1:SLOT_SHIFT];
      decide_due_r  <= read_due;
    end
  end

  // A write-back in the decision cycle is the newest and also decides for a
  // queue in service, because it is that queue's own write-back or comes later.
  assign decide_match = upd_cal_wb.valid && writeback_index == decide_entity;
  assign decide_due = decide_match ? upd_cal_wb.due : decide_due_r;
  assign decide_slot = decide_match ? upd_cal_wb.wake[TIME_W-1:SLOT_SHIFT] :
      decide_slot_r;
  assign decide_drop = !sel_cal_enable[decide_entity] ||
      (sel_cal_service[decide_entity] && !decide_match);

  assign release_out.valid = decide_valid && !decide_drop && decide_due;
  assign release_out.index = QUEUE_W'(decide_entity);
  assign clear_flag = decide_valid && (decide_drop || decide_due);
  assign decide_reinsert = decide_valid && !decide_drop && !decide_due;

  // RE-INSERT QUEUE
  reinsert_t              queue_entry[QUEUE_DEPTH];
  logic      [POSITION_W-1:0] queue_read;
  logic      [POSITION_W-1:0] queue_write;
  logic                    queue_pop;

  assign queue_pop = reinsert_pop && queue_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read  <= '0;
      queue_write <= '0;
      queue_count <= '0;
    end else begin
      if (decide_reinsert) begin
        queue_write <= (32'(queue_write) == QUEUE_DEPTH - 1) ? '0 : queue_write + 1'b1;
      end
      if (queue_pop) begin
        queue_read <= (32'(queue_read) == QUEUE_DEPTH - 1) ? '0 : queue_read + 1'b1;
      end
      queue_count <= queue_count + COUNT_W'(decide_reinsert) - COUNT_W'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (decide_reinsert) begin
      queue_entry[queue_write] <= '{entity: decide_entity, slot: decide_slot};
    end
  end

  assign reinsert_valid  = queue_count != '0;
  assign reinsert_entity = queue_entry[queue_read].entity;
  assign reinsert_slot   = queue_entry[queue_read].slot;

endmodule
