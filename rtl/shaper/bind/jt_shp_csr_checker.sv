// Assertions on the shaper host port, its counts and the command handshake.
module jt_shp_csr_checker
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic clk,
    input logic rst_n,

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

    // BLOCK SIDE
    input logic                     hin_csr_duplicate,
    input logic                     hin_csr_out_of_range,
    input logic                     mem_csr_init_busy,
    input logic      [  TIME_W-1:0] csr_time,
    input logic                     csr_sel_host_valid,
    input host_op_t                 csr_sel_host_op,
    input logic                     sel_csr_host_grant,
    input flags_t                   sel_csr_read_flags,
    input profile_t                 csr_commit_profile,
    input logic                     upd_csr_done,
    input readback_t                upd_csr_readback,

    // INTERNAL
    input logic                     cmd_busy,
    input logic                     command_accept,
    input logic      [QUEUE_W+4:0] command,              // opcode, target and index
    input profile_t                 staged_profile,
    input logic                     write_duplicate_count,
    input logic                     write_range_count,
    input logic      [AXI_DATA_W-1:0] duplicate_count,
    input logic      [AXI_DATA_W-1:0] range_count,
    input logic      [AXI_DATA_W-1:0] time_high,
    input readback_t                read_result,
    input flags_t                   read_flags
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);
  localparam int LIMIT_W = QUEUE_W + 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [2:0] OPCODE_COMMIT_REFILL = 3'd2;
  localparam logic [2:0] OPCODE_READ = 3'd3;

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

  // TIME_LO READS
  // A read is answered at the edge after any cycle that holds an unanswered
  // request, so a TIME_LO read in that state samples the time base.
  logic [AXI_ADDR_W-1:0] read_request_address;
  logic                  time_lo_sampled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_request_address <= '0;
    else if (ar_done) read_request_address <= s_axi_araddr;
  end

  assign time_lo_sampled = reads == 2'd1 && !s_axi_rvalid && read_request_address == 12'h00C;

  // COMMAND PROGRESS
  // Kept apart from the design: pending from acceptance to grant, granted
  // from grant to the op's write-back.
  logic       pending;
  logic       granted;
  logic [2:0] command_opcode;
  logic [1:0] command_target;
  logic [QUEUE_W-1:0] command_index;

  assign command_opcode = command[QUEUE_W+4:QUEUE_W+2];
  assign command_target = command[QUEUE_W+1:QUEUE_W];
  assign command_index  = command[QUEUE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      granted <= 1'b0;
    end else begin
      if (command_accept) pending <= 1'b1;
      else if (sel_csr_host_grant) pending <= 1'b0;
      if (pending && sel_csr_host_grant) granted <= 1'b1;
      else if (upd_csr_done) granted <= 1'b0;
    end
  end

  // RESET
  // Checked without the usual disable, because it covers the reset itself.
  /* verilator lint_off SYNCASYNCNET */
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid)
  else $error("host port active in reset");
  /* verilator lint_on SYNCASYNCNET */

  // READIES
  // Every ready is low in the first cycle after reset and high from the
  // second, and afterwards high exactly while its channel holds no request.
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$past(rst_n) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready ##1
      s_axi_awready && s_axi_wready && s_axi_arready)
  else $error("readies wrong in the first two cycles after reset");

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |->
      s_axi_awready == (write_addresses == 2'd0) && s_axi_wready == (write_datas == 2'd0) &&
      s_axi_arready == (reads == 2'd0))
  else $error("ready does not match its channel");

  // MASTER RULES
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_awaddr))
  else $error("write address withdrawn");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(s_axi_wdata) && $stable(s_axi_wstrb))
  else $error("write data withdrawn");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_araddr))
  else $error("read address withdrawn");

  // SLAVE RULES
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bresp))
  else $error("write response withdrawn");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(s_axi_rdata) && $stable(s_axi_rresp))
  else $error("read response withdrawn");

  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> s_axi_bresp inside {RESP_OKAY, RESP_SLVERR})
  else $error("write response code %0d", s_axi_bresp);

  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> s_axi_rresp inside {RESP_OKAY, RESP_SLVERR})
  else $error("read response code %0d", s_axi_rresp);

  a_r_slverr_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && s_axi_rresp == RESP_SLVERR |-> s_axi_rdata == '0)
  else $error("refused read returned data");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_addresses <= 2'd1 && write_datas <= 2'd1)
  else $error("second write taken before the first was answered");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 2'd1)
  else $error("second read taken before the first was answered");

  a_b_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> write_addresses == 2'd1 && write_datas == 2'd1)
  else $error("write response without both channels");

  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> reads == 2'd1)
  else $error("read response without a request");

  // TIME BASE
  a_time_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> csr_time == '0)
  else $error("time base not zero in the first cycle after reset");

  a_time_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> csr_time == $past(csr_time) + 1'b1)
  else $error("time base skipped");

  a_time_high_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
    time_lo_sampled |=>
      time_high == $past(csr_time[TIME_W-1:AXI_DATA_W]) &&
      s_axi_rdata == $past(csr_time[AXI_DATA_W-1:0]))
  else $error("TIME_HI not latched with TIME_LO");

  a_time_high_held :
  assert property (@(posedge clk) disable iff (!rst_n) !time_lo_sampled |=> $stable(time_high))
  else $error("TIME_HI changed without a TIME_LO read");

  // HEAD COUNTS
  // A head in the clearing cycle is counted after the clear.
  a_duplicate_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !write_duplicate_count |=> duplicate_count == $past(duplicate_count) +
      AXI_DATA_W'($past(hin_csr_duplicate) && $past(duplicate_count) != '1))
  else $error("duplicate count stepped wrong");

  a_duplicate_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_duplicate_count |=> duplicate_count == AXI_DATA_W'($past(hin_csr_duplicate)))
  else $error("duplicate count clear wrong");

  a_range_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !write_range_count |=> range_count == $past(range_count) +
      AXI_DATA_W'($past(hin_csr_out_of_range) && $past(range_count) != '1))
  else $error("range count stepped wrong");

  a_range_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_range_count |=> range_count == AXI_DATA_W'($past(hin_csr_out_of_range)))
  else $error("range count clear wrong");

  a_counts_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
    !write_duplicate_count && duplicate_count == '1 |=> duplicate_count == '1)
  else $error("duplicate count wrapped");

  a_range_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    !write_range_count && range_count == '1 |=> range_count == '1)
  else $error("range count wrapped");

  // COMMAND ACCEPTANCE
  a_accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_accept |-> !pending && !granted && !mem_csr_init_busy)
  else $error("command accepted while busy or in init");

  a_busy_status :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy == (pending || granted))
  else $error("CMD_BUSY does not follow the command");

  a_init_once :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_csr_init_busy |=> !mem_csr_init_busy)
  else $error("init busy rose again without a reset");

  a_no_request_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) mem_csr_init_busy |-> !csr_sel_host_valid)
  else $error("host op requested during init");

  // SLOT HANDSHAKE
  a_request_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sel_host_valid == pending)
  else $error("host request without a pending command");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_sel_host_valid && !sel_csr_host_grant |=>
      csr_sel_host_valid && $stable(csr_sel_host_op))
  else $error("host request dropped or changed before its grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sel_csr_host_grant |-> csr_sel_host_valid)
  else $error("grant without a request");

  a_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n) upd_csr_done |-> granted)
  else $error("host op done without a granted command");

  a_done_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_csr_host_grant |-> ##WRITEBACK_DELAY upd_csr_done)
  else $error("host op not done %0d cycles after its slot", WRITEBACK_DELAY);

  // HOST OP CONTENT
  a_op_matches_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_sel_host_valid |->
      csr_sel_host_op.kind == (command_opcode == OPCODE_READ ? OP_READ : OP_COMMIT) &&
      csr_sel_host_op.refill == (command_opcode == OPCODE_COMMIT_REFILL) &&
      csr_sel_host_op.target == target_e'(command_target) &&
      csr_sel_host_op.index == (command_target == TARGET_PORT ? '0 : command_index) &&
      csr_sel_host_op.enable == (csr_sel_host_op.kind == OP_COMMIT && csr_commit_profile.enable))
  else $error("host op does not match the accepted command");

  a_op_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_sel_host_valid |->
      (csr_sel_host_op.target == TARGET_QUEUE ?
         LIMIT_W'(csr_sel_host_op.index) < LIMIT_W'(NUM_QUEUES) :
       csr_sel_host_op.target == TARGET_NODE ?
         LIMIT_W'(csr_sel_host_op.index) < LIMIT_W'(NUM_NODES) :
       csr_sel_host_op.target == TARGET_PORT))
  else $error("host op target out of range");

  // COMMIT PROFILE
  a_profile_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_accept |=>
      (csr_sel_host_op.kind != OP_COMMIT || csr_commit_profile == $past(staged_profile)))
  else $error("commit did not copy the staged profile");

  a_profile_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pending || granted) && !$past(command_accept) |-> $stable(csr_commit_profile))
  else $error("commit profile changed while its command runs");

  // READBACK
  a_readback_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_csr_done && granted |=>
      read_result == $past(upd_csr_readback) && read_flags == $past(sel_csr_read_flags))
  else $error("READ registers not loaded at done");

  a_readback_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(upd_csr_done && granted) |=> $stable(read_result) && $stable(read_flags))
  else $error("READ registers changed without a done");

endmodule

bind jt_shp_csr jt_shp_csr_checker #(.NUM_QUEUES(NUM_QUEUES)) u_csr_checker (.*);
