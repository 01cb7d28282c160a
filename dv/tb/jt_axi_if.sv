// AXI4-Lite host port signals and their protocol checks.
interface jt_axi_if #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic clk
);

  logic rst_n;  // driven by the testbench top with the DUT reset

  // WRITE CHANNELS
  logic awvalid;
  logic awready;
  logic [ADDR_W-1:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;

  // READ CHANNELS
  logic arvalid;
  logic arready;
  logic [ADDR_W-1:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;

  // CYCLE COUNT
  // A cycle is labelled by the count it holds, so a value seen just after an edge names the
  // cycle that edge closed.
  longint unsigned cycle = 0;
  longint unsigned release_cycle = 0;  // last cycle of reset whose closing edge sees rst_n high
  bit released = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) released <= 1'b0;
    else if (!released) begin
      released <= 1'b1;
      release_cycle <= cycle;
    end
  end

  // OUTSTANDING TRANSFERS
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (wvalid && wready) w_count <= w_count + 1;
      if (bvalid && bready) b_count <= b_count + 1;
      if (arvalid && arready) ar_count <= ar_count + 1;
      if (rvalid && rready) r_count <= r_count + 1;
    end
  end

  // RESET CONNECTION
  // An undriven reset would switch every check below off, so it is an error.
  initial begin
    repeat (2) @(posedge clk);
    if ($isunknown(rst_n)) $error("jt_axi_if: rst_n is not driven");
  end

  // KNOWN VALUES OUT OF RESET
  a_slave_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ));
  a_bresp_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) bvalid |-> !$isunknown(bresp));
  a_rdata_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rvalid |-> !$isunknown(
      {rresp, rdata}
  ));

  a_master_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {awvalid, wvalid, bready, arvalid, rready}
  ));

  // QUIET IN RESET
  // Checked from the second edge of a reset, since a reset held from time zero has no falling
  // edge to clear the outputs before the first one.
  a_reset_quiet :
  assert property (@(posedge clk) (rst_n === 1'b0 && $past(
      rst_n === 1'b0
  )) |-> !(awready || wready || bvalid || arready || rvalid));

  // READIES
  // Low in the first cycle after reset, then high exactly while the channel holds no request
  a_ready_first_cycle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    !released |-> !(awready || wready || arready));
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    released |-> awready == (aw_count == b_count) && wready == (w_count == b_count) &&
      arready == (ar_count == r_count));

  // LEGAL RESPONSES
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) bvalid |-> (bresp == 2'b00 || bresp == 2'b10));
  a_rresp_legal :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rvalid |-> (rresp == 2'b00 || rresp == 2'b10));

  // RESPONSE ONLY AFTER REQUEST
  a_b_after_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    bvalid |-> (aw_count > b_count && w_count > b_count));
  a_r_after_request :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rvalid |-> ar_count > r_count);

  // ONE WRITE AND ONE READ AT A TIME
  // A request may be taken in the cycle the previous response is taken, never earlier.
  a_one_write_address :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    awvalid && awready |-> aw_count <= b_count + (bvalid && bready));
  a_one_write_data :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    wvalid && wready |-> w_count <= b_count + (bvalid && bready));
  a_one_read :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
    arvalid && arready |-> ar_count <= r_count + (rvalid && rready));

  // EVERY REQUEST ANSWERED
  // The specification gives no response latency, so the bound only catches a lost response.
  localparam int unsigned RESPONSE_LIMIT = 1024;
  int unsigned write_wait;
  int unsigned read_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_wait <= 0;
      read_wait  <= 0;
    end else begin
      write_wait <= (aw_count > b_count && w_count > b_count && !bvalid) ? write_wait + 1 : 0;
      read_wait  <= (ar_count > r_count && !rvalid) ? read_wait + 1 : 0;
    end
  end

  a_write_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) write_wait < RESPONSE_LIMIT);
  a_read_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read_wait < RESPONSE_LIMIT);

  // RESPONSES HELD UNTIL TAKEN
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

  // MASTER REQUESTS HELD UNTIL TAKEN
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
