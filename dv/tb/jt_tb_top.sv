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

  // BACKDOOR
  // A request is served by the processes below, which alone may name the design hierarchy. The
  // 1,024-meter build keeps counter rows in 16 banks of four 64-bit macros, the small build in
  // flops that only a force can reach.
  int           backdoor_meter;
  logic [255:0] backdoor_row;
  bit           backdoor_written;
  logic [ 31:0] backdoor_error_count;
  event         backdoor_row_request;
  event         backdoor_error_request;
  event         backdoor_error_done;

  // The gate-level build has no design hierarchy, so it serves no request.
`ifndef JT_NETLIST
  if (NUM_METERS == 1024) begin : g_row_backdoor
    for (genvar bank = 0; bank < 16; bank++) begin : g_bank
      for (genvar column = 0; column < 4; column++) begin : g_column
        always @(backdoor_row_request) begin
          if (backdoor_meter[9:6] == bank) begin
            dut.u_mem.u_count_ram.g_macros.g_bank[bank].g_column[column].u_macro.memory[
                backdoor_meter[5:0]] <= backdoor_row[64*column+:64];
            backdoor_written = 1;
          end
        end
      end
    end
  end else if (NUM_METERS == 16) begin : g_row_backdoor
    for (genvar meter = 0; meter < 16; meter++) begin : g_meter
      always @(backdoor_row_request) begin
        if (backdoor_meter == meter) begin
          force dut.u_mem.u_count_ram.g_flops.memory[meter] = backdoor_row[215:0];
          backdoor_written = 1;
          @(negedge clk);
          release dut.u_mem.u_count_ram.g_flops.memory[meter];
        end
      end
    end
  end

  // The bound checker keeps its own copy of every counter row, which takes the same row.
  // The force spans exactly one rising edge, from one falling edge to the next.
  always @(backdoor_row_request) begin
    @(negedge clk);
    force dut.u_formal_props_checker.count_load = 1'b1;
    force dut.u_formal_props_checker.count_load_meter = jt_pkg::INDEX_W'(backdoor_meter);
    force dut.u_formal_props_checker.count_load_row = jt_pkg::count_row_t'(backdoor_row[215:0]);
    @(negedge clk);
    release dut.u_formal_props_checker.count_load;
    release dut.u_formal_props_checker.count_load_meter;
    release dut.u_formal_props_checker.count_load_row;
  end

  // The count is forced for one clock. The step assertion would see the jump, so its attempts
  // are killed until the forced value is its own past.
  always @(backdoor_error_request) begin
    $assertkill(0, dut.u_csr.u_csr_checker.a_error_step);
    force dut.u_csr.error_count = backdoor_error_count;
    @(posedge clk);
    @(negedge clk);
    release dut.u_csr.error_count;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut.u_csr.u_csr_checker.a_error_step);
    ->backdoor_error_done;
  end
`endif

  class jt_tb_backdoor extends jt_backdoor;
    task write_count_row(int meter, bit [215:0] row, output bit written);
      backdoor_meter = meter;
      backdoor_row = 256'(row);
      backdoor_written = 0;
      ->backdoor_row_request;
      repeat (3) @(negedge clk);
      written = backdoor_written;
    endtask

    task force_error_count(bit [31:0] value);
      backdoor_error_count = value;
      ->backdoor_error_request;
      @(backdoor_error_done);
    endtask
  endclass

  // TEST SELECTION
  initial begin
    jt_env         env;
    jt_test_base   test;
    jt_tb_backdoor backdoor;
    string         name;
    int            errors;

    // Reset is asserted by a falling edge before the first clock, so that a random start state
    // is cleared as the asynchronous reset would clear it.
    tb_if.rst_n  = 1;
    axi_if.rst_n = 1;
    #0.5;
    tb_if.rst_n  = 0;
    axi_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    env = new(tb_if, axi_if, NUM_METERS, TIME_W, IDLE_GAP);
    backdoor = new();
    jt_backdoor::handle = backdoor;
    env.test_name = name;
    test = jt_test_create(name, env);
    if (test == null) test = jt_host_test_create(name, env);
    if (test == null) test = jt_soak_test_create(name, env);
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
