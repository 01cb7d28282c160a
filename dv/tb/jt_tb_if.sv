// Descriptor and verdict port signals of the policer as the testbench sees them.
interface jt_tb_if (
    input logic clk
);

  logic        rst_n;

  // DESCRIPTOR
  logic        valid;
  logic [14:0] index;
  logic [13:0] length;
  logic [ 1:0] precolor;
  logic [15:0] tag;

  // VERDICT
  logic        hold;
  logic        down_valid;
  logic [ 1:0] down_color;
  logic        down_drop;
  logic [15:0] down_tag;

  // HOST WRITE TAP
  logic        axi_awvalid;
  logic        axi_awready;
  logic [11:0] axi_awaddr;
  logic        axi_wvalid;
  logic        axi_wready;
  logic [31:0] axi_wdata;
  logic        axi_bvalid;
  logic        axi_bready;
  logic [ 1:0] axi_bresp;

  // Inputs are driven at the falling edge, and everything is sampled just before the rising edge.
  clocking monitor_cb @(posedge clk);
    default input #1step;
    input rst_n, valid, index, length, precolor, tag, hold;
    input down_valid, down_color, down_drop, down_tag;
    input axi_awvalid, axi_awready, axi_awaddr, axi_wvalid, axi_wready, axi_wdata;
    input axi_bvalid, axi_bready, axi_bresp;
  endclocking

endinterface
