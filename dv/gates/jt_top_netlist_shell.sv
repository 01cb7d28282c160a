// Parameter shell that puts the 1,024-meter netlist in place of jt_top in the testbench.
module jt_top
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768,
    parameter int TIME_W     = 32,
    parameter int IDLE_GAP   = 1024
) (
    input logic clk,
    input logic rst_n,

    // DESCRIPTOR
    input logic                up_tcm_valid,
    input logic [ INDEX_W-1:0] up_tcm_index,
    input logic [LENGTH_W-1:0] up_tcm_length,
    input logic [ COLOR_W-1:0] up_tcm_precolor,
    input logic [   TAG_W-1:0] up_tcm_tag,

    // VERDICT
    input  logic               down_tcm_hold,
    output logic               tcm_down_valid,
    output logic [COLOR_W-1:0] tcm_down_color,
    output logic               tcm_down_drop,
    output logic [  TAG_W-1:0] tcm_down_tag,

    // HOST
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [             2:0] s_axi_awprot,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [             1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [             2:0] s_axi_arprot,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp
);

  localparam int NETLIST_NUM_METERS = 1024;
  localparam int NETLIST_TIME_W = 32;
  localparam int NETLIST_IDLE_GAP = 1024;

  initial begin
    if (NUM_METERS != NETLIST_NUM_METERS || TIME_W != NETLIST_TIME_W ||
        IDLE_GAP != NETLIST_IDLE_GAP)
      $fatal(
          1,
          "netlist shell: the netlist was built with %0d meters, time base %0d, idle gap %0d",
          NETLIST_NUM_METERS,
          NETLIST_TIME_W,
          NETLIST_IDLE_GAP
      );
  end

  // NETLIST
  jt_top_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .up_tcm_valid   (up_tcm_valid),
      .up_tcm_index   (up_tcm_index),
      .up_tcm_length  (up_tcm_length),
      .up_tcm_precolor(up_tcm_precolor),
      .up_tcm_tag     (up_tcm_tag),
      .down_tcm_hold  (down_tcm_hold),
      .tcm_down_valid (tcm_down_valid),
      .tcm_down_color (tcm_down_color),
      .tcm_down_drop  (tcm_down_drop),
      .tcm_down_tag   (tcm_down_tag),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp)
  );

  // CONTROL OUTPUTS AFTER RESET
  localparam int REPORTED_EDGES = 10;

  logic [5:0] control_outputs;
  logic reset_released = 1'b0;
  longint unsigned known_edges = 0;
  longint unsigned unknown_edges = 0;

  assign control_outputs = {
    tcm_down_valid, s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid
  };

  always @(posedge clk) begin
    if (rst_n === 1'b1) reset_released <= 1'b1;
    if (rst_n === 1'b1 || reset_released) begin
      if ($isunknown(control_outputs)) begin
        unknown_edges++;
        $error(
            "netlist shell: control outputs %b (valid, awready, wready, bvalid, arready, rvalid)",
            control_outputs);
        if (unknown_edges == REPORTED_EDGES)
          $fatal(
              1,
              "netlist shell: stopped after %0d edges with unknown control outputs",
              REPORTED_EDGES
          );
      end else begin
        known_edges++;
      end
    end
  end

  final begin
    if (known_edges == 0) $error("netlist shell: no clock edge after reset was checked");
    $display("netlist shell: control outputs known on %0d edges and unknown on %0d after reset",
             known_edges, unknown_edges);
  end

endmodule
