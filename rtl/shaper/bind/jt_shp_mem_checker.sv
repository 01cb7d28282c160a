// Assertions on the init pass and the write and read ports of jt_shp_mem.
module jt_shp_mem_checker
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               hin_mem_length_write,
    input logic       [            QUEUE_W-1:0] hin_mem_length_queue,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                                sel_mem_op_s1,         // kind, target and indices only
    input writeback_t                         upd_mem_queue_wb,      // valid and index only
    input writeback_t                         upd_mem_node_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               mem_init_busy,
    input logic       [index_bits(NUM_QUEUES)-1:0] init_address,
    input logic                               node_init_write,
    input logic                               queue_profile_write,
    input logic                               queue_tat_write,
    input logic                               node_profile_write,
    input logic                               node_tat_write,
    input logic                               queue_read_s1,
    input logic                               node_read_s1
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);
  localparam int ADDR_W = index_bits(NUM_QUEUES);
  localparam int COUNT_W = ADDR_W + 1;
  localparam int LIMIT_W = QUEUE_W + 1;

  logic [COUNT_W-1:0] init_writes;  // queue words zeroed since reset
  logic [COUNT_W-1:0] node_init_writes;
  logic               op_host;

  // INIT WRITE COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_writes <= '0;
      node_init_writes <= '0;
    end else begin
      if (mem_init_busy) init_writes <= init_writes + 1'b1;
      if (node_init_write) node_init_writes <= node_init_writes + 1'b1;
    end
  end

  assign op_host = sel_mem_op_s1.kind inside {OP_COMMIT, OP_READ};

  // INIT PASS
  // The first cycle after reset is found through the reset itself.
  /* verilator lint_off SYNCASYNCNET */
  a_init_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n) |-> mem_init_busy && init_address == '0)
  else $error("init not running in the first cycle after reset");
  /* verilator lint_on SYNCASYNCNET */

  a_init_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_init_busy |-> COUNT_W'(init_address) == init_writes)
  else $error("init wrote word %0d as write %0d", init_address, init_writes);

  a_init_full_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(mem_init_busy) |->
      init_writes == COUNT_W'(NUM_QUEUES) && node_init_writes == COUNT_W'(NUM_NODES))
  else $error("init ended after %0d queue and %0d node words", init_writes, node_init_writes);

  a_init_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) init_writes <= COUNT_W'(NUM_QUEUES))
  else $error("init ran past the queue table");

  a_init_once :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_init_busy |=> !mem_init_busy)
  else $error("init busy rose again without a reset");

  a_init_writes_every_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_init_busy |-> queue_profile_write && queue_tat_write &&
      node_profile_write == node_init_write && node_tat_write == node_init_write)
  else $error("init skipped a write port");

  // NO OPS DURING INIT
  // Init owns the write ports, so an op read or write in the pass would meet
  // a zero write of another word.
  a_no_op_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_init_busy |-> sel_mem_op_s1.kind == OP_BUBBLE)
  else $error("op in S1 during init");

  a_no_writeback_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_init_busy |-> !upd_mem_queue_wb.valid && !upd_mem_node_wb.valid)
  else $error("write-back during init");

  // INDEX RANGES
  a_dequeue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_mem_op_s1.kind == OP_DEQUEUE |->
      LIMIT_W'(sel_mem_op_s1.queue) < LIMIT_W'(NUM_QUEUES) &&
      sel_mem_op_s1.node == NODE_W'(sel_mem_op_s1.queue >> NODE_SHIFT))
  else $error("dequeue of queue %0d node %0d", sel_mem_op_s1.queue, sel_mem_op_s1.node);

  a_host_op_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_host |->
      (sel_mem_op_s1.target == TARGET_QUEUE ?
         LIMIT_W'(sel_mem_op_s1.queue) < LIMIT_W'(NUM_QUEUES) :
       sel_mem_op_s1.target == TARGET_NODE ?
         LIMIT_W'(sel_mem_op_s1.node) < LIMIT_W'(NUM_NODES) :
       sel_mem_op_s1.target == TARGET_PORT))
  else $error("host op on target %0d out of range", sel_mem_op_s1.target);

  a_queue_writeback_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_mem_queue_wb.valid |-> LIMIT_W'(upd_mem_queue_wb.index) < LIMIT_W'(NUM_QUEUES))
  else $error("queue write-back index %0d", upd_mem_queue_wb.index);

  a_node_writeback_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_mem_node_wb.valid |-> LIMIT_W'(upd_mem_node_wb.index) < LIMIT_W'(NUM_NODES))
  else $error("node write-back index %0d", upd_mem_node_wb.index);

  a_length_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    hin_mem_length_write |-> LIMIT_W'(hin_mem_length_queue) < LIMIT_W'(NUM_QUEUES))
  else $error("head length write for queue %0d", hin_mem_length_queue);

  // READ PORTS
  a_reads_by_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_read_s1 == (sel_mem_op_s1.kind == OP_DEQUEUE ||
                      op_host && sel_mem_op_s1.target == TARGET_QUEUE) &&
    node_read_s1 == (sel_mem_op_s1.kind == OP_DEQUEUE ||
                     op_host && sel_mem_op_s1.target == TARGET_NODE))
  else $error("memory reads do not match the op in S1");

endmodule

bind jt_shp_mem jt_shp_mem_checker #(.NUM_QUEUES(NUM_QUEUES)) u_mem_checker (.*);
