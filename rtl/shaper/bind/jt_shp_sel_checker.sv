// Assertions for the selector flags, round robin, host slots and the S1 op against a shadow of its rules.
module jt_shp_sel_checker
  import jt_shp_pkg::*;
#(
    parameter  int NUM_QUEUES = 4096,
    localparam int NUM_NODES  = node_count(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] csr_time,
    input logic              port_sel_pause,
    input logic              mem_sel_init_busy,

    input logic               hin_sel_head_set,
    input logic [QUEUE_W-1:0] hin_sel_head_queue,
    input logic               upd_sel_head_clear,
    input logic [QUEUE_W-1:0] upd_sel_clear_queue,

    // Only the flag fields of the write-backs are checked here.
    // verilator lint_off UNUSEDSIGNAL
    input writeback_t                  upd_sel_queue_wb,
    input writeback_t                  upd_sel_node_wb,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        upd_sel_port_ok,
    input release_t   [   WALKERS-1:0] qcal_sel_release,
    input release_t   [   WALKERS-1:0] ncal_sel_release,
    input logic       [NUM_QUEUES-1:0] qcal_sel_calendar,
    input logic       [ NUM_NODES-1:0] ncal_sel_calendar,

    input logic     csr_sel_host_valid,
    input host_op_t csr_sel_host_op,
    input logic     sel_csr_host_grant,
    input flags_t   sel_csr_read_flags,

    input op_t                   sel_op_s1,
    input logic [NUM_QUEUES-1:0] sel_hin_head,
    input logic [NUM_QUEUES-1:0] sel_qcal_service,
    input logic [NUM_QUEUES-1:0] sel_qcal_enable,
    input logic [ NUM_NODES-1:0] sel_ncal_enable,

    input logic [NUM_QUEUES-1:0] ok,
    input logic [ NUM_NODES-1:0] node_ok,
    input logic [NUM_QUEUES-1:0] select
);

  // The shadow takes blocking assignments to automatic variables only.
  // verilator lint_off BLKSEQ

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  // SHADOW STATE
  logic pause_seen;
  int unsigned host_wait;  // cycles the pending host op has waited outside init
  int unsigned last_node;
  int unsigned last_queue[NUM_NODES];
  longint unsigned forced_grants;
  longint unsigned selections;

  // SELECTION WAIT
  // A queue that stays ready is chosen within SELECTION_BOUND counted cycles.
  // The wait of each queue, in counted cycles ready and not chosen, is held as
  // bit planes across all queues, so every step is a vector operation.
  localparam int SELECTION_BOUND = NUM_QUEUES + NUM_QUEUES / 1024 + 1;
  localparam int WAIT_BITS = $clog2(SELECTION_BOUND + 1);

  logic [NUM_QUEUES-1:0] wait_plane[WAIT_BITS];
  logic [NUM_QUEUES-1:0] late;
  int unsigned longest_wait;
  int unsigned current_longest;

  // CURRENT CYCLE
  logic [NUM_QUEUES-1:0] node_open_wide;
  logic [NUM_QUEUES-1:0] ready;  // selectable but for the port ok and pause
  logic [NUM_QUEUES-1:0] selectable;
  logic counted;
  logic any_selectable;
  logic host_forced;
  int expected_choice;
  flags_t expected_flags;

  // NEXT CYCLE EXPECTATIONS
  op_t expected_op_q;
  logic [NUM_QUEUES-1:0] expected_head_q;
  logic [NUM_QUEUES-1:0] expected_ok_q;
  logic [NUM_QUEUES-1:0] expected_service_q;
  logic [NUM_QUEUES-1:0] expected_enable_q;
  logic [NUM_NODES-1:0] expected_node_ok_q;
  logic [NUM_NODES-1:0] expected_node_enable_q;
  flags_t expected_read_flags_q;

  function automatic logic [NUM_QUEUES-1:0] queue_bit(logic valid, logic [QUEUE_W-1:0] index);
    logic [NUM_QUEUES-1:0] bits;
    bits = '0;
    if (valid && int'(index) < NUM_QUEUES) begin
      bits[int'(index)] = 1'b1;
    end
    return bits;
  endfunction

  function automatic logic [NUM_NODES-1:0] node_bit(logic valid, logic [QUEUE_W-1:0] index);
    logic [NUM_NODES-1:0] bits;
    bits = '0;
    if (valid && int'(index) < NUM_NODES) begin
      bits[int'(index)] = 1'b1;
    end
    return bits;
  endfunction

  // Round robin as the specification states it: the first node after the last
  // one served that has a selectable queue, then that node's first selectable
  // queue after its own last served queue.
  function automatic int round_robin_choice(logic [NUM_QUEUES-1:0] candidates,
                                            int unsigned node_last,
                                            int unsigned queue_last[NUM_NODES]);
    for (int step = 1; step <= NUM_NODES; step++) begin
      automatic int node = int'((node_last + step) % NUM_NODES);
      if (candidates[node*QUEUES_PER_NODE+:QUEUES_PER_NODE] != '0) begin
        for (int offset_step = 1; offset_step <= QUEUES_PER_NODE; offset_step++) begin
          automatic int offset = int'((queue_last[node] + offset_step) % QUEUES_PER_NODE);
          if (candidates[node*QUEUES_PER_NODE+offset]) begin
            return node * QUEUES_PER_NODE + offset;
          end
        end
      end
    end
    return -1;
  endfunction

  // SELECTABLE
  always_comb begin
    for (int node = 0; node < NUM_NODES; node++) begin
      node_open_wide[node*QUEUES_PER_NODE+:QUEUES_PER_NODE] = {
        QUEUES_PER_NODE{sel_ncal_enable[node] && node_ok[node]}
      };
    end
    ready = sel_hin_head & ok & ~sel_qcal_service & sel_qcal_enable & node_open_wide &
        {NUM_QUEUES{!mem_sel_init_busy}};
    counted = upd_sel_port_ok && !pause_seen;
    selectable = ready & {NUM_QUEUES{counted}};
    any_selectable = selectable != '0;
    host_forced = csr_sel_host_valid && host_wait >= HOST_WAIT_LIMIT;
    expected_choice = round_robin_choice(selectable, last_node, last_queue);
  end

  // TARGET FLAGS
  always_comb begin
    automatic int index = int'(csr_sel_host_op.index);
    expected_flags = '0;
    if (csr_sel_host_op.target == TARGET_QUEUE && index < NUM_QUEUES) begin
      expected_flags.enable   = sel_qcal_enable[index];
      expected_flags.head     = sel_hin_head[index];
      expected_flags.ok       = ok[index];
      expected_flags.service  = sel_qcal_service[index];
      expected_flags.calendar = qcal_sel_calendar[index];
    end else if (csr_sel_host_op.target == TARGET_NODE && index < NUM_NODES) begin
      expected_flags.enable   = sel_ncal_enable[index];
      expected_flags.ok       = node_ok[index];
      expected_flags.calendar = ncal_sel_calendar[index];
    end else if (csr_sel_host_op.target == TARGET_PORT) begin
      expected_flags.enable = 1'b1;
      expected_flags.ok     = upd_sel_port_ok;
    end
  end

  // SHADOW UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_seen <= 1'b0;
      host_wait  <= 0;
      last_node  <= NUM_NODES - 1;
      for (int node = 0; node < NUM_NODES; node++) begin
        last_queue[node] <= QUEUES_PER_NODE - 1;
      end
      forced_grants          <= 0;
      selections             <= 0;
      expected_op_q          <= '0;
      expected_head_q        <= '0;
      expected_ok_q          <= '1;
      expected_service_q     <= '0;
      expected_enable_q      <= '0;
      expected_node_ok_q     <= '1;
      expected_node_enable_q <= '0;
      expected_read_flags_q  <= '0;
      for (int position = 0; position < WAIT_BITS; position++) begin
        wait_plane[position] <= '0;
      end
    end else begin
      automatic logic                  dequeue = any_selectable && !host_forced;
      automatic logic [NUM_QUEUES-1:0] chosen = '0;
      automatic logic [NUM_QUEUES-1:0] writeback;
      automatic logic [NUM_QUEUES-1:0] release_bits = '0;
      automatic logic [ NUM_NODES-1:0] node_writeback;
      automatic logic [ NUM_NODES-1:0] node_release_bits = '0;
      automatic logic [NUM_QUEUES-1:0] commit;
      automatic logic [ NUM_NODES-1:0] node_commit;
      automatic op_t                   op = '0;
      automatic logic                  is_commit = csr_sel_host_op.kind == OP_COMMIT;

      pause_seen <= port_sel_pause;

      // Host wait
      if (!csr_sel_host_valid || sel_csr_host_grant) begin
        host_wait <= 0;
      end else if (!mem_sel_init_busy) begin
        host_wait <= host_wait + 1;
      end
      if (sel_csr_host_grant && host_forced) begin
        forced_grants <= forced_grants + 1;
      end

      // Expected op
      op.stamp = csr_time;
      if (dequeue && expected_choice >= 0) begin
        chosen[expected_choice] = 1'b1;
        op.kind = OP_DEQUEUE;
        op.target = TARGET_QUEUE;
        op.queue = QUEUE_W'(expected_choice);
        op.node = NODE_W'(expected_choice / QUEUES_PER_NODE);
        last_node <= expected_choice / QUEUES_PER_NODE;
        last_queue[expected_choice/QUEUES_PER_NODE] <= expected_choice % QUEUES_PER_NODE;
        selections <= selections + 1;
      end else if (csr_sel_host_valid && !mem_sel_init_busy) begin
        op.kind   = csr_sel_host_op.kind;
        op.target = csr_sel_host_op.target;
        op.refill = csr_sel_host_op.refill;
        if (csr_sel_host_op.target == TARGET_QUEUE) begin
          op.queue = csr_sel_host_op.index;
          op.node  = NODE_W'(csr_sel_host_op.index / QUEUES_PER_NODE);
        end else if (csr_sel_host_op.target == TARGET_NODE) begin
          op.node = NODE_W'(csr_sel_host_op.index);
        end
      end
      expected_op_q <= op;

      // Expected flags
      writeback = queue_bit(upd_sel_queue_wb.valid, upd_sel_queue_wb.index);
      node_writeback = node_bit(upd_sel_node_wb.valid, upd_sel_node_wb.index);
      for (int walker = 0; walker < WALKERS; walker++) begin
        release_bits |= queue_bit(qcal_sel_release[walker].valid, qcal_sel_release[walker].index);
        node_release_bits |= node_bit(
            ncal_sel_release[walker].valid, ncal_sel_release[walker].index
        );
      end
      commit = queue_bit(
        sel_csr_host_grant && is_commit && csr_sel_host_op.target == TARGET_QUEUE,
        csr_sel_host_op.index
      );
      node_commit = node_bit(
        sel_csr_host_grant && is_commit && csr_sel_host_op.target == TARGET_NODE,
        csr_sel_host_op.index
      );

      expected_head_q <= queue_bit(
          hin_sel_head_set, hin_sel_head_queue
      ) | (sel_hin_head & ~queue_bit(
          upd_sel_head_clear, upd_sel_clear_queue
      ));
      // ok: selection clears, then a write-back sets it to due, then a release sets it
      expected_ok_q <= ~chosen & ((writeback & {NUM_QUEUES{upd_sel_queue_wb.due}}) |
                                  (~writeback & (ok | release_bits)));
      expected_service_q <= chosen |
          (sel_qcal_service & ~(upd_sel_queue_wb.dequeue ? writeback : '0));
      expected_enable_q <= commit != '0 ? ((sel_qcal_enable & ~commit) |
                                           (csr_sel_host_op.enable ? commit : '0)) :
          sel_qcal_enable;
      expected_node_ok_q <= (node_writeback & {NUM_NODES{upd_sel_node_wb.due}}) |
          (~node_writeback & (node_ok | node_release_bits));
      expected_node_enable_q <= node_commit != '0 ? ((sel_ncal_enable & ~node_commit) |
                                                     (csr_sel_host_op.enable ? node_commit : '0)) :
          sel_ncal_enable;
      expected_read_flags_q <= sel_csr_host_grant ? expected_flags : sel_csr_read_flags;

      // Selection wait
      begin
        automatic logic [NUM_QUEUES-1:0] carry = ready & ~select & {NUM_QUEUES{counted}};
        automatic logic [NUM_QUEUES-1:0] keep = ready & ~select;
        for (int position = 0; position < WAIT_BITS; position++) begin
          wait_plane[position] <= (wait_plane[position] ^ carry) & keep;
          carry = carry & wait_plane[position];
        end
      end
    end
  end

  // Bound compare and the longest current wait, from the top plane down
  always_comb begin
    automatic logic [NUM_QUEUES-1:0] equal = '1;
    automatic logic [NUM_QUEUES-1:0] above = '0;
    automatic logic [NUM_QUEUES-1:0] leaders = '1;
    current_longest = 0;
    for (int position = WAIT_BITS - 1; position >= 0; position--) begin
      if (((SELECTION_BOUND >> position) & 1) != 0) begin
        equal &= wait_plane[position];
      end else begin
        above |= equal & wait_plane[position];
        equal &= ~wait_plane[position];
      end
      if ((leaders & wait_plane[position]) != '0) begin
        leaders &= wait_plane[position];
        current_longest |= 1 << position;
      end
    end
    late = above | equal;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      longest_wait <= 0;
    end else if (current_longest > longest_wait) begin
      longest_wait <= current_longest;
    end
  end

  // SELECTION
  a_select_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));

  a_select_selectable :
  assert property (@(posedge clk) disable iff (!rst_n) (select & ~selectable) == '0);

  a_no_select_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n) pause_seen |-> select == '0);

  a_no_select_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) mem_sel_init_busy |-> select == '0);

  a_op :
  assert property (@(posedge clk) disable iff (!rst_n) sel_op_s1 == expected_op_q);

  // A queue that stays ready for SELECTION_BOUND counted cycles is chosen in one of them.
  a_selection_bound :
  assert property (@(posedge clk) disable iff (!rst_n) late == '0)
  else $error("%m: queues ready for %0d counted cycles and not chosen: %h", SELECTION_BOUND, late);

  // HOST SLOTS
  a_host_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_sel_host_valid |-> csr_sel_host_op.kind inside {OP_COMMIT, OP_READ});

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_csr_host_grant |-> csr_sel_host_valid && !mem_sel_init_busy);

  a_grant_without_selection :
  assert property (@(posedge clk) disable iff (!rst_n) sel_csr_host_grant |-> select == '0);

  a_grant_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_sel_host_valid && !mem_sel_init_busy && !any_selectable |-> sel_csr_host_grant);

  a_grant_only_idle_or_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_csr_host_grant |-> !any_selectable || host_forced);

  a_forced_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_sel_host_valid && !mem_sel_init_busy && host_forced |-> sel_csr_host_grant);

  a_host_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) host_wait <= HOST_WAIT_LIMIT);

  a_read_flags :
  assert property (@(posedge clk) disable iff (!rst_n) sel_csr_read_flags == expected_read_flags_q);

  // FLAGS
  a_head_set_on_clear_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_sel_head_set |-> int'(hin_sel_head_queue) < NUM_QUEUES &&
      !sel_hin_head[int'(hin_sel_head_queue)]);

  a_head_clear_on_set_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_sel_head_clear |-> int'(upd_sel_clear_queue) < NUM_QUEUES &&
      sel_hin_head[int'(upd_sel_clear_queue)]);

  a_finish_in_service :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_sel_queue_wb.valid && upd_sel_queue_wb.dequeue
      |-> int'(upd_sel_queue_wb.index) < NUM_QUEUES && sel_qcal_service[int'(upd_sel_queue_wb.index)]);

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) sel_hin_head == expected_head_q);

  a_ok :
  assert property (@(posedge clk) disable iff (!rst_n) ok == expected_ok_q);

  a_service :
  assert property (@(posedge clk) disable iff (!rst_n) sel_qcal_service == expected_service_q);

  a_enable :
  assert property (@(posedge clk) disable iff (!rst_n) sel_qcal_enable == expected_enable_q);

  a_node_ok :
  assert property (@(posedge clk) disable iff (!rst_n) node_ok == expected_node_ok_q);

  a_node_enable :
  assert property (@(posedge clk) disable iff (!rst_n) sel_ncal_enable == expected_node_enable_q);

  // COVERAGE
  c_forced_grant :
  cover property (@(posedge clk) disable iff (!rst_n) sel_csr_host_grant && host_forced);

  c_grant_in_pause :
  cover property (@(posedge clk) disable iff (!rst_n) sel_csr_host_grant && pause_seen);

  c_selection_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n) sel_csr_host_grant ##1 select != '0);

  final begin
    $display("selector %m selections %0d forced host grants %0d longest wait %0d", selections,
             forced_grants, longest_wait);
  end

  // verilator lint_on SYNCASYNCNET
  // verilator lint_on BLKSEQ

