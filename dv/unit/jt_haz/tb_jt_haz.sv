// Unit testbench for jt_haz, with memory and decision models around the unit
// and a sequential per-meter reference.
module tb_jt_haz;
  import jt_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  logic hold = 0;
  always #1 clk = ~clk;

  op_t ing_haz_op_r0;
  meter_state_t mem_haz_state_r3;
  result_t dec_haz_result_r9;
  op_t haz_op_r3;
  logic [STAMP_W-1:0] haz_acc_source_r3;
  meter_state_t haz_dec_base_r8;
  logic haz_dec_loop_r8;

  jt_haz dut (
      .clk(clk),
      .rst_n(rst_n),
      .hold(hold),
      .ing_haz_op_r0(ing_haz_op_r0),
      .mem_haz_state_r3(mem_haz_state_r3),
      .dec_haz_result_r9(dec_haz_result_r9),
      .haz_op_r3(haz_op_r3),
      .haz_acc_source_r3(haz_acc_source_r3),
      .haz_dec_base_r8(haz_dec_base_r8),
      .haz_dec_loop_r8(haz_dec_loop_r8)
  );

  localparam int METERS = 64;
  int hot_meters;
  int hold_percent;
  int state_percent;

  meter_state_t memory[METERS];
  meter_state_t reference[METERS];
  logic [STAMP_W-1:0] time_base;

  // decision model: nonlinear in the base so that a wrong base or order shows
  function automatic meter_state_t update(meter_state_t base, op_t op);
    meter_state_t next;
    next.committed = base.committed + BUCKET_W'(op.length) + BUCKET_W'(1) + (base.excess >> 3);
    next.excess = {base.excess[BUCKET_W-2:0], base.excess[BUCKET_W-1]} ^ BUCKET_W'({op.tag, op.length});
    next.stamp = op.stamp;
    return next;
  endfunction

  // expectations, in op order
  logic [STAMP_W-1:0] expect_source[$];
  meter_state_t expect_result[$];

  // memory read pipeline (R1 to R3) and acc carrier (R4 to R8)
  meter_state_t read_r1, read_r2;
  op_t op_r[4:8];
  logic [STAMP_W-1:0] source_r[4:8];

  int errors = 0;
  int resets = 0;
  longint checked_results = 0, checked_sources = 0, loops = 0, forwards = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_base <= 0;
      for (int s = 4; s <= 8; s++) op_r[s] <= '0;
      dec_haz_result_r9 <= '0;
    end else begin
      time_base <= time_base + 1;
      if (!hold) begin
        // source time check at R3
        if (is_state_op(haz_op_r3.kind)) begin
          logic [STAMP_W-1:0] expected;
          expected = expect_source.pop_front();
          checked_sources++;
          if (haz_acc_source_r3 !== expected) begin
            errors++;
            $error("source meter %0d got %h expected %h", haz_op_r3.meter, haz_acc_source_r3, expected);
          end
        end
        // memory: read of R0 captured here, the write from R9 lands at the same edge after it
        read_r1 <= memory[ing_haz_op_r0.meter];
        read_r2 <= read_r1;
        mem_haz_state_r3 <= read_r2;
        if (dec_haz_result_r9.valid) memory[dec_haz_result_r9.op.meter] = dec_haz_result_r9.state;
        // stage 9
        begin
          result_t result;
          meter_state_t base;
          base = haz_dec_loop_r8 ? dec_haz_result_r9.state : haz_dec_base_r8;
          result = '0;
          if (is_state_op(op_r[8].kind)) begin
            if (haz_dec_loop_r8) loops++;
            result.valid = 1'b1;
            result.op = op_r[8];
            result.state = update(base, op_r[8]);
            if (source_r[8] !== base.stamp) begin
              errors++;
              $error("base stamp %h source %h", base.stamp, source_r[8]);
            end
          end
          dec_haz_result_r9 <= result;
        end
        op_r[4] <= haz_op_r3;
        source_r[4] <= haz_acc_source_r3;
        for (int s = 5; s <= 8; s++) begin
          op_r[s] <= op_r[s-1];
          source_r[s] <= source_r[s-1];
        end
      end
    end
  end

  // result check at R9
  always @(posedge clk) begin
    if (rst_n && !hold && dec_haz_result_r9.valid) begin
      meter_state_t expected;
      expected = expect_result.pop_front();
      checked_results++;
      if (dec_haz_result_r9.state !== expected) begin
        errors++;
        $error("result meter %0d got %h expected %h", dec_haz_result_r9.op.meter,
               dec_haz_result_r9.state, expected);
      end
    end
  end

  // stimulus: a new op in R0 after every unheld edge, applied to the reference in order
  task automatic drive_next();
    op_t op;
    int r = $urandom_range(99);
    op = '0;
    if (r < state_percent) op.kind = op_kind_e'($urandom_range(1) ? OP_PACKET :
                                                 3 + $urandom_range(2));
    else op.kind = op_kind_e'(($urandom_range(2) == 0) ? OP_BUBBLE :
                              ($urandom_range(1) ? OP_PASS : OP_COUNT));
    op.meter = INDEX_W'($urandom_range(hot_meters - 1));
    op.length = LENGTH_W'($urandom());
    op.tag = TAG_W'($urandom());
    op.stamp = time_base;
    op.precolor = COLOR_GREEN;
    ing_haz_op_r0 <= op;
    if (is_state_op(op.kind)) begin
      expect_source.push_back(reference[op.meter].stamp);
      reference[op.meter] = update(reference[op.meter], op);
      expect_result.push_back(reference[op.meter]);
    end
  endtask

  initial begin
    int seed, cycles;
    // The simulator seed drives $urandom unless +seed overrides it.
    seed = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    for (int m = 0; m < METERS; m++) begin
      memory[m] = {BUCKET_W'($urandom()), BUCKET_W'($urandom()), STAMP_W'($urandom())};
      reference[m] = memory[m];
    end
    ing_haz_op_r0 = '0;
    hot_meters = 2;
    hold_percent = 20;
    state_percent = 70;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int c = 0; c < cycles; c++) begin
      if (c % 5000 == 0) begin
        hot_meters = 1 + $urandom_range(METERS - 1) % (1 << $urandom_range(6));
        hold_percent = $urandom_range(3) == 0 ? 0 : $urandom_range(60);
        state_percent = 40 + $urandom_range(60);
      end
      @(negedge clk);
      if (c % 7919 == 7000) begin
        // reset in mid-traffic: ops in flight are dropped, memory keeps what landed
        rst_n = 0;
        hold = 0;
        resets++;
        @(negedge clk);
        expect_source.delete();
        expect_result.delete();
        for (int m = 0; m < METERS; m++) reference[m] = memory[m];
        rst_n = 1;
        drive_next();
      end else if (!hold) begin
        // the op in R0 was taken at the last edge
        drive_next();
      end
      hold = ($urandom_range(99) < hold_percent);
    end
    hold = 0;
    @(negedge clk);
    ing_haz_op_r0 = '0;
    repeat (20) @(negedge clk);
    if (expect_result.size() != 0 || expect_source.size() != 0) begin
      errors++;
      $error("left over: %0d results, %0d sources", expect_result.size(), expect_source.size());
    end
    $display("tb_jt_haz seed %0d: %0d results, %0d sources checked, %0d loops, %0d resets, errors %0d",
             seed, checked_results, checked_sources, loops, resets, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end
endmodule
