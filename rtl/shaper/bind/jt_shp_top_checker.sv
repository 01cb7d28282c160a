// Assertions across units: an enabled entity in debt is always accounted for.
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
    input logic [NUM_QUEUES-1:0] queue_ok,
    input logic [NUM_QUEUES-1:0] queue_service,
    input logic [NUM_QUEUES-1:0] queue_enable,
    input logic [ NUM_NODES-1:0] node_ok,
    input logic [ NUM_NODES-1:0] node_enable,
    input logic [NUM_QUEUES-1:0] qcal_sel_calendar,
    input logic [ NUM_NODES-1:0] ncal_sel_calendar
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  // An op stays in the update pipeline from S1 to its write-back at the end
  // of S7, so the ops of the last seven S1 cycles are in flight.
  localparam int IN_FLIGHT = WRITEBACK_DELAY;
  localparam int QUEUE_INDEX_W = index_bits(NUM_QUEUES);
  localparam int NODE_INDEX_W = index_bits(NUM_NODES);

  op_t                  window        [IN_FLIGHT];  // entry 0 is this cycle's S1
  logic [NUM_QUEUES-1:0] queue_in_flight;
  logic [ NUM_NODES-1:0] node_in_flight;
  logic [NUM_QUEUES-1:0] queue_lost;
  logic [ NUM_NODES-1:0] node_lost;

  assign window[0] = sel_op_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < IN_FLIGHT; stage++) begin
        window[stage] <= '0;
      end
    end else begin
      for (int stage = 1; stage < IN_FLIGHT; stage++) begin
        window[stage] <= window[stage-1];
      end
    end
  end

  // IN-FLIGHT ENTITIES
  always_comb begin
    queue_in_flight = '0;
    node_in_flight  = '0;
    for (int stage = 0; stage < IN_FLIGHT; stage++) begin
      if (window[stage].kind == OP_DEQUEUE) begin
        queue_in_flight[window[stage].queue[QUEUE_INDEX_W-1:0]] = 1'b1;
        node_in_flight[window[stage].node[NODE_INDEX_W-1:0]]   = 1'b1;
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

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_shp_top jt_shp_top_checker #(
    .NUM_QUEUES(NUM_QUEUES)
) u_top_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .sel_op_s1        (sel_op_s1),
    .queue_ok         (u_sel.ok),
    .queue_service    (u_sel.service),
    .queue_enable     (u_sel.enable),
    .node_ok          (u_sel.node_ok),
    .node_enable      (u_sel.node_enable),
    .qcal_sel_calendar(qcal_sel_calendar),
    .ncal_sel_calendar(ncal_sel_calendar)
);
