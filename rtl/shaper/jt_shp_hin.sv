// Head intake: input register, range and duplicate checks, head flag set and length write.
module jt_shp_hin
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

    output logic                hin_sel_head_set,
    output logic [ QUEUE_W-1:0] hin_sel_head_queue,
    output logic                hin_mem_length_write,
    output logic [ QUEUE_W-1:0] hin_mem_length_queue,
    output logic [LENGTH_W-1:0] hin_mem_length,
    output logic                hin_csr_duplicate,
    output logic                hin_csr_out_of_range
);

  localparam int QUEUE_INDEX_W = index_bits(NUM_QUEUES);

  logic                head_valid_r1;
  logic [ QUEUE_W-1:0] head_queue_r1;
  logic [LENGTH_W-1:0] head_length_r1;
  logic                in_range;
  logic                outstanding;
  logic                take;

  // INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_r1 <= 1'b0;
    end else begin
      head_valid_r1 <= qm_hin_head_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_queue_r1  <= '0;
      head_length_r1 <= '0;
    end else if (qm_hin_head_valid) begin
      head_queue_r1  <= qm_hin_head_queue;
      head_length_r1 <= qm_hin_head_length;
    end
  end

  // RANGE CHECK
  // The queue count is a power of two, so a queue is in range when the bits
  // above its index are zero.
  if (QUEUE_INDEX_W < QUEUE_W) begin : g_range
    assign in_range = head_queue_r1[QUEUE_W-1:QUEUE_INDEX_W] == '0;
  end else begin : g_full_range
    assign in_range = 1'b1;
  end

  // DUPLICATE CHECK
  // The head flag is read one cycle after the offer, so a dequeue on the port
  // in the offer cycle has already cleared it.
  assign outstanding = sel_hin_head[head_queue_r1[QUEUE_INDEX_W-1:0]];
  assign take = head_valid_r1 && in_range && !outstanding;

  // RESULTS
  assign hin_sel_head_set = take;
  assign hin_sel_head_queue = head_queue_r1;
  assign hin_mem_length_write = take;
  assign hin_mem_length_queue = head_queue_r1;
  assign hin_mem_length = head_length_r1;
  assign hin_csr_duplicate = head_valid_r1 && in_range && outstanding;
  assign hin_csr_out_of_range = head_valid_r1 && !in_range;

endmodule
