// Assertions on the memory ports and the init pass of jt_mem.
module jt_mem_checker
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  hold,
    input logic                                  csr_mem_init_start,
    input logic                                  mem_init_busy,
    input logic                                  init_write,
    input logic         [$clog2(NUM_METERS)-1:0] init_address,
    input logic                                  profile_read_r0,
    input logic                                  profile_commit,
    input logic                                  profile_write,
    input logic                                  state_op_write,
    input logic                                  count_op_write,
    input profile_t                              mem_profile_r3,
    input meter_state_t                          mem_haz_state_r3,
    input count_row_t                            mem_cnt_row_r13
);

  localparam int ADDR_W = $clog2(NUM_METERS);
  localparam int COUNT_W = ADDR_W + 1;

  logic [COUNT_W-1:0] init_writes;  // words written since the pass started

  // INIT WRITE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_writes <= '0;
    end else if (csr_mem_init_start) begin
      init_writes <= '0;
    end else if (init_write) begin
      init_writes <= init_writes + 1'b1;
    end
  end

  // PROFILE PORT
  a_profile_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(profile_read_r0 && !hold && profile_write))
  else $error("profile read and write in one cycle");

  // ONE WRITER PER PORT
  // Init and op writes share each write port. An op write during the pass
  // would put a second word on the port in the same cycle.
  a_profile_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_init_busy && profile_commit))
  else $error("commit write during init");

  a_state_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_init_busy && state_op_write))
  else $error("state write from an op during init");

  a_count_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_init_busy && count_op_write))
  else $error("counter write from an op during init");

  // INIT PASS
  a_init_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mem_init_busy |-> init_address == ADDR_W'(init_writes))
  else $error("init wrote word %0d as write %0d", init_address, init_writes);

  a_init_full_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      mem_init_busy
  ) |-> init_writes == COUNT_W'(NUM_METERS))
  else $error("init ended after %0d words", init_writes);

  a_init_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) init_writes <= COUNT_W'(NUM_METERS))
  else $error("init ran past the table");

  // READ DATA UNDER HOLD
  a_profile_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> mem_profile_r3 === $past(
      mem_profile_r3
  ))
  else $error("profile read data changed under hold");

  a_state_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> mem_haz_state_r3 === $past(
      mem_haz_state_r3
  ))
  else $error("state read data changed under hold");

  a_count_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold |=> mem_cnt_row_r13 === $past(
      mem_cnt_row_r13
  ))
  else $error("counter read data changed under hold");

endmodule

bind jt_mem jt_mem_checker #(.NUM_METERS(NUM_METERS)) u_mem_checker (.*);
