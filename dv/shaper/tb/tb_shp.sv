// Top-level testbench of the egress shaper.
`timescale 1ns / 1ps

module tb_shp #(
    parameter int NUM_QUEUES = 64,
    parameter int CAL_SLOTS  = 64
);

  logic clk = 0;

  always #1.5 clk = ~clk;

  jt_shp_tb_if tb_if (.clk(clk));
  jt_shp_axi_if axi_if (.clk(clk));

  assign axi_if.rst_n = tb_if.rst_n;

  // DEVICE UNDER TEST
  jt_shp_top #(
      .NUM_QUEUES(NUM_QUEUES),
      .CAL_SLOTS (CAL_SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (tb_if.rst_n),
      .qm_shp_head_valid (tb_if.head_valid),
      .qm_shp_head_queue (tb_if.head_queue),
      .qm_shp_head_length(tb_if.head_length),
      .shp_qm_deq_valid  (tb_if.deq_valid),
      .shp_qm_deq_queue  (tb_if.deq_queue),
      .shp_qm_deq_length (tb_if.deq_length),
      .port_shp_pause    (tb_if.pause),
      .s_axi_awvalid     (axi_if.awvalid),
      .s_axi_awready     (axi_if.awready),
      .s_axi_awaddr      (axi_if.awaddr),
      .s_axi_awprot      (axi_if.awprot),
      .s_axi_wvalid      (axi_if.wvalid),
      .s_axi_wready      (axi_if.wready),
      .s_axi_wdata       (axi_if.wdata),
      .s_axi_wstrb       (axi_if.wstrb),
      .s_axi_bvalid      (axi_if.bvalid),
      .s_axi_bready      (axi_if.bready),
      .s_axi_bresp       (axi_if.bresp),
      .s_axi_arvalid     (axi_if.arvalid),
      .s_axi_arready     (axi_if.arready),
      .s_axi_araddr      (axi_if.araddr),
      .s_axi_arprot      (axi_if.arprot),
      .s_axi_rvalid      (axi_if.rvalid),
      .s_axi_rready      (axi_if.rready),
      .s_axi_rdata       (axi_if.rdata),
      .s_axi_rresp       (axi_if.rresp)
  );

  // CYCLE WATCHDOG
  longint unsigned watchdog_limit;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 2_000_000;
  end

  always @(posedge clk) begin
    if (tb_if.cycle == watchdog_limit)
      $fatal(1, "watchdog: the test did not finish within %0d cycles", watchdog_limit);
  end

  // TEST SELECTION
  initial begin
    jt_shp_env       env;
    jt_shp_test_base test;
    string           name;
    int              errors;

    // Reset falls before the first clock, so that a random start state is cleared as the
    // asynchronous reset would clear it.
    tb_if.rst_n = 1;
    #0.5;
    tb_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(tb_if, axi_if, NUM_QUEUES, CAL_SLOTS);
    env.test_name = name;
    env.sb.name = {name, " scoreboard"};
    test = jt_shp_test_create_any(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);

    $display("%s: %0d queues, %0d calendar slots", name, NUM_QUEUES, CAL_SLOTS);
    env.start();
    test.run();

    env.report();
    errors = env.errors();
    if (errors == 0) $display("%s: PASSED", name);
    else $error("%s: FAILED with %0d errors", name, errors);
    $finish;
  end

endmodule
