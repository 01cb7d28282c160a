// Top-level testbench of the policer.
`timescale 1ns / 1ps

module tb #(
    parameter int NUM_METERS = 1024,
    parameter int TIME_W     = 32,
    parameter int IDLE_GAP   = 1024
);

  logic clk = 0;

  always #1.5 clk = ~clk;

  jt_tb_if tb_if (.clk(clk));
  jt_axi_if axi_if (.clk(clk));

  // DEVICE UNDER TEST
  jt_top #(
      .NUM_METERS(NUM_METERS),
      .TIME_W    (TIME_W),
      .IDLE_GAP  (IDLE_GAP)
  ) dut (
      .clk            (clk),
      .rst_n          (tb_if.rst_n),
      .up_tcm_valid   (tb_if.valid),
      .up_tcm_index   (tb_if.index),
      .up_tcm_length  (tb_if.length),
      .up_tcm_precolor(tb_if.precolor),
      .up_tcm_tag     (tb_if.tag),
      .down_tcm_hold  (tb_if.hold),
      .tcm_down_valid (tb_if.down_valid),
      .tcm_down_color (tb_if.down_color),
      .tcm_down_drop  (tb_if.down_drop),
      .tcm_down_tag   (tb_if.down_tag),
      .s_axi_awvalid  (axi_if.awvalid),
      .s_axi_awready  (axi_if.awready),
      .s_axi_awaddr   (axi_if.awaddr),
      .s_axi_awprot   (axi_if.awprot),
      .s_axi_wvalid   (axi_if.wvalid),
      .s_axi_wready   (axi_if.wready),
      .s_axi_wdata    (axi_if.wdata),
      .s_axi_wstrb    (axi_if.wstrb),
      .s_axi_bvalid   (axi_if.bvalid),
      .s_axi_bready   (axi_if.bready),
      .s_axi_bresp    (axi_if.bresp),
      .s_axi_arvalid  (axi_if.arvalid),
      .s_axi_arready  (axi_if.arready),
      .s_axi_araddr   (axi_if.araddr),
      .s_axi_arprot   (axi_if.arprot),
      .s_axi_rvalid   (axi_if.rvalid),
      .s_axi_rready   (axi_if.rready),
      .s_axi_rdata    (axi_if.rdata),
      .s_axi_rresp    (axi_if.rresp)
  );

  // HOST WRITE TAP
  assign tb_if.axi_awvalid = axi_if.awvalid;
  assign tb_if.axi_awready = axi_if.awready;
  assign tb_if.axi_awaddr  = axi_if.awaddr;
  assign tb_if.axi_wvalid  = axi_if.wvalid;
  assign tb_if.axi_wready  = axi_if.wready;
  assign tb_if.axi_wdata   = axi_if.wdata;
  assign tb_if.axi_bvalid  = axi_if.bvalid;
  assign tb_if.axi_bready  = axi_if.bready;
  assign tb_if.axi_bresp   = axi_if.bresp;

  // CYCLE WATCHDOG
  longint unsigned watchdog_limit;
  longint unsigned watchdog_count = 0;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 10_000_000;
  end

  always @(posedge clk) begin
    watchdog_count <= watchdog_count + 1;
    if (watchdog_count == watchdog_limit)
      $fatal(1, "watchdog: the test did not finish within %0d cycles", watchdog_limit);
  end

  // TEST SELECTION
  initial begin
    jt_env       env;
    jt_test_base test;
    string       name;
    int          errors;

    // Reset is asserted by a falling edge before the first clock, so that a random start state
    // is cleared as the asynchronous reset would clear it.
    tb_if.rst_n  = 1;
    axi_if.rst_n = 1;
    #0.5;
    tb_if.rst_n  = 0;
    axi_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(tb_if, axi_if, NUM_METERS, TIME_W, IDLE_GAP);
    env.test_name = name;
    test = jt_test_create(name, env);
    if (test == null) test = jt_host_test_create(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);

    $display("%s: meters %0d, time base %0d bits, idle gap %0d", name, NUM_METERS, TIME_W,
             IDLE_GAP);
    env.start();
    test.run();

    env.sb.final_check();
    env.report();
    errors = env.errors();
    if (errors == 0) $display("%s: PASSED", name);
    else $error("%s: FAILED with %0d errors", name, errors);
    $finish;
  end

endmodule
