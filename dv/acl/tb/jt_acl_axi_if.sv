// AXI4-Lite host port of the ACL lookup and its protocol checks.
interface jt_acl_axi_if (
    input logic clk
);

  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // FIRST CYCLE AFTER RESET
  bit released = 0;

  always @(posedge clk) released <= (rst_n === 1'b1);

  // REQUESTS HELD BY THE SLAVE
  // Set at the edge that takes a request, cleared at the edge that takes its response.
  bit aw_held;
  bit w_held;
  bit ar_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
      end
      if (awvalid && awready) aw_held <= 1'b1;
      if (wvalid && wready) w_held <= 1'b1;
      if (rvalid && rready) ar_held <= 1'b0;
      if (arvalid && arready) ar_held <= 1'b1;
    end
  end

  // KNOWN VALUES
  a_slave_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ));
  a_bresp_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) bvalid |-> !$isunknown(bresp));
  // READ0 to READ7 may return unknown data for an entry never written, so the monitor checks
  // the data of each register instead.
  a_rresp_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rvalid |-> !$isunknown(rresp));

  // QUIET IN RESET
  // Checked from the second edge of a reset, because a reset held from time zero has no falling
  // edge to clear the outputs before the first one.
  a_reset_quiet :
  assert property (@(posedge clk) (rst_n === 1'b0 && $past(
      rst_n === 1'b0
  )) |-> !(awready || wready || bvalid || arready || rvalid));

  // READY RULE
  a_ready_first_cycle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !released |-> !(awready || wready || arready));
  a_awready_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) released |-> awready == !aw_held);
  a_wready_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) released |-> wready == !w_held);
  a_arready_free :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) released |-> arready == !ar_held);

  // LEGAL RESPONSES
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    bvalid |-> (bresp == 2'b00 || bresp == 2'b10));
  a_rresp_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    rvalid |-> (rresp == 2'b00 || rresp == 2'b10));

  // RESPONSE ONLY AFTER BOTH HALVES OF A REQUEST
  a_b_after_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) bvalid |-> aw_held && w_held);
  a_r_after_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rvalid |-> ar_held);

  // HELD UNTIL TAKEN
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    rvalid && !rready |=> rvalid && $stable(
      {rresp, rdata}
  ));

  // MASTER SIDE
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

endinterface
