// Top-level assertions that repeat the formal proofs: forwarding order and the sweeper revisit bound.
module jt_formal_props_checker
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768,
    parameter int IDLE_GAP   = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic down_tcm_hold,
    input logic up_tcm_valid,

    input op_kind_e                   acc_dec_kind_r8,
    input logic         [INDEX_W-1:0] acc_dec_meter_r8,
    input meter_state_t               haz_dec_base_r8,
    input logic                       haz_dec_loop_r8,
    input result_t                    dec_haz_result_r9,
    input logic signed  [BUCKET_W+3:0] dec_base_committed,  // loop operands inside jt_dec
    input logic signed  [BUCKET_W+3:0] dec_base_excess,
    input logic                       mem_init_busy,

    input count_op_t  dec_cnt_op_r9,
    input logic       cnt_mem_write_valid_r14,
    input count_row_t cnt_mem_write_row_r14,
    input logic       cnt_csr_valid,
    input count_row_t cnt_csr_row,

    input logic               csr_ing_grant_stop,
    input logic [       31:0] csr_swp_interval,
    input logic               ing_swp_grant,
    input logic [INDEX_W-1:0] swp_ing_meter
);

  // The shadow array takes blocking assignments only.
  // verilator lint_off BLKSEQ

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the
  // asynchronous reset flops of the design.
  // verilator lint_off SYNCASYNCNET

  localparam int TERM_W = BUCKET_W + 4;
  localparam longint unsigned BACKLOG_UNHELD = 2 * longint'(NUM_METERS) * longint'(IDLE_GAP);

  logic advance;
  assign advance = !down_tcm_hold;

  // SEQUENTIAL STATE
  // Each result is kept per meter when it leaves R9. A meter is checked only once a state op has
  // written it since the last reset or init pass, because the checker does not follow the init
  // values.
  meter_state_t shadow        [int unsigned];
  logic         state_r8;
  logic         newest_in_r9;
  logic         known_r8;
  meter_state_t sequential_r8;
  meter_state_t used_base_r8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else if (mem_init_busy) begin
      shadow.delete();
    end else if (advance && dec_haz_result_r9.valid) begin
      shadow[int'(dec_haz_result_r9.op.meter)] = dec_haz_result_r9.state;
    end
  end

  always_comb begin
    state_r8 = is_state_op(acc_dec_kind_r8);
    newest_in_r9 = dec_haz_result_r9.valid && dec_haz_result_r9.op.meter == acc_dec_meter_r8;
    known_r8 = newest_in_r9 || shadow.exists(int'(acc_dec_meter_r8));
    sequential_r8 = '0;
    if (newest_in_r9) begin
      sequential_r8 = dec_haz_result_r9.state;
    end else if (known_r8) begin
      sequential_r8 = shadow[int'(acc_dec_meter_r8)];
    end
    used_base_r8 = haz_dec_base_r8;
    if (haz_dec_loop_r8) begin
      used_base_r8.committed = dec_haz_result_r9.state.committed;
      used_base_r8.excess = dec_haz_result_r9.state.excess;
    end
  end

  a_forward_sequential :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && known_r8 |-> used_base_r8 == sequential_r8);

  // The buckets jt_dec adds its loop terms to, after its own select between R9 and the base
  a_decision_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r8 && known_r8 |->
      dec_base_committed == TERM_W'(sequential_r8.committed) &&
      dec_base_excess == TERM_W'(sequential_r8.excess));

  // SEQUENTIAL COUNTERS
  // Counts are applied op by op as each enters R10, from zero after init. Each counter op queues
  // the row it must write back, and each count op the row it must read.
  count_row_t counts       [int unsigned];
  count_row_t write_queue  [$];
  count_row_t read_queue   [$];
  count_row_t expect_write;
  count_row_t expect_read;

  // ROW LOAD
  // A testbench that preloads a counter row in memory forces these for one clock at a quiet
  // point, so that the copy holds the same row. They are constant otherwise.
  wire              count_load = 1'b0;
  wire [INDEX_W-1:0] count_load_meter = '0;
  wire count_row_t   count_load_row = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts.delete();
      write_queue.delete();
      read_queue.delete();
    end else if (mem_init_busy) begin
      counts.delete();
    end else if (count_load) begin
      counts[int'(count_load_meter)] = count_load_row;
    end else if (advance) begin
      automatic int unsigned meter = int'(dec_cnt_op_r9.meter);
      automatic count_row_t  row = counts.exists(meter) ? counts[meter] : '0;

      if (cnt_mem_write_valid_r14 && write_queue.size() != 0) void'(write_queue.pop_front());
      if (cnt_csr_valid && read_queue.size() != 0) void'(read_queue.pop_front());

      if (dec_cnt_op_r9.kind == OP_COUNT) begin
        read_queue.push_back(row);
        if (dec_cnt_op_r9.clear) row = '0;
      end else if (dec_cnt_op_r9.kind == OP_PACKET) begin
        row[dec_cnt_op_r9.color].packets += 1;
        row[dec_cnt_op_r9.color].bytes += BYTE_COUNT_W'(dec_cnt_op_r9.adjusted_length);
      end
      if (is_count_op(dec_cnt_op_r9.kind)) begin
        counts[meter] = row;
        write_queue.push_back(row);
      end
    end
  end

  always_comb begin
    expect_write = write_queue.size() != 0 ? write_queue[0] : '0;
    expect_read  = read_queue.size() != 0 ? read_queue[0] : '0;
  end

  a_counts_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_mem_write_valid_r14 |-> write_queue.size() != 0 && cnt_mem_write_row_r14 == expect_write);

  a_counts_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_csr_valid |-> read_queue.size() != 0 && cnt_csr_row == expect_read);

  // SWEEPER REVISIT BOUND
  // One meter, drawn at the start, is watched. Its age stops at N x I clocks, and from there the
  // unheld cycles until its sweep are counted. The count restarts whenever the bound does not
  // apply (init, stopped grants, a new interval) and stops after a breach of the idle-slot limit.
  int unsigned            watched_meter;
  longint unsigned        age;
  longint unsigned        late_unheld;
  longint unsigned        busy_run;
  logic            [31:0] interval_seen;
  logic                   limits_kept;
  logic                   restart;

  initial watched_meter = $urandom_range(NUM_METERS - 1);

  assign restart = mem_init_busy || csr_ing_grant_stop || csr_swp_interval != interval_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age           <= 0;
      late_unheld   <= 0;
      busy_run      <= 0;
      interval_seen <= '0;
      limits_kept   <= 1'b1;
    end else begin
      interval_seen <= csr_swp_interval;
      if (advance) begin
        busy_run <= up_tcm_valid ? busy_run + 1 : 0;
        if (up_tcm_valid && busy_run >= longint'(IDLE_GAP) - 1) limits_kept <= 1'b0;
      end
      if (restart || (ing_swp_grant && int'(swp_ing_meter) == watched_meter)) begin
        age         <= 0;
        late_unheld <= 0;
      end else if (age < longint'(NUM_METERS) * longint'(csr_swp_interval)) begin
        age <= age + 1;
      end else if (advance) begin
        late_unheld <= late_unheld + 1;
      end
    end
  end

  a_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      limits_kept |-> late_unheld < BACKLOG_UNHELD);

  // verilator lint_on SYNCASYNCNET
  // verilator lint_on BLKSEQ

endmodule

bind jt_top jt_formal_props_checker #(
    .NUM_METERS(NUM_METERS),
    .IDLE_GAP  (IDLE_GAP)
) u_formal_props_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .down_tcm_hold          (down_tcm_hold),
    .up_tcm_valid           (up_tcm_valid),
    .acc_dec_kind_r8        (acc_dec_op_r8.kind),
    .acc_dec_meter_r8       (acc_dec_op_r8.meter),
    .haz_dec_base_r8        (haz_dec_base_r8),
    .haz_dec_loop_r8        (haz_dec_loop_r8),
    .dec_haz_result_r9      (dec_haz_result_r9),
    .dec_base_committed     (u_dec.committed),
    .dec_base_excess        (u_dec.excess),
    .mem_init_busy          (mem_init_busy),
    .dec_cnt_op_r9          (dec_cnt_op_r9),
    .cnt_mem_write_valid_r14(cnt_mem_write_valid_r14),
    .cnt_mem_write_row_r14  (cnt_mem_write_row_r14),
    .cnt_csr_valid          (cnt_csr_valid),
    .cnt_csr_row            (cnt_csr_row),
    .csr_ing_grant_stop     (csr_ing_grant_stop),
    .csr_swp_interval       (csr_swp_interval),
    .ing_swp_grant          (ing_swp_grant),
    .swp_ing_meter          (swp_ing_meter)
);
