// Counter read-modify-write with row forwarding and host readback.
module jt_cnt
  import jt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    input count_op_t  dec_cnt_op_r9,
    input count_row_t mem_cnt_row_r13,

    output logic                     cnt_mem_read_valid_r10,
    output logic       [INDEX_W-1:0] cnt_mem_read_meter_r10,
    output logic                     cnt_mem_write_valid_r14,
    output logic       [INDEX_W-1:0] cnt_mem_write_meter_r14,
    output count_row_t               cnt_mem_write_row_r14,
    output logic                     cnt_csr_valid,
    output count_row_t               cnt_csr_row
);

  // While stage 14 picks the base, the older op at distance j sits in R(13+j).
  localparam int READ_STAGE = 10;
  localparam int ADD_STAGE = 13;
  localparam int WRITE_STAGE = 14;
  localparam int PENDING_LAST = ADD_STAGE + COUNT_WINDOW;
  localparam int NUM_COLORS = 3;

  logic advance;
  assign advance = !hold;

  // OP CARRIER
  count_op_t op_r[READ_STAGE:ADD_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = READ_STAGE; stage <= ADD_STAGE; stage++) begin
        op_r[stage] <= '0;
      end
    end else if (advance) begin
      op_r[READ_STAGE] <= dec_cnt_op_r9;
      for (int stage = READ_STAGE + 1; stage <= ADD_STAGE; stage++) begin
        op_r[stage] <= op_r[stage-1];
      end
    end
  end

  // COUNTER READ
  assign cnt_mem_read_valid_r10 = is_count_op(op_r[READ_STAGE].kind);
  assign cnt_mem_read_meter_r10 = op_r[READ_STAGE].meter;

  // PENDING ROWS
  // Entry 14 is the write register. Entries 15 to 17 keep the rows whose writes
  // land too late for the reads of the ops behind them.
  logic                        pending_valid_r[WRITE_STAGE:PENDING_LAST-1];
  logic       [   INDEX_W-1:0] pending_meter_r[WRITE_STAGE:PENDING_LAST-1];
  count_row_t                  pending_row_r  [  WRITE_STAGE:PENDING_LAST];

  // STAGE 13 MATCH
  // The meter compare is done a stage early against the entries as they will
  // stand in stage 14, so that the base select runs from flops.
  logic       [COUNT_WINDOW:1] hit_s13;
  logic       [COUNT_WINDOW:1] hit_r13;

  always_comb begin
    hit_s13[1] = is_count_op(op_r[ADD_STAGE].kind) &&
        op_r[ADD_STAGE].meter == op_r[ADD_STAGE-1].meter;
    for (int distance = 2; distance <= COUNT_WINDOW; distance++) begin
      hit_s13[distance] = pending_valid_r[ADD_STAGE+distance-1] &&
          pending_meter_r[ADD_STAGE+distance-1] == op_r[ADD_STAGE-1].meter;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_r13 <= '0;
    end else if (advance) begin
      hit_r13 <= hit_s13;
    end
  end

  // STAGE 14 BASE SELECT
  // Scan from the far end so that the nearest pending row wins.
  count_row_t base_s14;

  always_comb begin
    base_s14 = mem_cnt_row_r13;
    for (int distance = COUNT_WINDOW; distance >= 1; distance--) begin
      if (hit_r13[distance]) begin
        base_s14 = pending_row_r[ADD_STAGE+distance];
      end
    end
  end

  // STAGE 14 UPDATE
  count_row_t row_s14;

  always_comb begin
    row_s14 = base_s14;
    if (op_r[ADD_STAGE].kind == OP_PACKET) begin
      for (int color = 0; color < NUM_COLORS; color++) begin
        if (op_r[ADD_STAGE].color == color_e'(color)) begin
          row_s14[color].packets = base_s14[color].packets + PACKET_COUNT_W'(1);
          row_s14[color].bytes = base_s14[color].bytes +
              BYTE_COUNT_W'(op_r[ADD_STAGE].adjusted_length);
        end
      end
    end
    if (op_r[ADD_STAGE].kind == OP_COUNT && op_r[ADD_STAGE].clear) begin
      row_s14 = '0;
    end
  end

  // WRITE REGISTER AND HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = WRITE_STAGE; stage < PENDING_LAST; stage++) begin
        pending_valid_r[stage] <= 1'b0;
      end
    end else if (advance) begin
      pending_valid_r[WRITE_STAGE] <= is_count_op(op_r[ADD_STAGE].kind);
      for (int stage = WRITE_STAGE + 1; stage < PENDING_LAST; stage++) begin
        pending_valid_r[stage] <= pending_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pending_meter_r[WRITE_STAGE] <= op_r[ADD_STAGE].meter;
      pending_row_r[WRITE_STAGE]   <= row_s14;
      for (int stage = WRITE_STAGE + 1; stage < PENDING_LAST; stage++) begin
        pending_meter_r[stage] <= pending_meter_r[stage-1];
      end
      for (int stage = WRITE_STAGE + 1; stage <= PENDING_LAST; stage++) begin
        pending_row_r[stage] <= pending_row_r[stage-1];
      end
    end
  end

  assign cnt_mem_write_valid_r14 = pending_valid_r[WRITE_STAGE];
  assign cnt_mem_write_meter_r14 = pending_meter_r[WRITE_STAGE];
  assign cnt_mem_write_row_r14   = pending_row_r[WRITE_STAGE];

  // HOST READBACK
  // The pulse is gated by the hold so that the host side sees it in exactly one
  // cycle, however long the count op waits in R14.
  logic       readback_valid_r14;
  count_row_t readback_row_r14;
  logic       count_s14;

  assign count_s14 = op_r[ADD_STAGE].kind == OP_COUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readback_valid_r14 <= 1'b0;
    end else if (advance) begin
      readback_valid_r14 <= count_s14;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && count_s14) begin
      readback_row_r14 <= base_s14;
    end
  end

  assign cnt_csr_valid = readback_valid_r14 && advance;
  assign cnt_csr_row   = readback_row_r14;

endmodule
