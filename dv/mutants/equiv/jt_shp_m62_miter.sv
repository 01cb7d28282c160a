// Miter of the selector and its M62 copy, whose host wait count runs down.
module jt_shp_m62_miter
  import jt_shp_pkg::*;
#(
    parameter  int NUM_QUEUES = 64,
    localparam int NUM_NODES  = node_count(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    // FREE INPUTS
    input logic       [    TIME_W-1:0] csr_time,
    input logic                        port_sel_pause,
    input logic                        mem_sel_init_busy,
    input logic                        hin_sel_head_set,
    input logic       [   QUEUE_W-1:0] hin_sel_head_queue,
    input logic                        upd_sel_head_clear,
    input logic       [   QUEUE_W-1:0] upd_sel_clear_queue,
    input writeback_t                  upd_sel_queue_wb,
    input writeback_t                  upd_sel_node_wb,
    input logic                        upd_sel_port_ok,
    input release_t   [   WALKERS-1:0] qcal_sel_release,
    input release_t   [   WALKERS-1:0] ncal_sel_release,
    input logic       [NUM_QUEUES-1:0] qcal_sel_calendar,
    input logic       [ NUM_NODES-1:0] ncal_sel_calendar,
    input logic                        csr_sel_host_valid,
    input host_op_t                    csr_sel_host_op
);

  localparam int WAIT_W = $clog2(HOST_WAIT_LIMIT + 1);

  // OUTPUTS
  logic                    gold_host_grant;
  flags_t                  gold_read_flags;
  op_t                     gold_op_s1;
  logic   [NUM_QUEUES-1:0] gold_head;
  logic   [NUM_QUEUES-1:0] gold_service;
  logic   [NUM_QUEUES-1:0] gold_enable;
  logic   [ NUM_NODES-1:0] gold_node_enable;
  logic                    mutant_host_grant;
  flags_t                  mutant_read_flags;
  op_t                     mutant_op_s1;
  logic   [NUM_QUEUES-1:0] mutant_head;
  logic   [NUM_QUEUES-1:0] mutant_service;
  logic   [NUM_QUEUES-1:0] mutant_enable;
  logic   [ NUM_NODES-1:0] mutant_node_enable;

  // RESET
  // The registers start free, so the first cycle is a reset. Later resets are free.
  logic                    started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // UNITS
  jt_shp_sel #(
      .NUM_QUEUES(NUM_QUEUES)
  ) gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_time           (csr_time),
      .port_sel_pause     (port_sel_pause),
      .mem_sel_init_busy  (mem_sel_init_busy),
      .hin_sel_head_set   (hin_sel_head_set),
      .hin_sel_head_queue (hin_sel_head_queue),
      .upd_sel_head_clear (upd_sel_head_clear),
      .upd_sel_clear_queue(upd_sel_clear_queue),
      .upd_sel_queue_wb   (upd_sel_queue_wb),
      .upd_sel_node_wb    (upd_sel_node_wb),
      .upd_sel_port_ok    (upd_sel_port_ok),
      .qcal_sel_release   (qcal_sel_release),
      .ncal_sel_release   (ncal_sel_release),
      .qcal_sel_calendar  (qcal_sel_calendar),
      .ncal_sel_calendar  (ncal_sel_calendar),
      .csr_sel_host_valid (csr_sel_host_valid),
      .csr_sel_host_op    (csr_sel_host_op),
      .sel_csr_host_grant (gold_host_grant),
      .sel_csr_read_flags (gold_read_flags),
      .sel_op_s1          (gold_op_s1),
      .sel_hin_head       (gold_head),
      .sel_qcal_service   (gold_service),
      .sel_qcal_enable    (gold_enable),
      .sel_ncal_enable    (gold_node_enable)
  );

  jt_shp_sel_mutant #(
      .NUM_QUEUES(NUM_QUEUES)
  ) mutant (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_time           (csr_time),
      .port_sel_pause     (port_sel_pause),
      .mem_sel_init_busy  (mem_sel_init_busy),
      .hin_sel_head_set   (hin_sel_head_set),
      .hin_sel_head_queue (hin_sel_head_queue),
      .upd_sel_head_clear (upd_sel_head_clear),
      .upd_sel_clear_queue(upd_sel_clear_queue),
      .upd_sel_queue_wb   (upd_sel_queue_wb),
      .upd_sel_node_wb    (upd_sel_node_wb),
      .upd_sel_port_ok    (upd_sel_port_ok),
      .qcal_sel_release   (qcal_sel_release),
      .ncal_sel_release   (ncal_sel_release),
      .qcal_sel_calendar  (qcal_sel_calendar),
      .ncal_sel_calendar  (ncal_sel_calendar),
      .csr_sel_host_valid (csr_sel_host_valid),
      .csr_sel_host_op    (csr_sel_host_op),
      .sel_csr_host_grant (mutant_host_grant),
      .sel_csr_read_flags (mutant_read_flags),
      .sel_op_s1          (mutant_op_s1),
      .sel_hin_head       (mutant_head),
      .sel_qcal_service   (mutant_service),
      .sel_qcal_enable    (mutant_enable),
      .sel_ncal_enable    (mutant_node_enable)
  );

  // EQUAL OUTPUTS
  always_comb begin
    assert (mutant_host_grant == gold_host_grant);
    assert (mutant_read_flags == gold_read_flags);
    assert (mutant_op_s1 == gold_op_s1);
    assert (mutant_head == gold_head);
    assert (mutant_service == gold_service);
    assert (mutant_enable == gold_enable);
    assert (mutant_node_enable == gold_node_enable);
  end

  // HELPER INVARIANTS
  // Every other register matches, and the down count is the negated up count
  // modulo 2^WAIT_W. 1,024 is its own negative, so both expire together.
  always_comb begin
    assert (mutant.ok == gold.ok);
    assert (mutant.node_ok == gold.node_ok);
    assert (mutant.pause_r == gold.pause_r);
    assert (mutant.u_node_rr.mask == gold.u_node_rr.mask);
    assert (WAIT_W'(mutant.host_wait + gold.host_wait) == '0);
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_queue_rr
    always_comb assert (mutant.g_node[node].u_queue_rr.mask == gold.g_node[node].u_queue_rr.mask);
  end

  // COVER POINTS
  // The counts part after one waiting cycle, and a waiting op is granted while
  // they differ.
  always_comb begin
    cover (gold.host_wait == WAIT_W'(1) && mutant.host_wait == '1);
    cover (gold.host_wait != mutant.host_wait && gold_host_grant);
  end

endmodule
