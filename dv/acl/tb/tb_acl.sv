// Top-level testbench of the ACL lookup.
`timescale 1ns / 1ps

module tb_acl #(
    parameter int NUM_LISTS     = 4,
    parameter int LEVELS        = 2,
    parameter int LEVEL_SIZE    = 16,
    parameter int WAYS          = 4,
    parameter int ROWS          = 8,
    parameter int RULE_IDS      = 64,
    parameter int SPILL_ENTRIES = 4
);

  logic clk = 0;

  always #1.5 clk = ~clk;

  jt_acl_tb_if tb_if (.clk(clk));
  jt_acl_axi_if axi_if (.clk(clk));

  assign axi_if.rst_n = tb_if.rst_n;

  // DEVICE UNDER TEST
  jt_acl_top #(
      .NUM_LISTS    (NUM_LISTS),
      .LEVELS       (LEVELS),
      .LEVEL_SIZE   (LEVEL_SIZE),
      .WAYS         (WAYS),
      .ROWS         (ROWS),
      .RULE_IDS     (RULE_IDS),
      .SPILL_ENTRIES(SPILL_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (tb_if.rst_n),
      .up_acl_valid    (tb_if.up_valid),
      .up_acl_list     (tb_if.up_list),
      .up_acl_src_addr (tb_if.up_src_addr),
      .up_acl_dst_addr (tb_if.up_dst_addr),
      .up_acl_src_port (tb_if.up_src_port),
      .up_acl_dst_port (tb_if.up_dst_port),
      .up_acl_protocol (tb_if.up_protocol),
      .up_acl_tag      (tb_if.up_tag),
      .down_acl_hold   (tb_if.hold),
      .acl_down_valid  (tb_if.down_valid),
      .acl_down_hit    (tb_if.down_hit),
      .acl_down_rule_id(tb_if.down_rule_id),
      .acl_down_result (tb_if.down_result),
      .acl_down_error  (tb_if.down_error),
      .acl_down_tag    (tb_if.down_tag),
      .s_axi_awvalid   (axi_if.awvalid),
      .s_axi_awready   (axi_if.awready),
      .s_axi_awaddr    (axi_if.awaddr),
      .s_axi_awprot    (axi_if.awprot),
      .s_axi_wvalid    (axi_if.wvalid),
      .s_axi_wready    (axi_if.wready),
      .s_axi_wdata     (axi_if.wdata),
      .s_axi_wstrb     (axi_if.wstrb),
      .s_axi_bvalid    (axi_if.bvalid),
      .s_axi_bready    (axi_if.bready),
      .s_axi_bresp     (axi_if.bresp),
      .s_axi_arvalid   (axi_if.arvalid),
      .s_axi_arready   (axi_if.arready),
      .s_axi_araddr    (axi_if.araddr),
      .s_axi_arprot    (axi_if.arprot),
      .s_axi_rvalid    (axi_if.rvalid),
      .s_axi_rready    (axi_if.rready),
      .s_axi_rdata     (axi_if.rdata),
      .s_axi_rresp     (axi_if.rresp)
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
    jt_acl_tb_pkg::tb_build_t build;
    jt_acl_env       env;
    jt_acl_test_base test;
    string           name;
    int              errors;

    // Reset falls before the first clock, so that a random start state is cleared as the
    // asynchronous reset would clear it.
    tb_if.rst_n = 1;
    #0.5;
    tb_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    build.num_lists = NUM_LISTS;
    build.levels = LEVELS;
    build.level_size = LEVEL_SIZE;
    build.ways = WAYS;
    build.rows = ROWS;
    build.rule_ids = RULE_IDS;
    build.spill_entries = SPILL_ENTRIES;
    env = new(tb_if, axi_if, build);
    env.test_name = name;
    env.sb.name = {name, " scoreboard"};
    test = jt_acl_test_create_any(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);

    $display("%s: %0d lists, %0d levels of %0d, %0d ways of %0d rows, %0d rule IDs, %0d spill entries",
             name, NUM_LISTS, LEVELS, LEVEL_SIZE, WAYS, ROWS, RULE_IDS, SPILL_ENTRIES);
    env.start();
    test.run();

    env.report();
    errors = env.errors();
    if (errors == 0) $display("%s: PASSED", name);
    else $error("%s: FAILED with %0d errors", name, errors);
    $finish;
  end

endmodule
