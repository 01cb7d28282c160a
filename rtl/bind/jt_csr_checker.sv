// Assertions on the host port, the slot handshake and the command sequencer.
module jt_csr_checker
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768,
    parameter int TIME_W     = 32
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    // AXI4-LITE SLAVE
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_wready,
    input logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [             1:0] s_axi_bresp,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready,
    input logic [  AXI_DATA_W-1:0] s_axi_rdata,
    input logic [             1:0] s_axi_rresp,

    // PIPELINE SIDE
    input logic                   ing_csr_host_grant,
    input logic                   ing_csr_out_of_range,
    input logic                   ing_csr_drained,
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t                dec_csr_result_r9,     // op kind, meter and stamp only
    /* verilator lint_on UNUSEDSIGNAL */
    input profile_t               dec_csr_profile_r9,
    input logic                   cnt_csr_valid,
    input logic                   mem_csr_init_busy,
    input logic                   csr_ing_enable,
    input logic     [STAMP_W-1:0] csr_time,
    input logic                   csr_ing_grant_stop,
    input logic                   csr_ing_host_request,
    input host_op_e               csr_ing_host_op,
    input logic     [INDEX_W-1:0] csr_ing_host_meter,
    input logic                   csr_ing_host_flag,
    input logic                   csr_mem_init_start,
    input profile_t               csr_new_profile,
    input profile_t               csr_acc_old_profile,

    // INTERNAL
    input logic                  cmd_busy,
    input logic                  init_busy,
    input logic [           3:0] command_opcode,
    input logic [          15:0] command_meter,
    input logic [   STAMP_W-1:0] command_time,
    input logic                  time_load,
    input logic                  write_error_count,
    input logic [AXI_DATA_W-1:0] error_count
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [3:0] OPCODE_SNAPSHOT = 4'd1;
  localparam logic [3:0] OPCODE_COMMIT = 4'd2;
  localparam logic [3:0] OPCODE_COMMIT_INIT = 4'd3;
  localparam logic [3:0] OPCODE_COUNT_READ = 4'd4;
  localparam logic [3:0] OPCODE_COUNT_READ_CLEAR = 4'd5;
  localparam logic [3:0] OPCODE_INIT = 4'd6;

  localparam logic [STAMP_W-1:0] TIME_MASK = STAMP_W'((64'd1 << TIME_W) - 1);

  // OUTSTANDING TRANSFERS
  logic [1:0] write_addresses;
  logic [1:0] write_datas;
  logic [1:0] reads;
  logic       aw_done;
  logic       w_done;
  logic       b_done;
  logic       ar_done;
  logic       r_done;

  assign aw_done = s_axi_awvalid && s_axi_awready;
  assign w_done  = s_axi_wvalid && s_axi_wready;
  assign b_done  = s_axi_bvalid && s_axi_bready;
  assign ar_done = s_axi_arvalid && s_axi_arready;
  assign r_done  = s_axi_rvalid && s_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addresses <= '0;
      write_datas <= '0;
      reads <= '0;
    end else begin
      write_addresses <= write_addresses + 2'(aw_done) - 2'(b_done);
      write_datas <= write_datas + 2'(w_done) - 2'(b_done);
      reads <= reads + 2'(ar_done) - 2'(r_done);
    end
  end

  // COMMAND PROGRESS
  logic               command_is_commit;
  logic [        1:0] grants;
  logic [STAMP_W-1:0] grant_stamp;
  logic               snapshot_leaving;
  logic               commit_snapshot_seen;

  assign command_is_commit = command_opcode inside {OPCODE_COMMIT, OPCODE_COMMIT_INIT};
  assign snapshot_leaving  = !hold && dec_csr_result_r9.op.kind == OP_SNAPSHOT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants <= '0;
      grant_stamp <= '0;
      commit_snapshot_seen <= 1'b0;
    end else begin
      if (!cmd_busy) grants <= '0;
      else if (ing_csr_host_grant && grants != '1) grants <= grants + 1'b1;
      if (ing_csr_host_grant) grant_stamp <= csr_time;
      if (!cmd_busy) commit_snapshot_seen <= 1'b0;
      else if (command_is_commit && snapshot_leaving) commit_snapshot_seen <= 1'b1;
    end
  end

  // RESET
  // Checked without the usual disable, because it covers the reset itself.
  /* verilator lint_off SYNCASYNCNET */
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  /* verilator lint_on SYNCASYNCNET */

  // READIES
  // Every ready is low in the first cycle after reset and high in the second.
  // From then on it is high exactly while its channel holds no request.
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready ##1
      s_axi_awready && s_axi_wready && s_axi_arready);
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |->
      s_axi_awready == (write_addresses == 2'd0) && s_axi_wready == (write_datas == 2'd0) &&
      s_axi_arready == (reads == 2'd0));

  // MASTER RULES
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ));

  // SLAVE RULES
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ));
  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> s_axi_bresp inside {RESP_OKAY, RESP_SLVERR});
  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> s_axi_rresp inside {RESP_OKAY, RESP_SLVERR});
  a_r_slverr_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && s_axi_rresp == RESP_SLVERR |-> s_axi_rdata == '0);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_addresses <= 2'd1 && write_datas <= 2'd1);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 2'd1);
  a_b_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> write_addresses == 2'd1 && write_datas == 2'd1);
  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> reads == 2'd1);

  // SLOT HANDSHAKE
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_host_request && !ing_csr_host_grant |=>
      csr_ing_host_request && $stable(
      csr_ing_host_op
  ) && $stable(
      csr_ing_host_meter
  ) && $stable(
      csr_ing_host_flag
  ));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ing_csr_host_grant |-> csr_ing_host_request);
  a_request_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ing_host_request |-> cmd_busy);
  a_request_meter :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_host_request |-> 16'(csr_ing_host_meter) == command_meter &&
      command_meter < 16'(NUM_METERS));
  a_request_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_host_request |->
      (command_opcode == OPCODE_SNAPSHOT ? csr_ing_host_op == HOST_SNAPSHOT :
       command_is_commit ? csr_ing_host_op == (grants == 2'd0 ? HOST_SNAPSHOT : HOST_COMMIT) :
       command_opcode inside {OPCODE_COUNT_READ, OPCODE_COUNT_READ_CLEAR} &&
       csr_ing_host_op == HOST_COUNT));
  a_request_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_host_request && csr_ing_host_op != HOST_SNAPSHOT |->
      csr_ing_host_flag == (command_opcode inside {OPCODE_COMMIT_INIT, OPCODE_COUNT_READ_CLEAR}));

  // COMMAND RESULTS
  a_result_meter :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_busy && !hold && dec_csr_result_r9.op.kind inside {OP_SNAPSHOT, OP_COMMIT} |->
      16'(dec_csr_result_r9.op.meter) == command_meter &&
      dec_csr_result_r9.op.stamp == grant_stamp);
  a_commit_profile :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_busy && !hold && dec_csr_result_r9.op.kind == OP_COMMIT |->
      dec_csr_profile_r9 == csr_new_profile);
  a_snapshot_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_busy
  ) && command_opcode == OPCODE_SNAPSHOT |-> grants == 2'd1 && $past(
      !hold && dec_csr_result_r9.op.kind == OP_SNAPSHOT
  ));
  a_commit_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_busy
  ) && command_is_commit |-> grants == 2'd2 && $past(
      !hold && dec_csr_result_r9.op.kind == OP_COMMIT
  ));
  a_count_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_busy
  ) && command_opcode inside {OPCODE_COUNT_READ, OPCODE_COUNT_READ_CLEAR} |-> grants == 2'd1 &&
      $past(
      cnt_csr_valid
  ));
  a_init_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_busy
  ) && command_opcode == OPCODE_INIT |-> grants == 2'd0 && $past(
      mem_csr_init_busy, 2
  ) && !$past(
      mem_csr_init_busy
  ));
  a_command_time :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_busy
  ) && command_opcode != OPCODE_INIT |-> command_time == grant_stamp);

  // COMMIT PROFILES
  a_new_profile_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy && $past(
      cmd_busy
  ) && command_is_commit |-> $stable(
      csr_new_profile
  ));
  a_old_profile_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_busy && command_is_commit && snapshot_leaving && !commit_snapshot_seen |=>
      csr_acc_old_profile == $past(
      dec_csr_profile_r9
  ));
  a_old_profile_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_busy && command_is_commit && commit_snapshot_seen && $past(
      commit_snapshot_seen
  ) |-> $stable(
      csr_acc_old_profile
  ));
  a_commit_after_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ing_host_request && csr_ing_host_op == HOST_COMMIT |-> commit_snapshot_seen);

  // INIT
  a_init_start_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_mem_init_start |->
      !csr_ing_enable && ing_csr_drained && csr_ing_grant_stop && $past(
      csr_ing_grant_stop
  ) && cmd_busy && command_opcode == OPCODE_INIT);
  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_mem_init_start |=> !csr_mem_init_start);
  a_init_start_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_mem_init_start |-> ##[0:2] mem_csr_init_busy);
  a_stop_while_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_busy || mem_csr_init_busy |-> csr_ing_grant_stop);
  a_no_grant_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ing_grant_stop |-> !ing_csr_host_grant);
  a_enable_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(csr_ing_enable) |-> !$past(init_busy));

  // TIME BASE AND ERROR COUNT
  a_time_width :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_time & ~TIME_MASK) == '0);
  a_time_advances :
  assert property (@(posedge clk) disable iff (!rst_n) !time_load |=> csr_time == ($past(
      csr_time
  ) + 1'b1 & TIME_MASK));
  a_time_load_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) time_load |-> !csr_ing_enable);
  a_error_step :
  assert property (@(posedge clk) disable iff (!rst_n) !write_error_count |=> error_count == $past(
      error_count
  ) + AXI_DATA_W'($past(
      ing_csr_out_of_range
  ) && $past(
      error_count
  ) != '1));
  a_error_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_error_count |=> error_count == AXI_DATA_W'($past(
      ing_csr_out_of_range
  )));
  a_error_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_count == '1 |=> error_count == ($past(
      write_error_count
  ) ? AXI_DATA_W'($past(
      ing_csr_out_of_range
  )) : '1));

endmodule

bind jt_csr jt_csr_checker #(
    .NUM_METERS(NUM_METERS),
    .TIME_W    (TIME_W)
) u_csr_checker (.*);
