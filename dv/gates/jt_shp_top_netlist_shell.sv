// Parameter shell that puts the shaper's layout netlist in place of jt_shp_top in the testbench.
module jt_shp_top
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int CAL_SLOTS  = 4096
) (
    input logic clk,
    input logic rst_n,

    // HEAD
    input logic                qm_shp_head_valid,
    input logic [ QUEUE_W-1:0] qm_shp_head_queue,
    input logic [LENGTH_W-1:0] qm_shp_head_length,

    // DEQUEUE
    output logic                shp_qm_deq_valid,
    output logic [ QUEUE_W-1:0] shp_qm_deq_queue,
    output logic [LENGTH_W-1:0] shp_qm_deq_length,

    // PAUSE
    input logic port_shp_pause,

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

  // The gate-level recipe defines the netlist's build size.
  localparam int NETLIST_NUM_QUEUES = `JT_NETLIST_NUM_QUEUES;
  localparam int NETLIST_CAL_SLOTS = `JT_NETLIST_CAL_SLOTS;

  initial begin
    if (NUM_QUEUES != NETLIST_NUM_QUEUES || CAL_SLOTS != NETLIST_CAL_SLOTS)
      $fatal(
          1,
          "netlist shell: the netlist was built with %0d queues and %0d calendar slots",
          NETLIST_NUM_QUEUES,
          NETLIST_CAL_SLOTS
      );
  end

  // NETLIST
  jt_shp_top_netlist u_netlist (
      .clk               (clk),
      .rst_n             (rst_n),
      .qm_shp_head_valid (qm_shp_head_valid),
      .qm_shp_head_queue (qm_shp_head_queue),
      .qm_shp_head_length(qm_shp_head_length),
      .shp_qm_deq_valid  (shp_qm_deq_valid),
      .shp_qm_deq_queue  (shp_qm_deq_queue),
      .shp_qm_deq_length (shp_qm_deq_length),
      .port_shp_pause    (port_shp_pause),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp)
  );

  // CONTROL OUTPUTS AFTER RESET
  localparam int REPORTED_EDGES = 10;

  logic [5:0] control_outputs;
  logic reset_released = 1'b0;
  longint unsigned known_edges = 0;
  longint unsigned unknown_edges = 0;

  assign control_outputs = {
    shp_qm_deq_valid, s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid
  };

  always @(posedge clk) begin
    if (rst_n === 1'b1) reset_released <= 1'b1;
    if (rst_n === 1'b1 || reset_released) begin
      if ($isunknown(control_outputs)) begin
        unknown_edges++;
        $error(
            "netlist shell: control outputs %b (deq_valid, awready, wready, bvalid, arready, rvalid)",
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
