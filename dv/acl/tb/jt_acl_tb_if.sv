// Key, result, hold and reset signals of the ACL testbench.
interface jt_acl_tb_if (
    input logic clk
);

  logic        rst_n;

  // KEY
  logic        up_valid;
  logic [ 7:0] up_list;
  logic [31:0] up_src_addr;
  logic [31:0] up_dst_addr;
  logic [15:0] up_src_port;
  logic [15:0] up_dst_port;
  logic [ 7:0] up_protocol;
  logic [15:0] up_tag;
  logic        hold;

  // RESULT
  logic        down_valid;
  logic        down_hit;
  logic [12:0] down_rule_id;
  logic [15:0] down_result;
  logic        down_error;
  logic [15:0] down_tag;

  // CYCLE COUNT
  // A value read just after an edge or at the falling edge names the cycle that edge closes.
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // RESULT PORT
  a_valid_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(down_valid));
  a_result_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    down_valid |-> !$isunknown({down_error, down_tag}));
  a_idle_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !down_valid |-> {down_hit, down_rule_id, down_result, down_error, down_tag} === '0);

endinterface
