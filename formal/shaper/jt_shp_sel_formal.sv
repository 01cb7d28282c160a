// Proof harness for head intake and selection: ownership, eligibility, heads and round robin.
module jt_shp_sel_formal
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES  = 32,
    parameter bit OWNERSHIP   = 1'b1,
    parameter bit HEADS       = 1'b1,
    parameter bit ROUND_ROBIN = 1'b1
) (
    input logic clk,

    // FREE INPUTS
    input logic                   head_valid,
    input logic     [QUEUE_W-1:0] head_queue,
    input logic                   pause,
    input logic                   port_ok,
    input logic                   init_busy,
    input logic                   queue_due,
    input logic                   node_due,
    input release_t [WALKERS-1:0] queue_release,
    input release_t [WALKERS-1:0] node_release,
    input logic                   command_write,
    input host_op_t               command_op,
    input logic     [QUEUE_W-1:0] watched_queue
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);
  localparam int QUEUE_INDEX_W = index_bits(NUM_QUEUES);
  localparam int NODE_INDEX_W = index_bits(NUM_NODES);
  localparam int WAIT_W = $clog2(HOST_WAIT_LIMIT + 1);
  localparam int COUNT_W = 16;
  localparam int SELECTION_BOUND = NUM_QUEUES + NUM_QUEUES / 1024 + 1;
  localparam int FIRST_STAGE = 1;
  localparam int PORT_STAGE = DEQUEUE_DELAY;
  localparam int LAST_STAGE = WRITEBACK_DELAY;

  // RESET AND WATCHED QUEUE
  // Reset is applied in the first cycle only. The solver picks the watched
  // queue and keeps it.
  logic started_r = 1'b0;
  logic rst_n;
  logic [QUEUE_W-1:0] watched_first_r;
  logic init_busy_r;

  always_ff @(posedge clk) begin
    started_r       <= 1'b1;
    watched_first_r <= watched_queue;
    init_busy_r     <= init_busy;
  end

  assign rst_n = started_r;

  logic [QUEUE_INDEX_W-1:0] watched;
  logic [ NODE_INDEX_W-1:0] watched_node;
  logic [   NODE_SHIFT-1:0] watched_offset;

  assign watched = watched_queue[QUEUE_INDEX_W-1:0];
  assign watched_node = watched_queue[QUEUE_INDEX_W-1:NODE_SHIFT];
  assign watched_offset = watched_queue[NODE_SHIFT-1:0];

  // Init runs once from reset, so once it has ended it stays ended. Releases
  // name entities of the calendar, which holds only written-back ones.
  always_comb begin
    assume (32'(watched_queue) < NUM_QUEUES);
    if (started_r) begin
      assume (watched_queue == watched_first_r);
      if (!init_busy_r) assume (!init_busy);
    end
    for (int walker = 0; walker < WALKERS; walker++) begin
      if (queue_release[walker].valid) assume (32'(queue_release[walker].index) < NUM_QUEUES);
      if (node_release[walker].valid) assume (32'(node_release[walker].index) < NUM_NODES);
    end
  end

  // HOST COMMANDS
  // A request is held until its slot, and a new one may follow in the next
  // cycle. jt_shp_csr waits for the write-back of each command, so its
  // requests are a subset of these, and the short gap keeps the cover traces
  // shallow. Opcode, target and index are legal, as the command decode checks.
  logic     host_valid_r;
  host_op_t host_op_r;
  logic     command_accept;
  logic     host_grant;

  always_comb begin
    assume (command_op.kind == OP_COMMIT || command_op.kind == OP_READ);
    assume (command_op.kind == OP_COMMIT || (!command_op.refill && !command_op.enable));
    case (command_op.target)
      TARGET_QUEUE: assume (32'(command_op.index) < NUM_QUEUES);
      TARGET_NODE: assume (32'(command_op.index) < NUM_NODES);
      TARGET_PORT: assume (command_op.index == '0 && !command_op.enable);
      default: assume (1'b0);
    endcase
  end

  assign command_accept = command_write && (!host_valid_r || host_grant) && !init_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid_r <= 1'b0;
      host_op_r    <= '0;
    end else begin
      if (command_accept) host_valid_r <= 1'b1;
      else if (host_grant) host_valid_r <= 1'b0;

      if (command_accept) host_op_r <= command_op;
    end
  end

  // UPDATE PIPELINE
  // Timing of jt_shp_upd only: the S1 op moves one stage a clock, the dequeue
  // is on the port in S5 and the write-backs are at the end of S7. Due bits
  // are free, so the flags may take any outcome of the bucket arithmetic.
  typedef struct packed {
    op_kind_e                 kind;
    target_e                  target;
    logic [QUEUE_INDEX_W-1:0] queue;
    logic [NODE_INDEX_W-1:0]  node;
  } stage_t;

  op_t                      sel_op_s1;
  stage_t                   stage     [  FIRST_STAGE:LAST_STAGE];
  stage_t                   stage_r   [FIRST_STAGE+1:LAST_STAGE];
  logic                     deq_valid;
  logic       [QUEUE_W-1:0] deq_queue;
  writeback_t               queue_wb;
  writeback_t               node_wb;

  always_comb begin
    stage[FIRST_STAGE] = '{
        kind: sel_op_s1.kind,
        target: sel_op_s1.target,
        queue: sel_op_s1.queue[QUEUE_INDEX_W-1:0],
        node: sel_op_s1.node[NODE_INDEX_W-1:0]
    };
    for (int index = FIRST_STAGE + 1; index <= LAST_STAGE; index++) begin
      stage[index] = stage_r[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = FIRST_STAGE + 1; index <= LAST_STAGE; index++) begin
        stage_r[index] <= '0;
      end
    end else begin
      for (int index = FIRST_STAGE + 1; index <= LAST_STAGE; index++) begin
        stage_r[index] <= stage[index-1];
      end
    end
  end

  assign deq_valid = stage[PORT_STAGE].kind == OP_DEQUEUE;
  assign deq_queue = deq_valid ? QUEUE_W'(stage[PORT_STAGE].queue) : '0;

  always_comb begin
    queue_wb = '0;
    queue_wb.valid = stage[LAST_STAGE].kind == OP_DEQUEUE ||
        (stage[LAST_STAGE].kind == OP_COMMIT && stage[LAST_STAGE].target == TARGET_QUEUE);
    queue_wb.index = QUEUE_W'(stage[LAST_STAGE].queue);
    queue_wb.dequeue = stage[LAST_STAGE].kind == OP_DEQUEUE;
    queue_wb.due = queue_due;

    node_wb = '0;
    node_wb.valid = stage[LAST_STAGE].kind == OP_DEQUEUE ||
        (stage[LAST_STAGE].kind == OP_COMMIT && stage[LAST_STAGE].target == TARGET_NODE);
    node_wb.index = QUEUE_W'(stage[LAST_STAGE].node);
    node_wb.dequeue = stage[LAST_STAGE].kind == OP_DEQUEUE;
    node_wb.due = node_due;
  end

  // DESIGN
  logic                  hin_sel_head_set;
  logic [   QUEUE_W-1:0] hin_sel_head_queue;
  logic                  hin_csr_duplicate;
  logic                  hin_csr_out_of_range;
  logic [NUM_QUEUES-1:0] sel_hin_head;

  /* verilator lint_off PINCONNECTEMPTY */
  jt_shp_hin #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_hin (
      .clk                 (clk),
      .rst_n               (rst_n),
      .qm_hin_head_valid   (head_valid),
      .qm_hin_head_queue   (head_queue),
      .qm_hin_head_length  ('0),
      .sel_hin_head        (sel_hin_head),
      .hin_sel_head_set    (hin_sel_head_set),
      .hin_sel_head_queue  (hin_sel_head_queue),
      .hin_mem_length_write(),
      .hin_mem_length_queue(),
      .hin_mem_length      (),
      .hin_csr_duplicate   (hin_csr_duplicate),
      .hin_csr_out_of_range(hin_csr_out_of_range)
  );

  jt_shp_sel #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_sel (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_time           ('0),
      .port_sel_pause     (pause),
      .mem_sel_init_busy  (init_busy),
      .hin_sel_head_set   (hin_sel_head_set),
      .hin_sel_head_queue (hin_sel_head_queue),
      .upd_sel_head_clear (deq_valid),
      .upd_sel_clear_queue(deq_queue),
      .upd_sel_queue_wb   (queue_wb),
      .upd_sel_node_wb    (node_wb),
      .upd_sel_port_ok    (port_ok),
      .qcal_sel_release   (queue_release),
      .ncal_sel_release   (node_release),
      .qcal_sel_calendar  ('0),
      .ncal_sel_calendar  ('0),
      .csr_sel_host_valid (host_valid_r),
      .csr_sel_host_op    (host_op_r),
      .sel_csr_host_grant (host_grant),
      .sel_csr_read_flags (),
      .sel_op_s1          (sel_op_s1),
      .sel_hin_head       (sel_hin_head),
      .sel_qcal_service   (),
      .sel_qcal_enable    (),
      .sel_ncal_enable    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // HEADS OF THE WATCHED QUEUE
  // The head protocol at the ports: a head is outstanding from its offer up to
  // the cycle before its dequeue, and an offer is taken when none is.
  logic offer;
  logic dequeue;
  logic outstanding;
  logic taken;
  logic outstanding_r;
  logic taken_r;
  logic offer_r;
  logic out_of_range_r;

  assign offer = head_valid && head_queue == watched_queue;
  assign dequeue = deq_valid && deq_queue == watched_queue;
  assign outstanding = outstanding_r && !dequeue;
  assign taken = offer && !outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_r  <= 1'b0;
      taken_r        <= 1'b0;
      offer_r        <= 1'b0;
      out_of_range_r <= 1'b0;
    end else begin
      outstanding_r  <= taken || outstanding;
      taken_r        <= taken;
      offer_r        <= offer;
      out_of_range_r <= head_valid && 32'(head_queue) >= NUM_QUEUES;
    end
  end

  // DEQUEUES IN FLIGHT
  // From the selection cycle, when the op is built, to the write-back in S7
  logic [3:0] in_flight_count;
  logic       in_flight;
  logic       before_port;
  logic       dequeue_s1;

  always_comb begin
    in_flight_count = '0;
    before_port = 1'b0;
    for (int index = FIRST_STAGE; index <= LAST_STAGE; index++) begin
      if (stage[index].kind == OP_DEQUEUE && stage[index].queue == watched) begin
        in_flight_count = in_flight_count + 4'd1;
        if (index <= PORT_STAGE) before_port = 1'b1;
      end
    end
  end

  assign in_flight  = in_flight_count != 4'd0;
  assign dequeue_s1 = stage[FIRST_STAGE].kind == OP_DEQUEUE && stage[FIRST_STAGE].queue == watched;

  // SELECTION
  logic [NUM_QUEUES-1:0] select;
  logic                  selected;
  logic                  any_selected;
  logic                  selected_r;
  logic                  any_selected_r;

  assign select = u_sel.select;
  assign selected = select[watched];
  assign any_selected = select != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selected_r     <= 1'b0;
      any_selected_r <= 1'b0;
    end else begin
      selected_r     <= selected;
      any_selected_r <= any_selected;
    end
  end

  // ELIGIBILITY RECORD
  // Flags of the watched queue and its node as the events define them, kept
  // apart from the selector's own registers.
  logic              commit;
  logic              queue_commit;
  logic              node_commit;
  logic              queue_writeback;
  logic              node_writeback;
  logic              queue_released;
  logic              node_released;
  logic              enable_r;
  logic              node_enable_r;
  logic              ok_r;
  logic              node_ok_r;
  logic              pause_r;
  logic [WAIT_W-1:0] host_wait_r;
  logic              forced;

  assign commit = host_grant && host_op_r.kind == OP_COMMIT;
  assign queue_commit = commit && host_op_r.target == TARGET_QUEUE &&
      host_op_r.index == watched_queue;
  assign node_commit = commit && host_op_r.target == TARGET_NODE &&
      host_op_r.index == QUEUE_W'(watched_node);
  assign queue_writeback = queue_wb.valid && queue_wb.index == watched_queue;
  assign node_writeback = node_wb.valid && node_wb.index == QUEUE_W'(watched_node);

  always_comb begin
    queue_released = 1'b0;
    node_released  = 1'b0;
    for (int walker = 0; walker < WALKERS; walker++) begin
      queue_released |= queue_release[walker].valid && queue_release[walker].index == watched_queue;
      node_released |= node_release[walker].valid &&
          node_release[walker].index == QUEUE_W'(watched_node);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_r      <= 1'b0;
      node_enable_r <= 1'b0;
      ok_r          <= 1'b1;
      node_ok_r     <= 1'b1;
      pause_r       <= 1'b0;
      host_wait_r   <= '0;
    end else begin
      if (queue_commit) enable_r <= host_op_r.enable;
      if (node_commit) node_enable_r <= host_op_r.enable;

      // Selection first, then the write-back, then a release
      if (selected) ok_r <= 1'b0;
      else if (queue_writeback) ok_r <= queue_due;
      else if (queue_released) ok_r <= 1'b1;

      if (node_writeback) node_ok_r <= node_due;
      else if (node_released) node_ok_r <= 1'b1;

      pause_r <= pause;

      if (!host_valid_r || host_grant) host_wait_r <= '0;
      else if (!init_busy && host_wait_r != WAIT_W'(HOST_WAIT_LIMIT))
        host_wait_r <= host_wait_r + 1'b1;
    end
  end

  assign forced = host_valid_r && host_wait_r == WAIT_W'(HOST_WAIT_LIMIT);

  // The queue is selectable without the port gates (ready) and with them
  // (eligible). The head must have been taken two cycles ago or earlier.
  logic ready;
  logic eligible;
  logic counted;  // pause seen low and port ok

  assign ready = outstanding && !taken_r && !in_flight && enable_r && node_enable_r && ok_r &&
      node_ok_r && !init_busy;
  assign eligible = ready && port_ok && !pause_r;
  assign counted = port_ok && !pause_r;

  // RECORD AGAINST THE DESIGN
  // Each property group proves these as invariants of its own.
  logic [5:0] record_holds;
  logic [9:0] pipeline_holds;
  logic [2:0] host_holds;

  assign record_holds = {
    u_sel.enable[watched] == enable_r,
    u_sel.node_enable[watched_node] == node_enable_r,
    u_sel.ok[watched] == ok_r,
    u_sel.node_ok[watched_node] == node_ok_r,
    u_sel.pause_r == pause_r,
    u_sel.host_wait == host_wait_r
  };

  assign host_holds = {
    host_wait_r <= WAIT_W'(HOST_WAIT_LIMIT),
    !host_valid_r || host_op_r.kind == OP_COMMIT || host_op_r.kind == OP_READ,
    !host_valid_r || (host_op_r.target == TARGET_QUEUE && 32'(host_op_r.index) < NUM_QUEUES) ||
        (host_op_r.target == TARGET_NODE && 32'(host_op_r.index) < NUM_NODES) ||
        host_op_r.target == TARGET_PORT
  };

  assign pipeline_holds = {
    sel_hin_head[watched] == (outstanding_r && !taken_r),
    (u_hin.head_valid_r1 && u_hin.head_queue_r1 == watched_queue) == offer_r,
    !taken_r || offer_r,
    !offer_r || taken_r || outstanding_r,
    in_flight_count <= 4'd1,
    u_sel.service[watched] == in_flight,
    !before_port || (outstanding_r && !taken_r),
    dequeue_s1 == selected_r,
    (sel_op_s1.kind == OP_DEQUEUE) == any_selected_r,
    sel_op_s1.kind != OP_DEQUEUE ||
        (32'(sel_op_s1.queue) < NUM_QUEUES && 32'(sel_op_s1.node) == 32'(sel_op_s1.queue) / 16)
  };

  // EXCLUSIVE OWNERSHIP AND EXACT ELIGIBILITY
  if (OWNERSHIP) begin : g_ownership
    always_comb begin
      if (started_r) begin
        assert ((select & (select - 1'b1)) == '0);
        assert (!selected || !in_flight);
        assert (!selected || eligible);
        assert (!eligible || forced || any_selected);
        assert (!(host_grant && any_selected));
        assert (&record_holds);
        assert (&host_holds);
        assert (&pipeline_holds);
      end
    end

    // Reselection eight cycles after the last one, with the head taken at the
    // dequeue, and selection against a pause, a host slot or the other node
    logic finished_r;
    logic pause_seen_r;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        finished_r   <= 1'b0;
        pause_seen_r <= 1'b0;
      end else begin
        finished_r   <= queue_writeback && queue_wb.dequeue;
        pause_seen_r <= pause_r;
      end
    end

    always_comb begin
      if (started_r) begin
        cover (selected && finished_r);
        cover (selected && pause_seen_r);
        cover (host_grant && ready && !counted);
        cover (selected && u_sel.node_request == '1);
        cover (eligible && any_selected && !selected);
        cover (in_flight && queue_commit && !host_op_r.enable);
      end
    end
  end

  // HEADS TO DEQUEUES
  if (HEADS) begin : g_heads
    always_comb begin
      if (started_r) begin
        assert (!dequeue || outstanding_r);
        assert ((hin_sel_head_set && hin_sel_head_queue == watched_queue) == taken_r);
        assert ((hin_csr_duplicate && hin_sel_head_queue == watched_queue) ==
                (offer_r && !taken_r));
        assert (hin_csr_out_of_range == out_of_range_r);
        assert (!hin_sel_head_set || 32'(hin_sel_head_queue) < NUM_QUEUES);
        assert (&pipeline_holds);
        assert (&host_holds);
      end
    end

    always_comb begin
      if (started_r) begin
        cover (dequeue && taken);
        cover (taken && in_flight && !before_port);
        cover (hin_csr_duplicate && hin_sel_head_queue == watched_queue && in_flight);
        cover (hin_csr_out_of_range && hin_sel_head_queue[QUEUE_INDEX_W-1:0] == watched);
      end
    end
  end

  // ROUND ROBIN
  if (ROUND_ROBIN) begin : g_round_robin
    logic [      NUM_NODES-1:0][QUEUES_PER_NODE-1:0] queue_masks;
    logic [     NUM_QUEUES-1:0]                      node_queues;  // the watched queue's node
    logic [        COUNT_W-1:0]                      wait_r;
    logic [        COUNT_W-1:0]                      others_r;
    logic [        COUNT_W-1:0]                      forced_r;
    logic                                            paused_r;
    logic [QUEUES_PER_NODE-1:0]                      queue_mask;
    logic [      NUM_NODES-1:0]                      node_mask;
    logic [        COUNT_W-1:0]                      queues_ahead;
    logic [        COUNT_W-1:0]                      nodes_ahead;

    for (genvar node = 0; node < NUM_NODES; node++) begin : g_mask
      assign queue_masks[node] = u_sel.g_node[node].u_queue_rr.mask;
      assign node_queues[node*QUEUES_PER_NODE+:QUEUES_PER_NODE] = {
        QUEUES_PER_NODE{32'(watched_node) == node}
      };
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_r   <= '0;
        others_r <= '0;
        forced_r <= '0;
        paused_r <= 1'b0;
      end else if (ready && !selected) begin
        if (counted) wait_r <= wait_r + 1'b1;
        if (any_selected) others_r <= others_r + 1'b1;
        if (counted && host_grant) forced_r <= forced_r + 1'b1;
        if (!counted) paused_r <= 1'b1;
      end else begin
        wait_r   <= '0;
        others_r <= '0;
        forced_r <= '0;
        paused_r <= 1'b0;
      end
    end

    always_comb begin
      if (started_r) assert (32'(wait_r) < SELECTION_BOUND);
    end

    // INVARIANTS FOR THE INDUCTION
    // Ahead of the watched queue are the positions of its node after the
    // last grant and before it, and the nodes likewise. Each other selection
    // uses up a queue or a node ahead, so the other selections plus
    // NUM_NODES x queues ahead plus nodes ahead never pass Q - 1. A forced
    // slot restarts the host wait, and each later wait cycle is a selection,
    // so a second forced slot would need 1,024 of them.
    always_comb begin
      queue_mask = queue_masks[watched_node];
      node_mask = u_sel.u_node_rr.mask;

      queues_ahead = '0;
      for (int offset = 0; offset < QUEUES_PER_NODE; offset++) begin
        if (queue_mask[watched_offset] ? (queue_mask[offset] && offset < 32'(watched_offset)) :
            (queue_mask[offset] || offset < 32'(watched_offset))) begin
          queues_ahead = queues_ahead + 1'b1;
        end
      end

      nodes_ahead = '0;
      for (int node = 0; node < NUM_NODES; node++) begin
        if (node_mask[watched_node] ? (node_mask[node] && node < 32'(watched_node)) :
            (node_mask[node] || node < 32'(watched_node))) begin
          nodes_ahead = nodes_ahead + 1'b1;
        end
      end
    end

    always_comb begin
      if (started_r) begin
        for (int node = 0; node < NUM_NODES; node++) begin
          assert (!queue_masks[node][0]);
          assert (((queue_masks[node] << 1) & ~queue_masks[node]) == '0);
        end
        assert (!node_mask[0]);
        assert (((node_mask << 1) & ~node_mask) == '0);
        assert (&record_holds);
        assert (&host_holds);
        assert (&pipeline_holds);
        assert (wait_r == others_r + forced_r);
        assert (forced_r <= COUNT_W'(1));
        assert (forced_r == '0 || COUNT_W'(host_wait_r) <= others_r);
        if (ready) begin
          assert (32'(others_r) + NUM_NODES * 32'(queues_ahead) + 32'(nodes_ahead) <=
                  NUM_QUEUES - 1);
        end
      end
    end

    // Chosen after a wait with an uncounted cycle, after eight others with
    // both nodes served, and a wait that starts with every queue and node ahead
    logic other_node_r;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        other_node_r <= 1'b0;
      end else begin
        other_node_r <= ready && !selected &&
            (other_node_r || (any_selected && (select & node_queues) == '0));
      end
    end

    always_comb begin
      if (started_r) begin
        cover (selected && wait_r != '0 && paused_r);
        cover (selected && wait_r >= COUNT_W'(8) && other_node_r && paused_r);
        cover (ready && wait_r == '0 &&
               NUM_NODES * 32'(queues_ahead) + 32'(nodes_ahead) == NUM_QUEUES - 1);
      end
    end
  end

endmodule