endmodule

bind jt_shp_sel jt_shp_sel_checker #(
    .NUM_QUEUES(NUM_QUEUES)
) u_sel_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_time           (csr_time),
    .port_sel_pause     (port_sel_pause),
    .mem_sel_init_busy  (mem_sel_init_busy),
    .hin_sel_head_set   (hin_sel_head_set),
    .hin_sel_head_queue (hin_sel_head_queue),
    .upd_sel_head_clear (upd_sel_head_clear),
    .upd_sel_clear_queue(upd_sel_clear_queue),
    .upd_sel_queue_wb   (upd_sel_queue_wb),
    .upd_sel_node_wb    (upd_sel_node_wb),
    .upd_sel_port_ok    (upd_sel_port_ok),
    .qcal_sel_release   (qcal_sel_release),
    .ncal_sel_release   (ncal_sel_release),
    .qcal_sel_calendar  (qcal_sel_calendar),
    .ncal_sel_calendar  (ncal_sel_calendar),
    .csr_sel_host_valid (csr_sel_host_valid),
    .csr_sel_host_op    (csr_sel_host_op),
    .sel_csr_host_grant (sel_csr_host_grant),
    .sel_csr_read_flags (sel_csr_read_flags),
    .sel_op_s1          (sel_op_s1),
    .sel_hin_head       (sel_hin_head),
    .sel_qcal_service   (sel_qcal_service),
    .sel_qcal_enable    (sel_qcal_enable),
    .sel_ncal_enable    (sel_ncal_enable),
    .ok                 (ok),
    .node_ok            (node_ok),
    .select             (select)
);
