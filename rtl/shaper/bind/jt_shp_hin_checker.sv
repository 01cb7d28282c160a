// Assertions for head intake: one outcome per offered head, range and duplicate checks, length write.
module jt_shp_hin_checker
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic                  qm_hin_head_valid,
    input logic [   QUEUE_W-1:0] qm_hin_head_queue,
    input logic [  LENGTH_W-1:0] qm_hin_head_length,
    input logic [NUM_QUEUES-1:0] sel_hin_head,

    input logic                hin_sel_head_set,
    input logic [ QUEUE_W-1:0] hin_sel_head_queue,
    input logic                hin_mem_length_write,
    input logic [ QUEUE_W-1:0] hin_mem_length_queue,
    input logic [LENGTH_W-1:0] hin_mem_length,
    input logic                hin_csr_duplicate,
    input logic                hin_csr_out_of_range
);

  // The linter takes disable iff as a synchronous use of rst_n and reports it against the unit's
  // asynchronous reset flops.
  // verilator lint_off SYNCASYNCNET

  // OFFER OF THE PREVIOUS CYCLE
  logic                offer_valid;
  logic [ QUEUE_W-1:0] offer_queue;
  logic [LENGTH_W-1:0] offer_length;
  logic                offer_in_range;
  logic                offer_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid  <= 1'b0;
      offer_queue  <= '0;
      offer_length <= '0;
    end else begin
      offer_valid  <= qm_hin_head_valid;
      offer_queue  <= qm_hin_head_queue;
      offer_length <= qm_hin_head_length;
    end
  end

  always_comb begin
    offer_in_range = int'(offer_queue) < NUM_QUEUES;
    offer_outstanding = offer_in_range && sel_hin_head[int'(offer_queue)];
  end

  // OUTCOMES
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> $onehot(
      {hin_sel_head_set, hin_csr_duplicate, hin_csr_out_of_range}
  ));

  a_no_outcome_without_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !offer_valid |-> !hin_sel_head_set && !hin_csr_duplicate && !hin_csr_out_of_range);

  a_out_of_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_csr_out_of_range == (offer_valid && !offer_in_range));

  a_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_csr_duplicate == (offer_valid && offer_outstanding));

  a_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_sel_head_set == (offer_valid && offer_in_range && !offer_outstanding));

  // HEAD SET AND LENGTH WRITE
  a_set_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_sel_head_set |-> hin_sel_head_queue == offer_queue);

  a_set_on_clear_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_sel_head_set |-> int'(hin_sel_head_queue) < NUM_QUEUES &&
      !sel_hin_head[int'(hin_sel_head_queue)]);

  a_length_write_with_set :
  assert property (@(posedge clk) disable iff (!rst_n) hin_mem_length_write == hin_sel_head_set);

  a_length_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      hin_mem_length_write |-> hin_mem_length_queue == offer_queue &&
      hin_mem_length == offer_length);

  // COVERAGE
  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) hin_csr_duplicate);

  c_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n) hin_csr_out_of_range);

  c_back_to_back_set :
  cover property (@(posedge clk) disable iff (!rst_n) hin_sel_head_set ##1 hin_sel_head_set);

  // verilator lint_on SYNCASYNCNET

endmodule

bind jt_shp_hin jt_shp_hin_checker #(
    .NUM_QUEUES(NUM_QUEUES)
) u_hin_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .qm_hin_head_valid   (qm_hin_head_valid),
    .qm_hin_head_queue   (qm_hin_head_queue),
    .qm_hin_head_length  (qm_hin_head_length),
    .sel_hin_head        (sel_hin_head),
    .hin_sel_head_set    (hin_sel_head_set),
    .hin_sel_head_queue  (hin_sel_head_queue),
    .hin_mem_length_write(hin_mem_length_write),
    .hin_mem_length_queue(hin_mem_length_queue),
    .hin_mem_length      (hin_mem_length),
    .hin_csr_duplicate   (hin_csr_duplicate),
    .hin_csr_out_of_range(hin_csr_out_of_range)
);
