// Parameter shell that puts the ACL lookup's layout netlist in place of jt_acl_top in the testbench.
module jt_acl_top
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS     = 256,
    parameter int LEVELS        = 4,
    parameter int LEVEL_SIZE    = 4096,
    parameter int WAYS          = 8,
    parameter int ROWS          = 2048,
    parameter int RULE_IDS      = 8192,
    parameter int SPILL_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // KEY
    input logic               up_acl_valid,
    input logic [ LIST_W-1:0] up_acl_list,
    input logic [ ADDR_W-1:0] up_acl_src_addr,
    input logic [ ADDR_W-1:0] up_acl_dst_addr,
    input logic [ PORT_W-1:0] up_acl_src_port,
    input logic [ PORT_W-1:0] up_acl_dst_port,
    input logic [PROTO_W-1:0] up_acl_protocol,
    input logic [  TAG_W-1:0] up_acl_tag,

    // HOLD
    input logic down_acl_hold,

    // RESULT
    output logic                 acl_down_valid,
    output logic                 acl_down_hit,
    output logic [RULE_ID_W-1:0] acl_down_rule_id,
    output logic [ RESULT_W-1:0] acl_down_result,
    output logic                 acl_down_error,
    output logic [    TAG_W-1:0] acl_down_tag,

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
  localparam int NETLIST_NUM_LISTS = `JT_NETLIST_NUM_LISTS;
  localparam int NETLIST_LEVELS = `JT_NETLIST_LEVELS;
  localparam int NETLIST_LEVEL_SIZE = `JT_NETLIST_LEVEL_SIZE;
  localparam int NETLIST_WAYS = `JT_NETLIST_WAYS;
  localparam int NETLIST_ROWS = `JT_NETLIST_ROWS;
  localparam int NETLIST_RULE_IDS = `JT_NETLIST_RULE_IDS;
  localparam int NETLIST_SPILL_ENTRIES = `JT_NETLIST_SPILL_ENTRIES;

  initial begin
    if (NUM_LISTS != NETLIST_NUM_LISTS || LEVELS != NETLIST_LEVELS ||
        LEVEL_SIZE != NETLIST_LEVEL_SIZE || WAYS != NETLIST_WAYS || ROWS != NETLIST_ROWS ||
        RULE_IDS != NETLIST_RULE_IDS || SPILL_ENTRIES != NETLIST_SPILL_ENTRIES)
      $fatal(
          1,
          "netlist shell: the netlist was built with %0d lists, %0d levels of %0d, %0d ways of %0d rows, %0d rule IDs, %0d spill entries",
          NETLIST_NUM_LISTS,
          NETLIST_LEVELS,
          NETLIST_LEVEL_SIZE,
          NETLIST_WAYS,
          NETLIST_ROWS,
          NETLIST_RULE_IDS,
          NETLIST_SPILL_ENTRIES
      );
  end

  // NETLIST
  jt_acl_top_netlist u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .up_acl_valid    (up_acl_valid),
      .up_acl_list     (up_acl_list),
      .up_acl_src_addr (up_acl_src_addr),
      .up_acl_dst_addr (up_acl_dst_addr),
      .up_acl_src_port (up_acl_src_port),
      .up_acl_dst_port (up_acl_dst_port),
      .up_acl_protocol (up_acl_protocol),
      .up_acl_tag      (up_acl_tag),
      .down_acl_hold   (down_acl_hold),
      .acl_down_valid  (acl_down_valid),
      .acl_down_hit    (acl_down_hit),
      .acl_down_rule_id(acl_down_rule_id),
      .acl_down_result (acl_down_result),
      .acl_down_error  (acl_down_error),
      .acl_down_tag    (acl_down_tag),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awprot    (s_axi_awprot),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arprot    (s_axi_arprot),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp)
  );

  // CONTROL OUTPUTS AFTER RESET
  localparam int REPORTED_EDGES = 10;

  logic [5:0] control_outputs;
  logic reset_released = 1'b0;
  longint unsigned known_edges = 0;
  longint unsigned unknown_edges = 0;

  assign control_outputs = {
    acl_down_valid, s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid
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

  // FIRST RESULT AFTER RESET
  // Every list is disabled after reset, so the first result carries the global default. The
  // scoreboard compares its value, and the shell requires every bit of it known.
  logic first_result_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) first_result_seen <= 1'b0;
    else if (acl_down_valid === 1'b1 && !first_result_seen) begin
      first_result_seen <= 1'b1;
      if ($isunknown({acl_down_hit, acl_down_rule_id, acl_down_result, acl_down_error, acl_down_tag}))
        $error(
            "netlist shell: first result after reset hit %b, rule ID %h, result %h, error %b, tag %h",
            acl_down_hit,
            acl_down_rule_id,
            acl_down_result,
            acl_down_error,
            acl_down_tag
        );
    end
  end

  final begin
    if (known_edges == 0) $error("netlist shell: no clock edge after reset was checked");
    if (!first_result_seen) $error("netlist shell: no result after reset");
    $display("netlist shell: control outputs known on %0d edges and unknown on %0d after reset",
             known_edges, unknown_edges);
  end

endmodule
