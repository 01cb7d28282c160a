// Unit testbench for jt_cnt, with a counter memory model around the unit
// and sequential per-meter counts.
module tb_jt_cnt;
  import jt_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  logic hold = 0;
  always #1 clk = ~clk;

  count_op_t dec_cnt_op_r9;
  count_row_t mem_cnt_row_r13;
  logic cnt_mem_read_valid_r10;
  logic [INDEX_W-1:0] cnt_mem_read_meter_r10;
  logic cnt_mem_write_valid_r14;
  logic [INDEX_W-1:0] cnt_mem_write_meter_r14;
  count_row_t cnt_mem_write_row_r14;
  logic cnt_csr_valid;
  count_row_t cnt_csr_row;

  jt_cnt dut (
      .clk(clk),
      .rst_n(rst_n),
      .hold(hold),
      .dec_cnt_op_r9(dec_cnt_op_r9),
      .mem_cnt_row_r13(mem_cnt_row_r13),
      .cnt_mem_read_valid_r10(cnt_mem_read_valid_r10),
      .cnt_mem_read_meter_r10(cnt_mem_read_meter_r10),
      .cnt_mem_write_valid_r14(cnt_mem_write_valid_r14),
      .cnt_mem_write_meter_r14(cnt_mem_write_meter_r14),
      .cnt_mem_write_row_r14(cnt_mem_write_row_r14),
      .cnt_csr_valid(cnt_csr_valid),
      .cnt_csr_row(cnt_csr_row)
  );

  localparam int METERS = 64;
  int hot_meters;
  int hold_percent;
  int count_percent;

  count_row_t memory[METERS];
  count_row_t reference[METERS];

  // packets and bytes counted outside the counters, to show that read-and-clear loses nothing
  longint unsigned taken_packets[METERS][3];
  longint unsigned taken_bytes[METERS][3];
  longint unsigned read_packets[METERS][3];
  longint unsigned read_bytes[METERS][3];

  count_row_t expect_write[$];
  logic [INDEX_W-1:0] expect_meter[$];
  count_row_t expect_readback[$];
  logic [INDEX_W-1:0] readback_meter[$];
  logic readback_clear[$];

  count_row_t read_r11, read_r12;
  int errors = 0, resets = 0;
  longint checked_writes = 0, checked_readbacks = 0, clears = 0;

  // memory: the read of R10 is captured before the write of R14 lands at the same edge
  always @(posedge clk) begin
    if (rst_n && !hold) begin
      read_r11 <= memory[cnt_mem_read_meter_r10 % METERS];
      read_r12 <= read_r11;
      mem_cnt_row_r13 <= read_r12;
      if (cnt_mem_write_valid_r14) begin
        count_row_t expected;
        logic [INDEX_W-1:0] meter;
        expected = expect_write.pop_front();
        meter = expect_meter.pop_front();
        checked_writes++;
        if (cnt_mem_write_meter_r14 !== meter || cnt_mem_write_row_r14 !== expected) begin
          errors++;
          $error("write meter %0d (expected %0d) row %h expected %h", cnt_mem_write_meter_r14, meter,
                 cnt_mem_write_row_r14, expected);
        end
        memory[cnt_mem_write_meter_r14] = cnt_mem_write_row_r14;
      end
    end
    if (rst_n && cnt_csr_valid) begin
      count_row_t expected;
      int meter;
      logic clear;
      expected = expect_readback.pop_front();
      meter = readback_meter.pop_front();
      clear = readback_clear.pop_front();
      checked_readbacks++;
      if (cnt_csr_row !== expected) begin
        errors++;
        $error("readback meter %0d row %h expected %h", meter, cnt_csr_row, expected);
      end
      if (clear) begin
        for (int c = 0; c < 3; c++) begin
          read_packets[meter][c] += cnt_csr_row[c].packets;
          read_bytes[meter][c] += cnt_csr_row[c].bytes;
        end
      end
    end
  end

  task automatic drive_next();
    count_op_t op;
    int r = $urandom_range(99);
    op = '0;
    op.meter = INDEX_W'($urandom_range(hot_meters - 1));
    if (r < count_percent) begin
      op.kind  = OP_COUNT;
      op.clear = $urandom_range(1);
    end else if (r < 75) begin
      op.kind = OP_PACKET;
      op.color = color_e'($urandom_range(2));
      op.adjusted_length = ADJ_LENGTH_W'($urandom());
    end else begin
      op.kind = op_kind_e'($urandom_range(1) ? OP_BUBBLE : (OP_PASS + $urandom_range(3)));
      op.color = color_e'($urandom_range(2));
      op.adjusted_length = ADJ_LENGTH_W'($urandom());
      op.clear = $urandom_range(1);
    end
    dec_cnt_op_r9 <= op;
    if (op.kind == OP_PACKET) begin
      reference[op.meter][op.color].packets += 1;
      reference[op.meter][op.color].bytes += BYTE_COUNT_W'(op.adjusted_length);
      taken_packets[op.meter][op.color] += 1;
      taken_bytes[op.meter][op.color] += op.adjusted_length;
    end
    if (op.kind == OP_COUNT) begin
      expect_readback.push_back(reference[op.meter]);
      readback_meter.push_back(op.meter);
      readback_clear.push_back(op.clear);
      if (op.clear) begin
        reference[op.meter] = '0;
        clears++;
      end
    end
    if (is_count_op(op.kind)) begin
      expect_write.push_back(reference[op.meter]);
      expect_meter.push_back(op.meter);
    end
  endtask

  initial begin
    int seed, cycles;
    // The simulator seed drives $urandom unless +seed overrides it.
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    // counters start near their wrap so that both widths wrap during the run
    for (int m = 0; m < METERS; m++) begin
      for (int c = 0; c < 3; c++) begin
        memory[m][c].packets = PACKET_COUNT_W'(-$urandom_range(20000));
        memory[m][c].bytes = BYTE_COUNT_W'(-$urandom_range(1 << 24));
        taken_packets[m][c] = memory[m][c].packets;
        taken_bytes[m][c] = memory[m][c].bytes;
        read_packets[m][c] = 0;
        read_bytes[m][c] = 0;
      end
      reference[m] = memory[m];
    end
    dec_cnt_op_r9 = '0;
    hot_meters = 2;
    hold_percent = 20;
    count_percent = 10;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int c = 0; c < cycles; c++) begin
      if (c % 5000 == 0) begin
        hot_meters = 1 + $urandom_range(METERS - 1) % (1 << $urandom_range(6));
        hold_percent = $urandom_range(3) == 0 ? 0 : $urandom_range(60);
        count_percent = $urandom_range(30);
      end
      @(negedge clk);
      if (c % 7919 == 7000) begin
        // reset in mid-traffic: ops in flight are dropped, memory keeps what landed
        rst_n = 0;
        hold = 0;
        resets++;
        @(negedge clk);
        expect_write.delete();
        expect_meter.delete();
        expect_readback.delete();
        readback_meter.delete();
        readback_clear.delete();
        for (int m = 0; m < METERS; m++) begin
          reference[m] = memory[m];
          for (int k = 0; k < 3; k++) begin
            taken_packets[m][k] = read_packets[m][k] + memory[m][k].packets;
            taken_bytes[m][k] = read_bytes[m][k] + memory[m][k].bytes;
          end
        end
        rst_n = 1;
        drive_next();
      end else if (!hold) begin
        drive_next();
      end
      hold = ($urandom_range(99) < hold_percent);
    end
    hold = 0;
    @(negedge clk);
    // final clearing read of every meter
    for (int m = 0; m < METERS; m++) begin
      count_op_t op;
      op = '0;
      op.kind = OP_COUNT;
      op.clear = 1'b1;
      op.meter = INDEX_W'(m);
      dec_cnt_op_r9 <= op;
      expect_readback.push_back(reference[m]);
      readback_meter.push_back(INDEX_W'(m));
      readback_clear.push_back(1'b1);
      reference[m] = '0;
      expect_write.push_back('0);
      expect_meter.push_back(INDEX_W'(m));
      @(negedge clk);
    end
    dec_cnt_op_r9 <= '0;
    repeat (20) @(negedge clk);
    if (expect_write.size() != 0 || expect_readback.size() != 0) begin
      errors++;
      $error("left over: %0d writes, %0d readbacks", expect_write.size(), expect_readback.size());
    end
    // nothing lost or counted twice across read-and-clear
    for (int m = 0; m < METERS; m++) begin
      for (int c = 0; c < 3; c++) begin
        if (read_packets[m][c] % (64'd1 << PACKET_COUNT_W) != taken_packets[m][c] % (64'd1 << PACKET_COUNT_W) ||
            read_bytes[m][c] % (64'd1 << BYTE_COUNT_W) != taken_bytes[m][c] % (64'd1 << BYTE_COUNT_W)) begin
          errors++;
          $error("meter %0d color %0d read %0d/%0d taken %0d/%0d", m, c, read_packets[m][c],
                 read_bytes[m][c], taken_packets[m][c], taken_bytes[m][c]);
        end
      end
    end
    $display("tb_jt_cnt seed %0d: %0d writes, %0d readbacks, %0d clears, %0d resets, errors %0d", seed,
             checked_writes, checked_readbacks, clears, resets, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end
endmodule
