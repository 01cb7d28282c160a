// ACL key intake: S0 register, list range check and the command grant.
module jt_acl_ing
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic down_acl_hold,

    // KEY
    input logic               up_acl_valid,
    input logic [ LIST_W-1:0] up_acl_list,
    input logic [ ADDR_W-1:0] up_acl_src_addr,
    input logic [ ADDR_W-1:0] up_acl_dst_addr,
    input logic [ PORT_W-1:0] up_acl_src_port,
    input logic [ PORT_W-1:0] up_acl_dst_port,
    input logic [PROTO_W-1:0] up_acl_protocol,
    input logic [  TAG_W-1:0] up_acl_tag,

    // COMMAND
    input logic     csr_ing_pending,
    input command_t csr_ing_command,

    output slot_t ing_slot_s0,
    output logic  ing_csr_grant,
    output logic  ing_csr_error
);

  localparam int LIST_INDEX_W = $clog2(NUM_LISTS);

  logic                          take;
  logic                          list_error;
  slot_t                         slot_next;
  logic     [SLOT_W-1:COMMAND_W] control_s0;  // the fields above the command
  command_t                      command_s0;

  // RANGE CHECK
  // The list count is a power of two, so a list is in range when the bits
  // above its index are zero.
  if (LIST_INDEX_W < LIST_W) begin : g_range
    assign list_error = up_acl_list[LIST_W-1:LIST_INDEX_W] != '0;
  end else begin : g_full_range
    assign list_error = 1'b0;
  end

  // SLOT CHOICE
  assign take = up_acl_valid && !down_acl_hold;
  assign ing_csr_grant = !up_acl_valid && !down_acl_hold && csr_ing_pending;
  assign ing_csr_error = take && list_error;

  always_comb begin
    slot_next = '0;
    if (up_acl_valid) begin
      slot_next.kind         = SLOT_LOOKUP;
      slot_next.list         = up_acl_list;
      slot_next.key.src_addr = up_acl_src_addr;
      slot_next.key.dst_addr = up_acl_dst_addr;
      slot_next.key.src_port = up_acl_src_port;
      slot_next.key.dst_port = up_acl_dst_port;
      slot_next.key.protocol = up_acl_protocol;
      slot_next.tag          = up_acl_tag;
      slot_next.list_error   = list_error;
    end else if (csr_ing_pending) begin
      slot_next.kind    = SLOT_COMMAND;
      slot_next.command = csr_ing_command;
    end
  end

  // S0
  // The command has no reset, because it gives the root its write address
  // and, with the slot kind, its write enable. A reset then changes only the
  // kind, so the enable can fall but never rise, and the address holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_s0 <= '0;
    end else if (!down_acl_hold) begin
      control_s0 <= slot_next[SLOT_W-1:COMMAND_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!down_acl_hold) begin
      command_s0 <= slot_next.command;
    end
  end

  assign ing_slot_s0 = {control_s0, command_s0};

endmodule
