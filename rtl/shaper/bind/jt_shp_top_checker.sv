// Assertions across units: ownership, heads to dequeues, accounting of debt, and known control.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_shp_top_checker
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 64,
    parameter int NUM_NODES  = node_count(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    input op_t                   sel_op_s1,
    input logic [NUM_QUEUES-1:0] queue_select,
    input logic [NUM_QUEUES-1:0] queue_ok,
    input logic [NUM_QUEUES-1:0] queue_service,
    input logic [NUM_QUEUES-1:0] queue_enable,
    input logic [ NUM_NODES-1:0] node_ok,
    input logic [ NUM_NODES-1:0] node_enable,
    input logic [NUM_QUEUES-1:0] qcal_sel_calendar,
    input logic [ NUM_NODES-1:0] ncal_sel_calendar,

    // HEADS
    input logic               qm_shp_head_valid,
    input logic [QUEUE_W-1:0] qm_shp_head_queue,
    input logic               hin_sel_head_set,
    input logic [QUEUE_W-1:0] hin_sel_head_queue,

    // CONTROL BETWEEN UNITS
    input logic       [NUM_QUEUES-1:0] queue_head,
    input writeback_t                  upd_queue_wb,
    input writeback_t                  upd_node_wb,
    input release_t   [   WALKERS-1:0] qcal_sel_release,
    input release_t   [   WALKERS-1:0] ncal_sel_release,
    input logic                        upd_sel_port_ok,
    input logic                        mem_init_busy,
    input logic                        csr_sel_host_valid,
    input host_op_t                    csr_sel_host_op,
    input logic                        sel_csr_host_grant,
    input logic                        upd_csr_done,
    input readback_t                   upd_csr_readback,
    input flags_t                      sel_csr_read_flags,
    input logic                        shp_qm_deq_valid,
    input logic       [   QUEUE_W-1:0] shp_qm_deq_queue,
    input logic       [  LENGTH_W-1:0] shp_qm_deq_length
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  // An op stays in the update pipeline from S1 to its write-back at the end
  // of S7, so the ops of the last seven S1 cycles are in flight.
  localparam int IN_FLIGHT = WRITEBACK_DELAY;
  localparam int QUEUE_INDEX_W = index_bits(NUM_QUEUES);
  localparam int NODE_INDEX_W = index_bits(NUM_NODES);

  op_t                   window          [    IN_FLIGHT];  // entry 0 is this cycle's S1
  op_t                   window_r        [1:IN_FLIGHT-1];
  logic [NUM_QUEUES-1:0] queue_in_flight;
  logic [ NUM_NODES-1:0] node_in_flight;
  logic [NUM_QUEUES-1:0] queue_lost;
  logic [ NUM_NODES-1:0] node_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < IN_FLIGHT; stage++) begin
        window_r[stage] <= '0;
      end
    end else begin
      window_r[1] <= sel_op_s1;
      for (int stage = 2; stage < IN_FLIGHT; stage++) begin
        window_r[stage] <= window_r[stage-1];
      end
    end
  end

  always_comb begin
    window[0] = sel_op_s1;
    for (int stage = 1; stage < IN_FLIGHT; stage++) begin
      window[stage] = window_r[stage];
    end
  end

  // IN-FLIGHT ENTITIES
  // The window holds the ops selected in the seven cycles before this one.
  logic [NUM_QUEUES-1:0] dequeue_in_flight;

  always_comb begin
    queue_in_flight = '0;
    node_in_flight = '0;
    dequeue_in_flight = '0;
    for (int stage = 0; stage < IN_FLIGHT; stage++) begin
      if (window[stage].kind == OP_DEQUEUE) begin
        dequeue_in_flight[window[stage].queue[QUEUE_INDEX_W-1:0]] = 1'b1;
        queue_in_flight[window[stage].queue[QUEUE_INDEX_W-1:0]] = 1'b1;
        node_in_flight[window[stage].node[NODE_INDEX_W-1:0]] = 1'b1;
      end else if (window[stage].kind != OP_BUBBLE) begin
        if (window[stage].target == TARGET_QUEUE) begin
          queue_in_flight[window[stage].queue[QUEUE_INDEX_W-1:0]] = 1'b1;
        end
        if (window[stage].target == TARGET_NODE) begin
          node_in_flight[window[stage].node[NODE_INDEX_W-1:0]] = 1'b1;
        end
      end
    end
  end

  // ACCOUNTING
  // An enabled entity with ok clear is in service, has an op in flight, or
  // has a calendar entry (on a list, held by a walker or on the insert path).
  assign queue_lost = queue_enable & ~queue_ok & ~queue_service & ~queue_in_flight &
      ~qcal_sel_calendar;
  assign node_lost = node_enable & ~node_ok & ~node_in_flight & ~ncal_sel_calendar;

  a_queue_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) queue_lost == '0)
  else $error("%m: enabled queues in debt with no entry: %h", queue_lost);

  a_node_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) node_lost == '0)
  else $error("%m: enabled nodes in debt with no entry: %h", node_lost);

  // OWNERSHIP
  // No queue is chosen again while its dequeue is between selection and write-back.
  a_select_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_select & dequeue_in_flight) == '0)
  else $error("%m: queues chosen with a dequeue in flight: %h", queue_select & dequeue_in_flight);

  // HEADS TO DEQUEUES
  // Heads are followed at the ports. A head is outstanding from its offer up to
  // the cycle before its dequeue, and an offer is taken when none is.
  logic [NUM_QUEUES-1:0] offered;
  logic [NUM_QUEUES-1:0] dequeued;
  logic [NUM_QUEUES-1:0] outstanding;
  logic [NUM_QUEUES-1:0] taken;
  logic [NUM_QUEUES-1:0] outstanding_r;
  logic [NUM_QUEUES-1:0] taken_r;
  logic [NUM_QUEUES-1:0] head_set;

  // A shift past the top bit leaves zero, so an index of Q or more marks no
  // queue. The valid selects rather than shifts, because an idle index may be unknown.
  always_comb begin
    offered = qm_shp_head_valid ? NUM_QUEUES'(1) << qm_shp_head_queue : '0;
    dequeued = shp_qm_deq_valid ? NUM_QUEUES'(1) << shp_qm_deq_queue : '0;
    head_set = hin_sel_head_set ? NUM_QUEUES'(1) << hin_sel_head_queue : '0;
    outstanding = outstanding_r & ~dequeued;
    taken = offered & ~outstanding;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_r <= '0;
      taken_r       <= '0;
    end else begin
      outstanding_r <= taken | outstanding;
      taken_r       <= taken;
    end
  end

  a_dequeue_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      shp_qm_deq_valid |-> int'(shp_qm_deq_queue) < NUM_QUEUES &&
      outstanding_r[shp_qm_deq_queue[QUEUE_INDEX_W-1:0]]);

  a_heads_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_set == taken_r && (!hin_sel_head_set || int'(hin_sel_head_queue) < NUM_QUEUES));

  // A selection needs a head outstanding that was taken two cycles ago or earlier.
  a_select_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_select & ~(outstanding & ~taken_r)) == '0);

  // KNOWN CONTROL
  // Memories and datapath registers start unknown, so every flag and valid,
  // and every field that a valid qualifies, must be known from the first
  // cycle after reset. These can only fail in a four-state run.
  logic flags_unknown;
  logic op_unknown;
  logic writeback_unknown;
  logic release_unknown;
  logic host_unknown;
  logic dequeue_unknown;

  always_comb begin
    flags_unknown = $isunknown({queue_head, queue_ok, queue_service, queue_enable, node_ok});
    flags_unknown |= $isunknown({node_enable, qcal_sel_calendar, ncal_sel_calendar});
    flags_unknown |= $isunknown({upd_sel_port_ok, mem_init_busy, sel_csr_read_flags});

    op_unknown = $isunknown(sel_op_s1.kind) ||
        (sel_op_s1.kind != OP_BUBBLE && $isunknown(sel_op_s1));

    writeback_unknown = $isunknown({upd_queue_wb.valid, upd_node_wb.valid}) ||
        (upd_queue_wb.valid && $isunknown(upd_queue_wb)) ||
        (upd_node_wb.valid && $isunknown(upd_node_wb));

    release_unknown = 1'b0;
    for (int walker = 0; walker < WALKERS; walker++) begin
      release_unknown |= $isunknown(
          {qcal_sel_release[walker].valid, ncal_sel_release[walker].valid}
      );
      release_unknown |= qcal_sel_release[walker].valid && $isunknown(qcal_sel_release[walker]);
      release_unknown |= ncal_sel_release[walker].valid && $isunknown(ncal_sel_release[walker]);
    end

    host_unknown = $isunknown({csr_sel_host_valid, sel_csr_host_grant, upd_csr_done}) ||
        (csr_sel_host_valid && $isunknown(csr_sel_host_op)) ||
        (upd_csr_done && $isunknown(upd_csr_readback));

    dequeue_unknown = $isunknown({shp_qm_deq_valid, shp_qm_deq_queue, shp_qm_deq_length});
  end

  a_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !flags_unknown);

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) !op_unknown);

  a_writeback_known :
  assert property (@(posedge clk) disable iff (!rst_n) !writeback_unknown);

  a_release_known :
  assert property (@(posedge clk) disable iff (!rst_n) !release_unknown);

  a_host_known :
  assert property (@(posedge clk) disable iff (!rst_n) !host_unknown);

  a_dequeue_known :
  assert property (@(posedge clk) disable iff (!rst_n) !dequeue_unknown);

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_shp_top jt_shp_top_checker #(
    .NUM_QUEUES(NUM_QUEUES)
) u_top_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .sel_op_s1         (sel_op_s1),
    .queue_select      (u_sel.select),
    .qm_shp_head_valid (qm_shp_head_valid),
    .qm_shp_head_queue (qm_shp_head_queue),
    .hin_sel_head_set  (hin_sel_head_set),
    .hin_sel_head_queue(hin_sel_head_queue),
    .queue_ok          (u_sel.ok),
    .queue_service     (u_sel.service),
    .queue_enable      (u_sel.enable),
    .node_ok           (u_sel.node_ok),
    .node_enable       (u_sel.node_enable),
    .qcal_sel_calendar (qcal_sel_calendar),
    .ncal_sel_calendar (ncal_sel_calendar),
    .queue_head        (u_sel.head),
    .upd_queue_wb      (upd_queue_wb),
    .upd_node_wb       (upd_node_wb),
    .qcal_sel_release  (qcal_sel_release),
    .ncal_sel_release  (ncal_sel_release),
    .upd_sel_port_ok   (upd_sel_port_ok),
    .mem_init_busy     (mem_init_busy),
    .csr_sel_host_valid(csr_sel_host_valid),
    .csr_sel_host_op   (csr_sel_host_op),
    .sel_csr_host_grant(sel_csr_host_grant),
    .upd_csr_done      (upd_csr_done),
    .upd_csr_readback  (upd_csr_readback),
    .sel_csr_read_flags(sel_csr_read_flags),
    .shp_qm_deq_valid  (shp_qm_deq_valid),
    .shp_qm_deq_queue  (shp_qm_deq_queue),
    .shp_qm_deq_length (shp_qm_deq_length)
);
