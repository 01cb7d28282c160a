// Assertions for the counter read-modify-write against a per-meter shadow of written rows.
module jt_cnt_checker
  import jt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold,

    input count_op_t  dec_cnt_op_r9,
    input count_row_t mem_cnt_row_r13,

    input logic                     cnt_mem_read_valid_r10,
    input logic       [INDEX_W-1:0] cnt_mem_read_meter_r10,
    input logic                     cnt_mem_write_valid_r14,
    input logic       [INDEX_W-1:0] cnt_mem_write_meter_r14,
    input count_row_t               cnt_mem_write_row_r14,
    input logic                     cnt_csr_valid,
    input count_row_t               cnt_csr_row
);

  // The shadow arrays are dynamically sized and take blocking assignments only.
  // verilator lint_off BLKSEQ

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  localparam int READ_STAGE = 10;
  localparam int WRITE_STAGE = 14;
  localparam int NUM_COLORS = 3;

  // SHADOW
  // Writes are numbered by the unheld cycle in which they land. A row written
  // fewer than COUNT_WINDOW unheld cycles ago is still unseen by the memory read.
  longint unsigned unheld_cycle;
  longint unsigned last_write_cycle    [int unsigned];
  count_row_t      newest_row          [int unsigned];

  // CHECKER PIPELINE
  count_op_t       op_q                [READ_STAGE:WRITE_STAGE];
  count_row_t      expect_row_q14;
  count_row_t      expect_readback_q14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unheld_cycle <= 0;
      last_write_cycle.delete();
      newest_row.delete();
      for (int stage = READ_STAGE; stage <= WRITE_STAGE; stage++) begin
        op_q[stage] <= '0;
      end
    end else if (!hold) begin
      automatic count_op_t   op = op_q[WRITE_STAGE-1];
      automatic int unsigned meter = int'(op.meter);
      automatic count_row_t  base = mem_cnt_row_r13;
      automatic count_row_t  row;

      // Expected base of the op entering R14
      if (cnt_mem_write_valid_r14 && cnt_mem_write_meter_r14 == op.meter) begin
        base = cnt_mem_write_row_r14;
      end else if (last_write_cycle.exists(
              meter
          ) && unheld_cycle - last_write_cycle[meter] < 64'(COUNT_WINDOW)) begin
        base = newest_row[meter];
      end

      // Expected update
      row = base;
      if (op.kind == OP_PACKET) begin
        for (int color = 0; color < NUM_COLORS; color++) begin
          if (op.color == color_e'(color)) begin
            row[color].packets = row[color].packets + 1;
            row[color].bytes   = row[color].bytes + BYTE_COUNT_W'(op.adjusted_length);
          end
        end
      end
      if (op.kind == OP_COUNT && op.clear) begin
        row = '0;
      end
      expect_row_q14      <= row;
      expect_readback_q14 <= base;

      // Write landing at this edge
      if (cnt_mem_write_valid_r14) begin
        newest_row[int'(cnt_mem_write_meter_r14)] = cnt_mem_write_row_r14;
        last_write_cycle[int'(cnt_mem_write_meter_r14)] = unheld_cycle;
      end
      unheld_cycle <= unheld_cycle + 1;

      // Advance
      op_q[READ_STAGE] <= dec_cnt_op_r9;
      for (int stage = READ_STAGE + 1; stage <= WRITE_STAGE; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
  end

  logic count_r10;
  logic count_r14;

  assign count_r10 = is_count_op(op_q[READ_STAGE].kind);
  assign count_r14 = is_count_op(op_q[WRITE_STAGE].kind);

  // READ
  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_mem_read_valid_r10 == count_r10);

  a_read_meter :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_r10 |-> cnt_mem_read_meter_r10 == op_q[READ_STAGE].meter);

  // WRITE
  // One write per counter op, so a held write never lands twice and no row gets two
  // writes from one op.
  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_mem_write_valid_r14 == count_r14);

  a_write_meter :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_r14 |-> cnt_mem_write_meter_r14 == op_q[WRITE_STAGE].meter);

  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_r14 |-> cnt_mem_write_row_r14 == expect_row_q14);

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> $stable(
      cnt_mem_write_valid_r14
  ) && $stable(
      cnt_mem_write_meter_r14
  ) && $stable(
      cnt_mem_write_row_r14
  ));

  // READBACK
  a_readback_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_csr_valid == (op_q[WRITE_STAGE].kind == OP_COUNT && !hold));

  a_readback_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_csr_valid |-> cnt_csr_row == expect_readback_q14);

  // verilator lint_on SYNCASYNCNET
  // verilator lint_on BLKSEQ

endmodule

bind jt_cnt jt_cnt_checker u_cnt_checker (.*);
