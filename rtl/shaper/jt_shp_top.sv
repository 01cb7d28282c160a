// Jesolo-TCM egress shaper: ports and unit instances.
module jt_shp_top
  import jt_shp_pkg::*;
#(
    parameter int NUM_QUEUES = 4096,
    parameter int CAL_SLOTS  = 4096
) (
    input logic clk,
    input logic rst_n,

    // HEAD
    input logic                qm_shp_head_valid,
    input logic [ QUEUE_W-1:0] qm_shp_head_queue,
    input logic [LENGTH_W-1:0] qm_shp_head_length,

    // DEQUEUE
    output logic                shp_qm_deq_valid,
    output logic [ QUEUE_W-1:0] shp_qm_deq_queue,
    output logic [LENGTH_W-1:0] shp_qm_deq_length,

    // PAUSE
    input logic port_shp_pause,

    // HOST
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [             2:0] s_axi_awprot,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_DATA_W/8-1:0] s_axi_wstrb,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    output logic [             1:0] s_axi_bresp,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    input  logic [  AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [             2:0] s_axi_arprot,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp
);

  localparam int NUM_NODES = node_count(NUM_QUEUES);

  // HEAD INPUT
  logic                       hin_sel_head_set;
  logic       [  QUEUE_W-1:0] hin_sel_head_queue;
  logic                       hin_mem_length_write;
  logic       [  QUEUE_W-1:0] hin_mem_length_queue;
  logic       [ LENGTH_W-1:0] hin_mem_length;
  logic                       hin_csr_duplicate;
  logic                       hin_csr_out_of_range;

  // SELECTOR
  op_t                        sel_op_s1;
  logic       [NUM_QUEUES-1:0] sel_hin_head;
  logic       [NUM_QUEUES-1:0] sel_qcal_service;
  logic       [NUM_QUEUES-1:0] sel_qcal_enable;
  logic       [ NUM_NODES-1:0] sel_ncal_enable;
  logic                       sel_csr_host_grant;
  flags_t                     sel_csr_read_flags;

  // MEMORIES
  logic       [ LENGTH_W-1:0] mem_upd_length_r4;
  profile_t                   mem_upd_queue_profile_r4;
  logic signed [   TAT_W-1:0] mem_upd_queue_tat_r4;
  profile_t                   mem_upd_node_profile_r4;
  logic signed [   TAT_W-1:0] mem_upd_node_tat_r4;
  logic                       mem_init_busy;

  // UPDATE
  writeback_t                 upd_queue_wb;
  writeback_t                 upd_node_wb;
  logic                       upd_sel_port_ok;
  logic                       upd_csr_done;
  readback_t                  upd_csr_readback;

  // CALENDARS
  release_t   [  WALKERS-1:0] qcal_sel_release;
  release_t   [  WALKERS-1:0] ncal_sel_release;
  logic       [NUM_QUEUES-1:0] qcal_sel_calendar;
  logic       [ NUM_NODES-1:0] ncal_sel_calendar;

  // HOST REGISTERS
  logic       [   TIME_W-1:0] csr_time;
  logic                       csr_sel_host_valid;
  host_op_t                   csr_sel_host_op;
  profile_t                   csr_commit_profile;

  jt_shp_hin #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_hin (
      .clk                 (clk),
      .rst_n               (rst_n),
      .qm_hin_head_valid   (qm_shp_head_valid),
      .qm_hin_head_queue   (qm_shp_head_queue),
      .qm_hin_head_length  (qm_shp_head_length),
      .sel_hin_head        (sel_hin_head),
      .hin_sel_head_set    (hin_sel_head_set),
      .hin_sel_head_queue  (hin_sel_head_queue),
      .hin_mem_length_write(hin_mem_length_write),
      .hin_mem_length_queue(hin_mem_length_queue),
      .hin_mem_length      (hin_mem_length),
      .hin_csr_duplicate   (hin_csr_duplicate),
      .hin_csr_out_of_range(hin_csr_out_of_range)
  );

  jt_shp_sel #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_sel (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_time           (csr_time),
      .port_sel_pause     (port_shp_pause),
      .mem_sel_init_busy  (mem_init_busy),
      .hin_sel_head_set   (hin_sel_head_set),
      .hin_sel_head_queue (hin_sel_head_queue),
      .upd_sel_head_clear (shp_qm_deq_valid),
      .upd_sel_clear_queue(shp_qm_deq_queue),
      .upd_sel_queue_wb   (upd_queue_wb),
      .upd_sel_node_wb    (upd_node_wb),
      .upd_sel_port_ok    (upd_sel_port_ok),
      .qcal_sel_release   (qcal_sel_release),
      .ncal_sel_release   (ncal_sel_release),
      .qcal_sel_calendar  (qcal_sel_calendar),
      .ncal_sel_calendar  (ncal_sel_calendar),
      .csr_sel_host_valid (csr_sel_host_valid),
      .csr_sel_host_op    (csr_sel_host_op),
      .sel_csr_host_grant (sel_csr_host_grant),
      .sel_csr_read_flags (sel_csr_read_flags),
      .sel_op_s1          (sel_op_s1),
      .sel_hin_head       (sel_hin_head),
      .sel_qcal_service   (sel_qcal_service),
      .sel_qcal_enable    (sel_qcal_enable),
      .sel_ncal_enable    (sel_ncal_enable)
  );

  jt_shp_mem #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_mem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sel_mem_op_s1           (sel_op_s1),
      .csr_mem_commit_profile  (csr_commit_profile),
      .hin_mem_length_write    (hin_mem_length_write),
      .hin_mem_length_queue    (hin_mem_length_queue),
      .hin_mem_length          (hin_mem_length),
      .upd_mem_queue_wb        (upd_queue_wb),
      .upd_mem_node_wb         (upd_node_wb),
      .mem_upd_length_r4       (mem_upd_length_r4),
      .mem_upd_queue_profile_r4(mem_upd_queue_profile_r4),
      .mem_upd_queue_tat_r4    (mem_upd_queue_tat_r4),
      .mem_upd_node_profile_r4 (mem_upd_node_profile_r4),
      .mem_upd_node_tat_r4     (mem_upd_node_tat_r4),
      .mem_init_busy           (mem_init_busy)
  );

  jt_shp_upd #(
      .NUM_QUEUES(NUM_QUEUES)
  ) u_upd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_time                (csr_time),
      .sel_upd_op_s1           (sel_op_s1),
      .mem_upd_length_r4       (mem_upd_length_r4),
      .mem_upd_queue_profile_r4(mem_upd_queue_profile_r4),
      .mem_upd_queue_tat_r4    (mem_upd_queue_tat_r4),
      .mem_upd_node_profile_r4 (mem_upd_node_profile_r4),
      .mem_upd_node_tat_r4     (mem_upd_node_tat_r4),
      .csr_upd_commit_profile  (csr_commit_profile),
      .upd_qm_deq_valid        (shp_qm_deq_valid),
      .upd_qm_deq_queue        (shp_qm_deq_queue),
      .upd_qm_deq_length       (shp_qm_deq_length),
      .upd_queue_wb            (upd_queue_wb),
      .upd_node_wb             (upd_node_wb),
      .upd_sel_port_ok         (upd_sel_port_ok),
      .upd_csr_done            (upd_csr_done),
      .upd_csr_readback        (upd_csr_readback)
  );

  jt_shp_cal #(
      .ENTITIES (NUM_QUEUES),
      .CAL_SLOTS(CAL_SLOTS)
  ) u_qcal (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_time        (csr_time),
      .upd_cal_wb      (upd_queue_wb),
      .sel_cal_service (sel_qcal_service),
      .sel_cal_enable  (sel_qcal_enable),
      .cal_sel_release (qcal_sel_release),
      .cal_sel_calendar(qcal_sel_calendar)
  );

  jt_shp_cal #(
      .ENTITIES (NUM_NODES),
      .CAL_SLOTS(CAL_SLOTS)
  ) u_ncal (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_time        (csr_time),
      .upd_cal_wb      (upd_node_wb),
      .sel_cal_service ('0),
      .sel_cal_enable  (sel_ncal_enable),
      .cal_sel_release (ncal_sel_release),
      .cal_sel_calendar(ncal_sel_calendar)
  );

  jt_shp_csr #(
      .NUM_QUEUES(NUM_QUEUES),
      .CAL_SLOTS (CAL_SLOTS)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .hin_csr_duplicate   (hin_csr_duplicate),
      .hin_csr_out_of_range(hin_csr_out_of_range),
      .mem_csr_init_busy   (mem_init_busy),
      .csr_time            (csr_time),
      .csr_sel_host_valid  (csr_sel_host_valid),
      .csr_sel_host_op     (csr_sel_host_op),
      .sel_csr_host_grant  (sel_csr_host_grant),
      .sel_csr_read_flags  (sel_csr_read_flags),
      .csr_commit_profile  (csr_commit_profile),
      .upd_csr_done        (upd_csr_done),
      .upd_csr_readback    (upd_csr_readback)
  );

endmodule
