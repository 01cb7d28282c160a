// Miter of the selector and its M47 copy, with the host registers and the init pass.
module jt_shp_m47_miter
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 64,
    parameter int CAL_SLOTS = 64,
    parameter bit GUARANTEE = 1'b1,  // host valid and init busy come from the units
    localparam int NUM_NODES = node_count(NUM_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    // HOST
    input logic                    s_axi_awvalid,
    input logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [             2:0] s_axi_awprot,
    input logic                    s_axi_wvalid,
    input logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    input logic                    s_axi_bready,
    input logic                    s_axi_arvalid,
    input logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [             2:0] s_axi_arprot,
    input logic                    s_axi_rready,

    // FREE INPUTS
    input logic                        hin_csr_duplicate,
    input logic                        hin_csr_out_of_range,
    input logic                        upd_csr_done,
    input readback_t                   upd_csr_readback,
    input logic                        hin_mem_length_write,
    input logic       [   QUEUE_W-1:0] hin_mem_length_queue,
    input logic       [  LENGTH_W-1:0] hin_mem_length,
    input logic                        port_sel_pause,
    input logic                        hin_sel_head_set,
    input logic       [   QUEUE_W-1:0] hin_sel_head_queue,
    input logic                        upd_sel_head_clear,
    input logic       [   QUEUE_W-1:0] upd_sel_clear_queue,
    input writeback_t                  upd_queue_wb,
    input writeback_t                  upd_node_wb,
    input logic                        upd_sel_port_ok,
    input release_t   [   WALKERS-1:0] qcal_sel_release,
    input release_t   [   WALKERS-1:0] ncal_sel_release,
    input logic       [NUM_QUEUES-1:0] qcal_sel_calendar,
    input logic       [ NUM_NODES-1:0] ncal_sel_calendar,
    input logic                        free_host_valid,
    input logic                        free_init_busy
);

  // HOST REGISTERS AND INIT
  logic     [    TIME_W-1:0] csr_time;
  logic                      csr_host_valid;
  host_op_t                  csr_sel_host_op;
  profile_t                  csr_commit_profile;
  logic                      mem_init_busy;
  logic                      host_valid;
  logic                      init_busy;

  // SELECTOR OUTPUTS
  logic                      gold_host_grant;
  flags_t                    gold_read_flags;
  op_t                       gold_op_s1;
  logic     [NUM_QUEUES-1:0] gold_head;
  logic     [NUM_QUEUES-1:0] gold_service;
  logic     [NUM_QUEUES-1:0] gold_enable;
  logic     [ NUM_NODES-1:0] gold_node_enable;
  logic                      mutant_host_grant;
  flags_t                    mutant_read_flags;
  op_t                       mutant_op_s1;
  logic     [NUM_QUEUES-1:0] mutant_head;
  logic     [NUM_QUEUES-1:0] mutant_service;
  logic     [NUM_QUEUES-1:0] mutant_enable;
  logic     [ NUM_NODES-1:0] mutant_node_enable;

  // RESET
  // The registers start free, so the first cycle is a reset. Later resets are free.
  logic                      started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // UNITS
  // The host registers and the memories see the unchanged selector, as in the
  // top level. The AXI outputs are left open.
  jt_shp_csr #(
      .NUM_QUEUES(NUM_QUEUES),
      .CAL_SLOTS (CAL_SLOTS)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_bvalid        (),
      .s_axi_bready        (s_axi_bready),
      .s_axi_bresp         (),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_rvalid        (),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rdata         (),
      .s_axi_rresp         (),
      .hin_csr_duplicate   (hin_csr_duplicate),
      .hin_csr_out_of_range(hin_csr_out_of_range),
      .mem_csr_init_busy   (mem_init_busy),
      .csr_time            (csr_time),
      .csr_sel_host_valid  (csr_host_valid),
      .csr_sel_host_op     (csr_sel_host_op),
      .sel_csr_host_grant  (gold_host_grant),
      .sel_csr_read_flags  (gold_read_flags),
      .csr_commit_profile  (csr_commit_profile),
      .upd_csr_done        (upd_csr_done),
      .upd_csr_readback    (upd_csr_readback)
  );

  jt_shp_mem #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_mem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sel_mem_op_s1           (gold_op_s1),
      .csr_mem_commit_profile  (csr_commit_profile),
      .hin_mem_length_write    (hin_mem_length_write),
      .hin_mem_length_queue    (hin_mem_length_queue),
      .hin_mem_length          (hin_mem_length),
      .upd_mem_queue_wb        (upd_queue_wb),
      .upd_mem_node_wb         (upd_node_wb),
      .mem_upd_length_r4       (),
      .mem_upd_queue_profile_r4(),
      .mem_upd_queue_tat_r4    (),
      .mem_upd_node_profile_r4 (),
      .mem_upd_node_tat_r4     (),
      .mem_init_busy           (mem_init_busy)
  );

  // The control run cuts both signals loose, to show that the proof rests on them.
  assign host_valid = GUARANTEE ? csr_host_valid : free_host_valid;
  assign init_busy  = GUARANTEE ? mem_init_busy : free_init_busy;

  jt_shp_sel #(
      .NUM_QUEUES(NUM_QUEUES)
  ) gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_time           (csr_time),
      .port_sel_pause     (port_sel_pause),
      .mem_sel_init_busy  (init_busy),
      .hin_sel_head_set   (hin_sel_head_set),
      .hin_sel_head_queue (hin_sel_head_queue),
      .upd_sel_head_clear (upd_sel_head_clear),
      .upd_sel_clear_queue(upd_sel_clear_queue),
      .upd_sel_queue_wb   (upd_queue_wb),
      .upd_sel_node_wb    (upd_node_wb),
      .upd_sel_port_ok    (upd_sel_port_ok),
      .qcal_sel_release   (qcal_sel_release),
      .ncal_sel_release   (ncal_sel_release),
      .qcal_sel_calendar  (qcal_sel_calendar),
      .ncal_sel_calendar  (ncal_sel_calendar),
      .csr_sel_host_valid (host_valid),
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
      .mem_sel_init_busy  (init_busy),
      .hin_sel_head_set   (hin_sel_head_set),
      .hin_sel_head_queue (hin_sel_head_queue),
      .upd_sel_head_clear (upd_sel_head_clear),
      .upd_sel_clear_queue(upd_sel_clear_queue),
      .upd_sel_queue_wb   (upd_queue_wb),
      .upd_sel_node_wb    (upd_node_wb),
      .upd_sel_port_ok    (upd_sel_port_ok),
      .qcal_sel_release   (qcal_sel_release),
      .ncal_sel_release   (ncal_sel_release),
      .qcal_sel_calendar  (qcal_sel_calendar),
      .ncal_sel_calendar  (ncal_sel_calendar),
      .csr_sel_host_valid (host_valid),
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
  // Every register of the two selectors matches. A host op is never pending
  // during init, because the command write is refused then and init does not
  // restart without a reset.
  always_comb begin
    assert (mutant.ok == gold.ok);
    assert (mutant.node_ok == gold.node_ok);
    assert (mutant.pause_r == gold.pause_r);
    assert (mutant.host_wait == gold.host_wait);
    assert (mutant.u_node_rr.mask == gold.u_node_rr.mask);
    if (GUARANTEE) assert (!(host_valid && init_busy));
  end

  for (genvar node = 0; node < NUM_NODES; node++) begin : g_queue_rr
    always_comb assert (mutant.g_node[node].u_queue_rr.mask == gold.g_node[node].u_queue_rr.mask);
  end

  // COVER POINTS
  // A command write is refused during init, one is accepted in the first cycle
  // after it, and a command's op is granted after waiting.
  logic init_done_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_done_seen <= 1'b0;
    else if (!init_busy) init_done_seen <= 1'b1;
  end

  always_comb begin
    cover (init_busy && u_csr.write_fire && u_csr.write_address == u_csr.ADDR_COMMAND);
    cover (started && !init_done_seen && !init_busy && u_csr.command_accept);
    cover (init_done_seen && gold.host_wait != '0 && gold_host_grant);
  end

endmodule
