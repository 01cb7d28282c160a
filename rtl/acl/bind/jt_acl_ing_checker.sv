// Assertions for the ACL key intake: slot choice, grant, range error and hold.
module jt_acl_ing_checker
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    input logic               up_acl_valid,
    input logic [ LIST_W-1:0] up_acl_list,
    input logic [ ADDR_W-1:0] up_acl_src_addr,
    input logic [ ADDR_W-1:0] up_acl_dst_addr,
    input logic [ PORT_W-1:0] up_acl_src_port,
    input logic [ PORT_W-1:0] up_acl_dst_port,
    input logic [PROTO_W-1:0] up_acl_protocol,
    input logic [  TAG_W-1:0] up_acl_tag,

    input logic     csr_ing_pending,
    input command_t csr_ing_command,

    input slot_t ing_slot_s0,
    input logic  ing_csr_grant,
    input logic  ing_csr_error
);

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  logic     out_of_range;
  slot_t    expected_s0;
  command_t expected_command;

  assign out_of_range = int'(up_acl_list) >= NUM_LISTS;

  // EXPECTED S0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_s0 <= '0;
    end else if (!down_acl_hold) begin
      expected_s0 <= '0;
      if (up_acl_valid) begin
        expected_s0.kind <= SLOT_LOOKUP;
        expected_s0.list <= up_acl_list;
        expected_s0.key <= {
          up_acl_protocol, up_acl_dst_port, up_acl_src_port, up_acl_dst_addr, up_acl_src_addr
        };
        expected_s0.tag <= up_acl_tag;
        expected_s0.list_error <= out_of_range;
      end else if (csr_ing_pending) begin
        expected_s0.kind <= SLOT_COMMAND;
      end
    end
  end

  // The unit's command has no reset, so a reset leaves it as it was until the
  // next unheld edge.
  always_ff @(posedge clk) begin
    if (!down_acl_hold) begin
      expected_command <= !up_acl_valid && csr_ing_pending ? csr_ing_command : '0;
    end
  end

  // SLOT
  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_slot_s0[SLOT_W-1:COMMAND_W] == expected_s0[SLOT_W-1:COMMAND_W] &&
      ing_slot_s0.command == expected_command);

  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ing_slot_s0.kind != 2'd3);

  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_slot_s0.kind == SLOT_IDLE |-> ing_slot_s0[SLOT_W-1:COMMAND_W] == '0);

  a_command_without_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_slot_s0.kind == SLOT_COMMAND |-> ing_slot_s0.list == '0 && ing_slot_s0.key == '0 &&
      ing_slot_s0.tag == '0 && !ing_slot_s0.list_error);

  a_lookup_without_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_slot_s0.kind == SLOT_LOOKUP |-> ing_slot_s0.command == '0);

  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_slot_s0.kind == SLOT_LOOKUP |->
      ing_slot_s0.list_error == (int'(ing_slot_s0.list) >= NUM_LISTS));

  // GRANT AND ERROR
  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_csr_grant == (csr_ing_pending && !up_acl_valid && !down_acl_hold));

  a_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_csr_error == (up_acl_valid && !down_acl_hold && out_of_range));

  a_grant_or_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_csr_grant && ing_csr_error));

  // COVERAGE
  c_grant :
  cover property (@(posedge clk) disable iff (!rst_n) ing_csr_grant);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) ing_csr_error);

  c_pending_under_key :
  cover property (@(posedge clk) disable iff (!rst_n)
      csr_ing_pending && up_acl_valid && !down_acl_hold);

  c_held_key :
  cover property (@(posedge clk) disable iff (!rst_n) up_acl_valid && down_acl_hold);

  // verilator lint_on SYNCASYNCNET

endmodule

bind jt_acl_ing jt_acl_ing_checker #(
    .NUM_LISTS(NUM_LISTS)
) u_ing_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .down_acl_hold  (down_acl_hold),
    .up_acl_valid   (up_acl_valid),
    .up_acl_list    (up_acl_list),
    .up_acl_src_addr(up_acl_src_addr),
    .up_acl_dst_addr(up_acl_dst_addr),
    .up_acl_src_port(up_acl_src_port),
    .up_acl_dst_port(up_acl_dst_port),
    .up_acl_protocol(up_acl_protocol),
    .up_acl_tag     (up_acl_tag),
    .csr_ing_pending(csr_ing_pending),
    .csr_ing_command(csr_ing_command),
    .ing_slot_s0    (ing_slot_s0),
    .ing_csr_grant  (ing_csr_grant),
    .ing_csr_error  (ing_csr_error)
);
