// Assertions on the ACL host port, its counts and the command in flight.
// Whole structs are taken and only some of their fields are read.
// verilator lint_off UNUSEDSIGNAL
module jt_acl_csr_checker
  import jt_acl_pkg::*;
(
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
    input logic                                  ing_csr_grant,
    input logic                                  ing_csr_error,
    input completion_t [TABLE_RESULT:TABLE_ROOT] units_csr_completion,
    input logic                                  csr_ing_pending,
    input command_t                              csr_ing_command,
    input logic        [            STAGE_W-1:0] csr_units_data,
    input logic        [           RESULT_W-1:0] csr_res_global_default,

    // INTERNAL
    input logic                                   cmd_busy,
    input logic                                   cmd_pending,
    input logic                                   command_accept,
    input logic                                   command_done,
    input logic                                   write_ok,
    input logic                                   write_address_full,
    input logic                                   write_data_full,
    input logic [ AXI_ADDR_W-1:0]                 write_address,
    input logic [ AXI_DATA_W-1:0]                 write_data,
    input logic                                   write_error_count,
    input logic                                   write_global_default,
    input logic [ AXI_DATA_W-1:0]                 error_count,
    input logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] stage_words,
    input logic [STAGE_WORDS-1:0][AXI_DATA_W-1:0] read_words
);

  // The linter takes disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET

  localparam int TABLES = int'(TABLE_RESULT) + 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [AXI_ADDR_W-1:0] ADDR_COMMAND = 12'h00C;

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
  // Kept apart from the design: pending from acceptance to the grant,
  // granted from the grant to the completion.
  logic               pending;
  logic               granted;
  logic [ TABLES-1:0] done_bits;
  logic [STAGE_W-1:0] done_data;

  always_comb begin
    done_data = '0;
    for (int code = 0; code < TABLES; code++) begin
      done_bits[code] = units_csr_completion[code].done;
      if (done_bits[code]) done_data |= units_csr_completion[code].data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      granted <= 1'b0;
    end else begin
      if (command_accept) pending <= 1'b1;
      else if (ing_csr_grant) pending <= 1'b0;

      if (pending && ing_csr_grant) granted <= 1'b1;
      else if (done_bits != '0) granted <= 1'b0;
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
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready ##1 s_axi_awready && s_axi_wready &&
      s_axi_arready)
  else $error("readies wrong in the first two cycles after reset");

  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_axi_awready == (write_addresses == 2'd0) && s_axi_wready == (write_datas == 2'd0) &&
      s_axi_arready == (reads == 2'd0))
  else $error("ready does not match its channel");

  // MASTER RULES
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("write address withdrawn");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ))
  else $error("write data withdrawn");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("read address withdrawn");

  // SLAVE RULES
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("write response withdrawn");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ))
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
  assert property (@(posedge clk) disable iff (!rst_n)
    write_addresses <= 2'd1 && write_datas <= 2'd1)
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

  // WRITE RESPONSE TIMING
  // Only a legal command write meeting a command in flight waits. Every other
  // write is answered at the edge after both of its channels are in.
  a_write_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_address_full && write_data_full && !s_axi_bvalid &&
      !(write_address == ADDR_COMMAND && write_ok && cmd_busy) |=> s_axi_bvalid)
  else $error("write not answered at once");

  a_command_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_address_full && write_data_full && !s_axi_bvalid &&
      write_address == ADDR_COMMAND && write_ok && cmd_busy |=> !s_axi_bvalid)
  else $error("command write answered while another command is in flight");

  a_command_response :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axi_bvalid
  ) && write_address == ADDR_COMMAND |-> (s_axi_bresp == RESP_OKAY) == $past(
      command_accept
  ))
  else $error("command response does not match its acceptance");

  // COMMAND IN FLIGHT
  a_accept_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) command_accept |-> !pending && !granted)
  else $error("command accepted while another is in flight");

  a_busy_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_busy == (pending || granted) && cmd_pending == pending && csr_ing_pending == pending)
  else $error("CMD_BUSY or CMD_PENDING does not follow the command");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ing_csr_grant |-> pending)
  else $error("grant without a pending command");

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      done_bits
  ) && (done_bits == '0 || granted))
  else $error("completion %b without a granted command", done_bits);

  a_completion_own_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_bits != '0 |-> done_bits == (TABLES'(1) << csr_ing_command.target))
  else $error("completion from a table the command does not name");

  a_entry_copied :
  assert property (@(posedge clk) disable iff (!rst_n) command_accept |=> csr_units_data == $past(
      stage_words
  ))
  else $error("in-flight entry not copied at acceptance");

  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy |=> $stable(
      csr_units_data
  ) && $stable(
      csr_ing_command
  ))
  else $error("in-flight entry or command changed while busy");

  // READBACK
  a_readback_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_done && csr_ing_command.read |=> read_words === $past(
      done_data
  ))
  else $error("READ registers not loaded at the read's completion");

  a_readback_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(command_done && csr_ing_command.read) |=> $stable(
      read_words
  ))
  else $error("READ registers changed without a read completion");

  a_write_completion_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_bits != '0 && !csr_ing_command.read |-> done_data == '0)
  else $error("write completion carries data");

  // ERROR COUNT
  // A key in the clearing cycle is counted after the clear.
  a_error_step :
  assert property (@(posedge clk) disable iff (!rst_n) !write_error_count |=> error_count == $past(
      error_count
  ) + AXI_DATA_W'($past(
      ing_csr_error
  ) && $past(
      error_count
  ) != '1))
  else $error("error count stepped wrong");

  a_error_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_error_count |=> error_count == AXI_DATA_W'($past(
      ing_csr_error
  )))
  else $error("error count clear wrong");

  // GLOBAL DEFAULT
  a_default_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_global_default |=> csr_res_global_default == $past(
      write_data[RESULT_W-1:0]
  ))
  else $error("GLOBAL_DEFAULT not written");

  a_default_held :
  assert property (@(posedge clk) disable iff (!rst_n) !write_global_default |=> $stable(
      csr_res_global_default
  ))
  else $error("GLOBAL_DEFAULT changed without a write");

  // verilator lint_on SYNCASYNCNET

endmodule
// verilator lint_on UNUSEDSIGNAL

bind jt_acl_csr jt_acl_csr_checker u_csr_checker (.*);
