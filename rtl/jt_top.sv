// Jesolo-TCM policer stage: ports and unit instances.
module jt_top
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768,
    parameter int TIME_W     = 32,
    parameter int IDLE_GAP   = 1024
) (
    input logic clk,
    input logic rst_n,

    // DESCRIPTOR
    input logic                up_tcm_valid,
    input logic [ INDEX_W-1:0] up_tcm_index,
    input logic [LENGTH_W-1:0] up_tcm_length,
    input logic [ COLOR_W-1:0] up_tcm_precolor,
    input logic [   TAG_W-1:0] up_tcm_tag,

    // VERDICT
    input  logic               down_tcm_hold,
    output logic               tcm_down_valid,
    output logic [COLOR_W-1:0] tcm_down_color,
    output logic               tcm_down_drop,
    output logic [  TAG_W-1:0] tcm_down_tag,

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

  // INTAKE
  op_t                             ing_op_r0;
  logic         [      COST_W-1:0] ing_acc_cost_r4;
  logic         [ADJ_LENGTH_W-1:0] ing_acc_length_r4;
  logic                            ing_swp_grant;
  logic                            ing_csr_host_grant;
  logic                            ing_csr_out_of_range;
  logic                            ing_csr_drained;

  // SWEEPER
  logic                            swp_ing_request;
  logic         [     INDEX_W-1:0] swp_ing_meter;

  // HOST REGISTERS
  logic                            csr_ing_enable;
  logic         [       INDEX_W:0] csr_ing_limit;
  logic         [     STAMP_W-1:0] csr_time;
  logic                            csr_ing_grant_stop;
  logic                            csr_ing_host_request;
  host_op_e                        csr_ing_host_op;
  logic         [     INDEX_W-1:0] csr_ing_host_meter;
  logic                            csr_ing_host_flag;
  logic         [            31:0] csr_swp_interval;
  logic                            csr_mem_init_start;
  profile_t                        csr_new_profile;
  profile_t                        csr_acc_old_profile;

  // MEMORIES
  profile_t                        mem_profile_r3;
  meter_state_t                    mem_haz_state_r3;
  count_row_t                      mem_cnt_row_r13;
  logic                            mem_init_busy;

  // HAZARD
  op_t                             haz_op_r3;
  logic         [     STAMP_W-1:0] haz_acc_source_r3;
  meter_state_t                    haz_dec_base_r8;
  logic                            haz_dec_loop_r8;

  // ACCRUAL
  op_t                             acc_dec_op_r8;
  profile_t                        acc_dec_profile_r8;
  loop_terms_t                     acc_dec_terms_r8;
  logic         [ADJ_LENGTH_W-1:0] acc_dec_length_r8;
  logic                            acc_csr_late;

  // DECISION
  result_t                         dec_haz_result_r9;
  result_t                         dec_mem_write_r9;
  result_t                         dec_csr_result_r9;
  profile_t                        dec_csr_profile_r9;
  count_op_t                       dec_cnt_op_r9;

  // COUNTERS
  logic                            cnt_mem_read_valid_r10;
  logic         [     INDEX_W-1:0] cnt_mem_read_meter_r10;
  logic                            cnt_mem_write_valid_r14;
  logic         [     INDEX_W-1:0] cnt_mem_write_meter_r14;
  count_row_t                      cnt_mem_write_row_r14;
  logic                            cnt_csr_valid;
  count_row_t                      cnt_csr_row;

  jt_ing #(
      .NUM_METERS(NUM_METERS)
  ) u_ing (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hold                (down_tcm_hold),
      .up_ing_valid        (up_tcm_valid),
      .up_ing_index        (up_tcm_index),
      .up_ing_length       (up_tcm_length),
      .up_ing_precolor     (up_tcm_precolor),
      .up_ing_tag          (up_tcm_tag),
      .csr_ing_enable      (csr_ing_enable),
      .csr_ing_limit       (csr_ing_limit),
      .csr_ing_time        (csr_time),
      .csr_ing_grant_stop  (csr_ing_grant_stop),
      .swp_ing_request     (swp_ing_request),
      .swp_ing_meter       (swp_ing_meter),
      .csr_ing_host_request(csr_ing_host_request),
      .csr_ing_host_op     (csr_ing_host_op),
      .csr_ing_host_meter  (csr_ing_host_meter),
      .csr_ing_host_flag   (csr_ing_host_flag),
      .haz_ing_op_r3       (haz_op_r3),
      .mem_ing_profile_r3  (mem_profile_r3),
      .ing_op_r0           (ing_op_r0),
      .ing_swp_grant       (ing_swp_grant),
      .ing_csr_host_grant  (ing_csr_host_grant),
      .ing_csr_out_of_range(ing_csr_out_of_range),
      .ing_csr_drained     (ing_csr_drained),
      .ing_acc_cost_r4     (ing_acc_cost_r4),
      .ing_acc_length_r4   (ing_acc_length_r4)
  );

  jt_swp #(
      .NUM_METERS(NUM_METERS)
  ) u_swp (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_swp_interval (csr_swp_interval),
      .mem_swp_init_busy(mem_init_busy),
      .ing_swp_grant    (ing_swp_grant),
      .swp_ing_request  (swp_ing_request),
      .swp_ing_meter    (swp_ing_meter)
  );

  jt_csr #(
      .NUM_METERS(NUM_METERS),
      .TIME_W    (TIME_W),
      .IDLE_GAP  (IDLE_GAP)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hold                (down_tcm_hold),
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
      .ing_csr_host_grant  (ing_csr_host_grant),
      .ing_csr_out_of_range(ing_csr_out_of_range),
      .ing_csr_drained     (ing_csr_drained),
      .acc_csr_late        (acc_csr_late),
      .dec_csr_result_r9   (dec_csr_result_r9),
      .dec_csr_profile_r9  (dec_csr_profile_r9),
      .cnt_csr_valid       (cnt_csr_valid),
      .cnt_csr_row         (cnt_csr_row),
      .mem_csr_init_busy   (mem_init_busy),
      .csr_ing_enable      (csr_ing_enable),
      .csr_ing_limit       (csr_ing_limit),
      .csr_time            (csr_time),
      .csr_ing_grant_stop  (csr_ing_grant_stop),
      .csr_ing_host_request(csr_ing_host_request),
      .csr_ing_host_op     (csr_ing_host_op),
      .csr_ing_host_meter  (csr_ing_host_meter),
      .csr_ing_host_flag   (csr_ing_host_flag),
      .csr_swp_interval    (csr_swp_interval),
      .csr_mem_init_start  (csr_mem_init_start),
      .csr_new_profile     (csr_new_profile),
      .csr_acc_old_profile (csr_acc_old_profile)
  );

  jt_mem #(
      .NUM_METERS(NUM_METERS)
  ) u_mem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hold                   (down_tcm_hold),
      .ing_mem_op_r0          (ing_op_r0),
      .csr_mem_new_profile    (csr_new_profile),
      .csr_mem_init_start     (csr_mem_init_start),
      .csr_mem_time           (csr_time),
      .dec_mem_write_r9       (dec_mem_write_r9),
      .cnt_mem_read_valid_r10 (cnt_mem_read_valid_r10),
      .cnt_mem_read_meter_r10 (cnt_mem_read_meter_r10),
      .cnt_mem_write_valid_r14(cnt_mem_write_valid_r14),
      .cnt_mem_write_meter_r14(cnt_mem_write_meter_r14),
      .cnt_mem_write_row_r14  (cnt_mem_write_row_r14),
      .mem_profile_r3         (mem_profile_r3),
      .mem_haz_state_r3       (mem_haz_state_r3),
      .mem_cnt_row_r13        (mem_cnt_row_r13),
      .mem_init_busy          (mem_init_busy)
  );

  jt_haz u_haz (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold             (down_tcm_hold),
      .ing_haz_op_r0    (ing_op_r0),
      .mem_haz_state_r3 (mem_haz_state_r3),
      .dec_haz_result_r9(dec_haz_result_r9),
      .haz_op_r3        (haz_op_r3),
      .haz_acc_source_r3(haz_acc_source_r3),
      .haz_dec_base_r8  (haz_dec_base_r8),
      .haz_dec_loop_r8  (haz_dec_loop_r8)
  );

  jt_acc #(
      .TIME_W(TIME_W)
  ) u_acc (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold               (down_tcm_hold),
      .haz_acc_op_r3      (haz_op_r3),
      .haz_acc_source_r3  (haz_acc_source_r3),
      .mem_acc_profile_r3 (mem_profile_r3),
      .csr_acc_old_profile(csr_acc_old_profile),
      .csr_acc_new_profile(csr_new_profile),
      .ing_acc_cost_r4    (ing_acc_cost_r4),
      .ing_acc_length_r4  (ing_acc_length_r4),
      .acc_dec_op_r8      (acc_dec_op_r8),
      .acc_dec_profile_r8 (acc_dec_profile_r8),
      .acc_dec_terms_r8   (acc_dec_terms_r8),
      .acc_dec_length_r8  (acc_dec_length_r8),
      .acc_csr_late       (acc_csr_late)
  );

  jt_dec u_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .hold              (down_tcm_hold),
      .acc_dec_op_r8     (acc_dec_op_r8),
      .acc_dec_profile_r8(acc_dec_profile_r8),
      .acc_dec_terms_r8  (acc_dec_terms_r8),
      .acc_dec_length_r8 (acc_dec_length_r8),
      .haz_dec_base_r8   (haz_dec_base_r8),
      .haz_dec_loop_r8   (haz_dec_loop_r8),
      .dec_haz_result_r9 (dec_haz_result_r9),
      .dec_mem_write_r9  (dec_mem_write_r9),
      .dec_csr_result_r9 (dec_csr_result_r9),
      .dec_csr_profile_r9(dec_csr_profile_r9),
      .dec_cnt_op_r9     (dec_cnt_op_r9),
      .dec_down_valid    (tcm_down_valid),
      .dec_down_color    (tcm_down_color),
      .dec_down_drop     (tcm_down_drop),
      .dec_down_tag      (tcm_down_tag)
  );

  jt_cnt u_cnt (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hold                   (down_tcm_hold),
      .dec_cnt_op_r9          (dec_cnt_op_r9),
      .mem_cnt_row_r13        (mem_cnt_row_r13),
      .cnt_mem_read_valid_r10 (cnt_mem_read_valid_r10),
      .cnt_mem_read_meter_r10 (cnt_mem_read_meter_r10),
      .cnt_mem_write_valid_r14(cnt_mem_write_valid_r14),
      .cnt_mem_write_meter_r14(cnt_mem_write_meter_r14),
      .cnt_mem_write_row_r14  (cnt_mem_write_row_r14),
      .cnt_csr_valid          (cnt_csr_valid),
      .cnt_csr_row            (cnt_csr_row)
  );

endmodule
