// Proof harness for counter forwarding and read-and-clear: jt_cnt with a one-meter counter memory.
module jt_cnt_formal
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 16
) (
    input logic clk,

    // FREE INPUTS
    input logic                          hold,
    input op_kind_e                      next_kind,
    input logic       [     INDEX_W-1:0] next_meter,
    input color_e                        next_color,
    input logic       [ADJ_LENGTH_W-1:0] next_length,
    input logic                          next_clear,
    input count_row_t                    other_row,     // read data of any other meter
    input logic       [     INDEX_W-1:0] watched_meter
);

  localparam int READ_STAGE = 10;
  localparam int ADD_STAGE = 13;
  localparam int WRITE_STAGE = 14;
  localparam int LAST_STAGE = ADD_STAGE + COUNT_WINDOW;  // R17, reached by a match in R13
  localparam int NUM_COLORS = 3;

  // RESET AND THE WATCHED METER
  // Reset is applied in the first cycle only, because init rewrites the counters after a reset.
  logic started_r = 1'b0;
  logic rst_n;
  logic advance;
  logic [INDEX_W-1:0] watched_first_r;

  always_ff @(posedge clk) begin
    started_r       <= 1'b1;
    watched_first_r <= watched_meter;
  end

  assign rst_n   = started_r;
  assign advance = !hold;

  always_comb begin
    assume (watched_meter < INDEX_W'(NUM_METERS));
    if (started_r) assume (watched_meter == watched_first_r);
    assume (next_meter < INDEX_W'(NUM_METERS));
    assume (next_kind <= OP_COUNT);
    assume (next_color != color_e'(2'd3));
    if (next_clear) assume (next_kind == OP_COUNT);
  end

  function automatic logic watched_count(count_op_t op);
    return is_count_op(op.kind) && op.meter == watched_meter;
  endfunction

  // SEQUENTIAL UPDATE
  function automatic count_row_t apply(count_row_t row, count_op_t op);
    count_row_t result = row;
    if (op.kind == OP_PACKET) begin
      for (int color = 0; color < NUM_COLORS; color++) begin
        if (op.color == color_e'(color)) begin
          result[color].packets = row[color].packets + 1'b1;
          result[color].bytes   = row[color].bytes + BYTE_COUNT_W'(op.adjusted_length);
        end
      end
    end else if (op.kind == OP_COUNT && op.clear) begin
      result = '0;
    end
    return result;
  endfunction

  // R9
  count_op_t op_r9;

  assign op_r9 = '{
          kind: next_kind,
          meter: next_meter,
          color: next_color,
          adjusted_length: next_length,
          clear: next_clear
      };

  // OP CARRIER R10 TO R17
  count_op_t op_q[READ_STAGE:LAST_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = READ_STAGE; stage <= LAST_STAGE; stage++) op_q[stage] <= '0;
    end else if (advance) begin
      op_q[READ_STAGE] <= op_r9;
      for (int stage = READ_STAGE + 1; stage <= LAST_STAGE; stage++) op_q[stage] <= op_q[stage-1];
    end
  end

  // COUNTER MEMORY OF THE WATCHED METER
  // Read from R10 at the edge that loads R11 with the data in R13, written from R14 at the edge
  // that loads R15. A read and a write on one edge return the old row.
  count_row_t               memory_row;
  count_row_t               read_q          [READ_STAGE+1:ADD_STAGE];

  logic                     write_valid_r14;
  logic       [INDEX_W-1:0] write_meter_r14;
  count_row_t               write_row_r14;
  logic                     read_valid_r10;
  logic       [INDEX_W-1:0] read_meter_r10;

  always_ff @(posedge clk) begin
    if (advance) begin
      if (write_valid_r14 && write_meter_r14 == watched_meter) memory_row <= write_row_r14;
      read_q[READ_STAGE+1] <= (read_valid_r10 && read_meter_r10 == watched_meter) ? memory_row :
          other_row;
      for (int stage = READ_STAGE + 2; stage <= ADD_STAGE; stage++)
      read_q[stage] <= read_q[stage-1];
    end
  end

  // SEQUENTIAL MODEL
  // The counters of the watched meter are updated op by op as each enters R14. A count op reads
  // the row as it stood before its own update.
  count_row_t sequential;
  count_row_t expect_readback;

  always_ff @(posedge clk) begin
    if (!started_r) begin
      sequential <= memory_row;
    end else if (advance && watched_count(op_q[ADD_STAGE])) begin
      sequential <= apply(sequential, op_q[ADD_STAGE]);
    end
  end

  always_ff @(posedge clk) begin
    if (advance && watched_count(op_q[ADD_STAGE]) && op_q[ADD_STAGE].kind == OP_COUNT) begin
      expect_readback <= sequential;
    end
  end

  // DESIGN
  logic       cnt_csr_valid;
  count_row_t cnt_csr_row;

  jt_cnt u_cnt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hold                   (hold),
      .dec_cnt_op_r9          (op_r9),
      .mem_cnt_row_r13        (read_q[ADD_STAGE]),
      .cnt_mem_read_valid_r10 (read_valid_r10),
      .cnt_mem_read_meter_r10 (read_meter_r10),
      .cnt_mem_write_valid_r14(write_valid_r14),
      .cnt_mem_write_meter_r14(write_meter_r14),
      .cnt_mem_write_row_r14  (write_row_r14),
      .cnt_csr_valid          (cnt_csr_valid),
      .cnt_csr_row            (cnt_csr_row)
  );

  // NOTHING LOST OR COUNTED TWICE
  // Every write-back of the watched meter holds the sequential counts, and every counter read
  // returns the counts of exactly the packets ahead of it.
  always_comb begin
    if (started_r && watched_count(op_q[WRITE_STAGE])) begin
      assert (write_valid_r14 && write_row_r14 == sequential);
    end
    if (started_r && cnt_csr_valid && op_q[WRITE_STAGE].meter == watched_meter) begin
      assert (op_q[WRITE_STAGE].kind == OP_COUNT);
      assert (cnt_csr_row == expect_readback);
    end
  end

  // INVARIANTS FOR THE INDUCTION
  logic newest_hit;
  int newest_stage;
  logic expect_hit[1:COUNT_WINDOW];

  // A watched op in R(stage+1) to R(stage+4) writes after the read of the op in R(stage).
  function automatic logic older_watched(int stage);
    logic found = 1'b0;
    for (int distance = 1; distance <= COUNT_WINDOW; distance++) begin
      if (watched_count(op_q[stage+distance])) found = 1'b1;
    end
    return found;
  endfunction

  always_comb begin
    newest_hit   = 1'b0;
    newest_stage = WRITE_STAGE;
    for (int stage = LAST_STAGE; stage >= WRITE_STAGE; stage--) begin
      if (watched_count(op_q[stage])) begin
        newest_hit   = 1'b1;
        newest_stage = stage;
      end
    end
    for (int distance = 1; distance <= COUNT_WINDOW; distance++) begin
      expect_hit[distance] = watched_count(op_q[ADD_STAGE+distance]);
    end
  end

  always_comb begin
    if (started_r) begin
      for (int stage = READ_STAGE; stage <= ADD_STAGE; stage++) begin
        assert (u_cnt.op_r[stage] == op_q[stage]);
      end
      for (int stage = WRITE_STAGE; stage < LAST_STAGE; stage++) begin
        assert (u_cnt.pending_valid_r[stage] == is_count_op(op_q[stage].kind));
        if (u_cnt.pending_valid_r[stage])
          assert (u_cnt.pending_meter_r[stage] == op_q[stage].meter);
      end
      if (op_q[ADD_STAGE].meter == watched_meter) begin
        for (int distance = 1; distance <= COUNT_WINDOW; distance++) begin
          assert (u_cnt.hit_r13[distance] == expect_hit[distance]);
        end
      end
      for (int stage = READ_STAGE + 1; stage <= ADD_STAGE; stage++) begin
        if (watched_count(op_q[stage]) && !older_watched(stage)) begin
          assert (read_q[stage] == memory_row);
        end
      end

      if (!newest_hit || newest_stage != WRITE_STAGE) assert (sequential == memory_row);
      for (int stage = WRITE_STAGE; stage <= LAST_STAGE; stage++) begin
        if (newest_hit && newest_stage == stage) assert (u_cnt.pending_row_r[stage] == sequential);
      end

      assert (u_cnt.readback_valid_r14 == (op_q[WRITE_STAGE].kind == OP_COUNT));
      if (watched_count(op_q[WRITE_STAGE]) && op_q[WRITE_STAGE].kind == OP_COUNT) begin
        assert (u_cnt.readback_row_r14 == expect_readback);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && !hold && cnt_csr_valid && op_q[WRITE_STAGE].meter == watched_meter) begin
      cover (expect_readback[COLOR_YELLOW].packets == 32'd2 && op_q[WRITE_STAGE].clear);
    end
    if (started_r && !hold && watched_count(op_q[ADD_STAGE])) begin
      cover (expect_hit[1] && op_q[ADD_STAGE].kind == OP_COUNT);
      cover (expect_hit[COUNT_WINDOW] && !expect_hit[1] && !expect_hit[2] && !expect_hit[3]);
    end
  end

endmodule
