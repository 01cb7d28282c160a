// Head, dequeue, pause and reset signals of the shaper testbench.
interface jt_shp_tb_if (
    input logic clk
);

  logic        rst_n;
  logic        head_valid;
  logic [11:0] head_queue;
  logic [13:0] head_length;
  logic        deq_valid;
  logic [11:0] deq_queue;
  logic [13:0] deq_length;
  logic        pause;

  // CYCLE COUNT
  // A value read just after an edge or at the falling edge names the cycle that edge closes.
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // DEQUEUE PORT
  a_dequeue_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {deq_valid, deq_queue, deq_length}
  ));
  a_dequeue_idle_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !deq_valid |-> deq_queue == '0 && deq_length == '0);

endinterface
