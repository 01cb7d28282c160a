// Selector: eligibility flags, round robin over nodes and queues, host slots and the S1 op.
module jt_shp_sel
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

    // HEADS
    // A build with fewer queues leaves the upper index bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic               hin_sel_head_set,
    input logic [QUEUE_W-1:0] hin_sel_head_queue,
    input logic               upd_sel_head_clear,
    input logic [QUEUE_W-1:0] upd_sel_clear_queue,
    /* verilator lint_on UNUSEDSIGNAL */

    // WRITE-BACKS AND RELEASES
    // The TAT and wake time go to the memories and calendars only.
    /* verilator lint_off UNUSEDSIGNAL */
    input writeback_t                  upd_sel_queue_wb,
    input writeback_t                  upd_sel_node_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        upd_sel_port_ok,
    input release_t   [   WALKERS-1:0] qcal_sel_release,
    input release_t   [   WALKERS-1:0] ncal_sel_release,
    input logic       [NUM_QUEUES-1:0] qcal_sel_calendar,
    input logic       [ NUM_NODES-1:0] ncal_sel_calendar,

    // HOST
    input  logic     csr_sel_host_valid,
    input  host_op_t csr_sel_host_op,
    output logic     sel_csr_host_grant,
    output flags_t   sel_csr_read_flags,

    // OP AND FLAGS
    output op_t                   sel_op_s1,
    output logic [NUM_QUEUES-1:0] sel_hin_head,
    output logic [NUM_QUEUES-1:0] sel_qcal_service,
    output logic [NUM_QUEUES-1:0] sel_qcal_enable,
    output logic [ NUM_NODES-1:0] sel_ncal_enable
);

  localparam int QUEUE_INDEX_W = index_bits(NUM_QUEUES);
  localparam int NODE_INDEX_W = index_bits(NUM_NODES);
  localparam int WAIT_W = $clog2(HOST_WAIT_LIMIT + 1);

  // FLAGS
  logic   [  NUM_QUEUES-1:0] head;
  logic   [  NUM_QUEUES-1:0] ok;
  logic   [  NUM_QUEUES-1:0] service;
  logic   [  NUM_QUEUES-1:0] enable;
  logic   [   NUM_NODES-1:0] node_ok;
  logic   [   NUM_NODES-1:0] node_enable;

  // FLAG EVENTS
  logic   [  NUM_QUEUES-1:0] head_set;
  logic   [  NUM_QUEUES-1:0] head_clear;
  logic   [  NUM_QUEUES-1:0] queue_writeback;
  logic   [  NUM_QUEUES-1:0] queue_finish;  // a dequeue's write-back
  logic   [  NUM_QUEUES-1:0] queue_release;
  logic   [  NUM_QUEUES-1:0] queue_commit;
  logic   [   NUM_NODES-1:0] node_writeback;
  logic   [   NUM_NODES-1:0] node_release;
  logic   [   NUM_NODES-1:0] node_commit;

  // ARBITERS
  logic   [  NUM_QUEUES-1:0] queue_request;  // queue terms only
  logic   [  NUM_QUEUES-1:0] queue_grant;  // one per node
  logic   [  NUM_QUEUES-1:0] node_grant_wide;
  logic   [   NUM_NODES-1:0] node_has_request;
  logic   [   NUM_NODES-1:0] node_request;
  logic   [   NUM_NODES-1:0] node_grant;
  logic                      node_any;
  logic   [  NUM_QUEUES-1:0] select;

  // SLOT
  logic                      pause_r;
  logic   [      WAIT_W-1:0] host_wait;  // cycles the pending host op has waited
  logic                      host_expired;
  logic                      open;  // port ok, no pause, init done
  logic                      launch;
  logic                      fire;
  logic                      host_grant;

  // OP
  logic   [NODE_INDEX_W-1:0] chosen_node;
  logic   [  NODE_SHIFT-1:0] chosen_offset;
  op_t                       op_s0;
  flags_t                    target_flags;

  // The index of an event is a datapath field that can be unknown while its
  // valid is low, so each bit is gated by the valid rather than shifted in.
  function automatic logic [NUM_QUEUES-1:0] queue_onehot(logic valid,
                                                         logic [QUEUE_INDEX_W-1:0] index);
    logic [NUM_QUEUES-1:0] bits;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      bits[queue] = valid && index == QUEUE_INDEX_W'(queue);
    end
    return bits;
  endfunction

  function automatic logic [NUM_NODES-1:0] node_onehot(logic valid, logic [NODE_INDEX_W-1:0] index);
    logic [NUM_NODES-1:0] bits;
    for (int node = 0; node < NUM_NODES; node++) begin
      bits[node] = valid && index == NODE_INDEX_W'(node);
    end
    return bits;
  endfunction

  // Positions whose index has the given bit set, for one-hot to binary encoding
  function automatic logic [NUM_NODES-1:0] node_bit_positions(int position_bit);
    logic [NUM_NODES-1:0] positions;
    for (int node = 0; node < NUM_NODES; node++) begin
      positions[node] = ((node >> position_bit) & 1) != 0;
    end
    return positions;
  endfunction

  function automatic logic [NUM_QUEUES-1:0] offset_bit_positions(int position_bit);
    logic [NUM_QUEUES-1:0] positions;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      positions[queue] = ((queue >> position_bit) & 1) != 0;
    end
    return positions;
  endfunction

  // EVENT DECODE
  always_comb begin
    head_set = queue_onehot(hin_sel_head_set, hin_sel_head_queue[QUEUE_INDEX_W-1:0]);
    head_clear = queue_onehot(upd_sel_head_clear, upd_sel_clear_queue[QUEUE_INDEX_W-1:0]);
    queue_writeback =
        queue_onehot(upd_sel_queue_wb.valid, upd_sel_queue_wb.index[QUEUE_INDEX_W-1:0]);
    queue_finish = upd_sel_queue_wb.dequeue ? queue_writeback : '0;
    node_writeback = node_onehot(upd_sel_node_wb.valid, upd_sel_node_wb.index[NODE_INDEX_W-1:0]);

    queue_release = '0;
    node_release = '0;
    for (int walker = 0; walker < WALKERS; walker++) begin
      queue_release |= queue_onehot(
          qcal_sel_release[walker].valid, qcal_sel_release[walker].index[QUEUE_INDEX_W-1:0]
      );
      node_release |= node_onehot(
          ncal_sel_release[walker].valid, ncal_sel_release[walker].index[NODE_INDEX_W-1:0]
      );
    end

    queue_commit = queue_onehot(
      host_grant && csr_sel_host_op.kind == OP_COMMIT && csr_sel_host_op.target == TARGET_QUEUE,
      csr_sel_host_op.index[QUEUE_INDEX_W-1:0]
    );
    node_commit = node_onehot(
      host_grant && csr_sel_host_op.kind == OP_COMMIT && csr_sel_host_op.target == TARGET_NODE,
      csr_sel_host_op.index[NODE_INDEX_W-1:0]
    );
  end

  // QUEUE ARBITERS
  // The node terms are left out here and applied by the node arbiter, so the
  // 16-way searches start straight from the queue flags.
  assign queue_request = head & ok & ~service & enable;

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_node
    jt_shp_sel_rr #(
        .WIDTH(QUEUES_PER_NODE)
    ) u_queue_rr (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(queue_request[node*QUEUES_PER_NODE+:QUEUES_PER_NODE]),
        .advance(fire && node_grant[node]),
        .grant  (queue_grant[node*QUEUES_PER_NODE+:QUEUES_PER_NODE]),
        .any    (node_has_request[node])
    );

    assign node_grant_wide[node*QUEUES_PER_NODE+:QUEUES_PER_NODE] = {QUEUES_PER_NODE{node_grant[node]}};
  end

  // NODE ARBITER
  assign node_request = node_has_request & node_enable & node_ok;

  jt_shp_sel_rr #(
      .WIDTH(NUM_NODES)
  ) u_node_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(node_request),
      .advance(fire),
      .grant  (node_grant),
      .any    (node_any)
  );

  // SELECTION
  // A node grant implies a request, so the select vector is gated by launch
  // alone and node_any stays off the flag path.
  assign open = upd_sel_port_ok && !pause_r && !mem_sel_init_busy;
  assign host_expired = host_wait == WAIT_W'(HOST_WAIT_LIMIT);
  assign launch = open && !(csr_sel_host_valid && host_expired);
  assign fire = launch && node_any;
  assign select = queue_grant & node_grant_wide & {NUM_QUEUES{launch}};

  // HOST SLOT
  // A host op takes a cycle with nothing selectable, or the next cycle once it
  // has waited HOST_WAIT_LIMIT cycles.
  assign host_grant = csr_sel_host_valid && !mem_sel_init_busy && (host_expired || !(node_any && open));
  assign sel_csr_host_grant = host_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait <= '0;
    end else if (!csr_sel_host_valid || host_grant) begin
      host_wait <= '0;
    end else if (!mem_sel_init_busy && !host_expired) begin
      host_wait <= host_wait + WAIT_W'(1);
    end
  end

  // PAUSE INPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_r <= 1'b0;
    end else begin
      pause_r <= port_sel_pause;
    end
  end

  // QUEUE FLAGS
  // ok: selection clears, then a write-back sets it to due, then a release sets it.
  // service: selection sets, a dequeue's write-back clears.
  // head: a taken head sets, the dequeue on the port clears.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head    <= '0;
      ok      <= '1;
      service <= '0;
      enable  <= '0;
    end else begin
      head <= head_set | (head & ~head_clear);
      ok <= ~select & ((queue_writeback & {NUM_QUEUES{upd_sel_queue_wb.due}}) |
                       (~queue_writeback & (ok | queue_release)));
      service <= select | (service & ~queue_finish);
      enable <= (queue_commit & {NUM_QUEUES{csr_sel_host_op.enable}}) | (enable & ~queue_commit);
    end
  end

  // NODE FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_ok     <= '1;
      node_enable <= '0;
    end else begin
      node_ok <= (node_writeback & {NUM_NODES{upd_sel_node_wb.due}}) |
                 (~node_writeback & (node_ok | node_release));
      node_enable <= (node_commit & {NUM_NODES{csr_sel_host_op.enable}}) |
                     (node_enable & ~node_commit);
    end
  end

  // CHOSEN QUEUE
  // The node number is encoded from the node grant, and the offset is muxed
  // from the chosen node's queue grant.
  always_comb begin
    for (int position_bit = 0; position_bit < NODE_INDEX_W; position_bit++) begin
      chosen_node[position_bit] = |(node_grant & node_bit_positions(position_bit));
    end
    for (int position_bit = 0; position_bit < NODE_SHIFT; position_bit++) begin
      chosen_offset[position_bit] =
          |(queue_grant & node_grant_wide & offset_bit_positions(position_bit));
    end
  end

  // OP
  always_comb begin
    op_s0 = '0;
    op_s0.stamp = csr_time;
    if (host_grant) begin
      op_s0.kind   = csr_sel_host_op.kind;
      op_s0.target = csr_sel_host_op.target;
      op_s0.refill = csr_sel_host_op.refill;
      case (csr_sel_host_op.target)
        TARGET_QUEUE: begin
          op_s0.queue = csr_sel_host_op.index;
          op_s0.node  = csr_sel_host_op.index[QUEUE_W-1:NODE_SHIFT];
        end
        TARGET_NODE: op_s0.node = csr_sel_host_op.index[NODE_W-1:0];
        default: ;
      endcase
    end else if (fire) begin
      op_s0.kind   = OP_DEQUEUE;
      op_s0.target = TARGET_QUEUE;
      op_s0.node   = NODE_W'(chosen_node);
      op_s0.queue  = QUEUE_W'({chosen_node, chosen_offset});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_op_s1 <= '0;
    end else begin
      sel_op_s1 <= op_s0;
    end
  end

  // READ FLAGS
  // Sampled in the slot cycle, before a commit's own enable write.
  always_comb begin
    target_flags = '0;
    case (csr_sel_host_op.target)
      TARGET_QUEUE: begin
        target_flags.enable   = enable[csr_sel_host_op.index[QUEUE_INDEX_W-1:0]];
        target_flags.head     = head[csr_sel_host_op.index[QUEUE_INDEX_W-1:0]];
        target_flags.ok       = ok[csr_sel_host_op.index[QUEUE_INDEX_W-1:0]];
        target_flags.service  = service[csr_sel_host_op.index[QUEUE_INDEX_W-1:0]];
        target_flags.calendar = qcal_sel_calendar[csr_sel_host_op.index[QUEUE_INDEX_W-1:0]];
      end
      TARGET_NODE: begin
        target_flags.enable   = node_enable[csr_sel_host_op.index[NODE_INDEX_W-1:0]];
        target_flags.ok       = node_ok[csr_sel_host_op.index[NODE_INDEX_W-1:0]];
        target_flags.calendar = ncal_sel_calendar[csr_sel_host_op.index[NODE_INDEX_W-1:0]];
      end
      TARGET_PORT: begin
        target_flags.enable = 1'b1;
        target_flags.ok     = upd_sel_port_ok;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_csr_read_flags <= '0;
    end else if (host_grant) begin
      sel_csr_read_flags <= target_flags;
    end
  end

  // OUTPUTS
  assign sel_hin_head = head;
  assign sel_qcal_service = service;
  assign sel_qcal_enable = enable;
  assign sel_ncal_enable = node_enable;

endmodule
