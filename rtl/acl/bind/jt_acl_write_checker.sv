// Assertions on a kept table's write port across a fall of rst_n.
module jt_acl_write_checker #(
    parameter int SELECTS   = 1,
    parameter int ADDRESS_W = 1,
    parameter int DATA_W    = 1,
    parameter int DECODE_W  = 1,
    parameter bit DECODED   = 1  // the selects are decoded from the home slot
) (
    input logic clk,
    input logic rst_n,

    input logic [  SELECTS-1:0] write_select,
    input logic [ADDRESS_W-1:0] address,
    input logic [   DATA_W-1:0] write_data,
    input logic [ DECODE_W-1:0] decode         // the select's inputs apart from the slot kind
);

  // The linter takes the reset as a clock here and as data in the edge check.
  // verilator lint_off SYNCASYNCNET
  // The decode is unused where the select is a register of its own.
  // verilator lint_off UNUSEDSIGNAL

  // The reset that starts a run finds no write in flight, so only falls after
  // a clock edge out of reset are checked.
  logic                        started = 1'b0;
  int unsigned                 falls = 0;
  int unsigned                 falls_seen = 0;
  logic        [  SELECTS-1:0] select_at_fall;
  logic        [ADDRESS_W-1:0] address_at_fall;
  logic        [   DATA_W-1:0] data_at_fall;
  logic        [ DECODE_W-1:0] decode_at_fall;

  always @(posedge clk) begin
    if (rst_n) started <= 1'b1;
    falls_seen <= falls;
  end

  // The design's registers clear in the NBA region, so the values taken here
  // are the ones of the cycle that the reset cuts short.
  always @(negedge rst_n) begin
    if (started) begin
      falls           <= falls + 1;
      select_at_fall  <= write_select;
      address_at_fall <= address;
      data_at_fall    <= write_data;
      decode_at_fall  <= decode;
    end
  end

  // FROM THE FALL TO THE NEXT EDGE
  a_reset_starts_no_write :
  assert property (@(posedge clk) falls != falls_seen |-> (write_select & ~select_at_fall) == '0)
  else $error("write select rose after reset fell");

  a_reset_keeps_write :
  assert property (@(posedge clk) falls != falls_seen && select_at_fall != '0 |->
      address == address_at_fall && write_data == data_at_fall)
  else $error("write address or data changed after reset fell in a write cycle");

  if (DECODED) begin : g_decode
    a_reset_keeps_decode :
    assert property (@(posedge clk) falls != falls_seen |-> decode == decode_at_fall)
    else $error("write select decode changed after reset fell");
  end

  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on SYNCASYNCNET

endmodule
