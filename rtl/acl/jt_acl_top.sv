// Jesolo-TCM ACL lookup: ports and unit instances.
module jt_acl_top
  import jt_acl_pkg::*;
#(
    parameter int NUM_LISTS     = 256,
    parameter int LEVELS        = 4,
    parameter int LEVEL_SIZE    = 4096,
    parameter int WAYS          = 8,
    parameter int ROWS          = 2048,
    parameter int RULE_IDS      = 8192,
    parameter int SPILL_ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    // KEY
    input logic               up_acl_valid,
    input logic [ LIST_W-1:0] up_acl_list,
    input logic [ ADDR_W-1:0] up_acl_src_addr,
    input logic [ ADDR_W-1:0] up_acl_dst_addr,
    input logic [ PORT_W-1:0] up_acl_src_port,
    input logic [ PORT_W-1:0] up_acl_dst_port,
    input logic [PROTO_W-1:0] up_acl_protocol,
    input logic [  TAG_W-1:0] up_acl_tag,

    // HOLD
    input logic down_acl_hold,

    // RESULT
    output logic                 acl_down_valid,
    output logic                 acl_down_hit,
    output logic [RULE_ID_W-1:0] acl_down_rule_id,
    output logic [ RESULT_W-1:0] acl_down_result,
    output logic                 acl_down_error,
    output logic [    TAG_W-1:0] acl_down_tag,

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
  slot_t                                 ing_slot_s0;
  logic                                  ing_csr_grant;
  logic                                  ing_csr_error;

  // TREE
  // Entry k leaves level k, the root being level 0, in S(4k + 4).
  slot_t                                 lvl_down_slot          [LEVELS+1];
  walk_t                                 lvl_down_walk          [LEVELS+1];
  logic        [          MAX_SPILL-1:0] lvl_spl_mask;

  // BUCKETS AND SPILL
  slot_t                                 bkt_res_slot;
  walk_t                                 bkt_res_walk;
  candidate_t                            bkt_res_candidate;
  candidate_t                            spl_res_candidate;

  // RESULT
  logic                                  res_down_valid;
  result_t                               res_down_result;

  // HOST REGISTERS
  completion_t [TABLE_RESULT:TABLE_ROOT] units_csr_completion;
  logic                                  csr_ing_pending;
  command_t                              csr_ing_command;
  logic        [            STAGE_W-1:0] csr_units_data;
  logic        [           RESULT_W-1:0] csr_res_global_default;

  jt_acl_ing #(
      .NUM_LISTS(NUM_LISTS)
  ) u_ing (
      .clk            (clk),
      .rst_n          (rst_n),
      .down_acl_hold  (down_acl_hold),
      .up_acl_valid   (up_acl_valid),
      .up_acl_list    (up_acl_list),
      .up_acl_src_addr(up_acl_src_addr),
      .up_acl_dst_addr(up_acl_dst_addr),
      .up_acl_src_port(up_acl_src_port),
      .up_acl_dst_port(up_acl_dst_port),
      .up_acl_protocol(up_acl_protocol),
      .up_acl_tag     (up_acl_tag),
      .csr_ing_pending(csr_ing_pending),
      .csr_ing_command(csr_ing_command),
      .ing_slot_s0    (ing_slot_s0),
      .ing_csr_grant  (ing_csr_grant),
      .ing_csr_error  (ing_csr_error)
  );

  // ROOT
  // The root starts the walk, so its walk input is unused.
  jt_acl_lvl #(
      .LEVEL     (0),
      .LEVELS    (LEVELS),
      .NUM_LISTS (NUM_LISTS),
      .LEVEL_SIZE(LEVEL_SIZE)
  ) u_root (
      .clk               (clk),
      .rst_n             (rst_n),
      .down_acl_hold     (down_acl_hold),
      .up_lvl_slot       (ing_slot_s0),
      .up_lvl_walk       ('0),
      .csr_lvl_data      (csr_units_data),
      .lvl_down_slot     (lvl_down_slot[0]),
      .lvl_down_walk     (lvl_down_walk[0]),
      .lvl_spl_mask      (lvl_spl_mask),
      .lvl_csr_completion(units_csr_completion[TABLE_ROOT])
  );

  // LEVELS
  // Only the root gives a spill mask.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MAX_SPILL-1:0] unused_spill_mask;
    /* verilator lint_on UNUSEDSIGNAL */

    jt_acl_lvl #(
        .LEVEL     (level),
        .LEVELS    (LEVELS),
        .NUM_LISTS (NUM_LISTS),
        .LEVEL_SIZE(LEVEL_SIZE)
    ) u_lvl (
        .clk               (clk),
        .rst_n             (rst_n),
        .down_acl_hold     (down_acl_hold),
        .up_lvl_slot       (lvl_down_slot[level-1]),
        .up_lvl_walk       (lvl_down_walk[level-1]),
        .csr_lvl_data      (csr_units_data),
        .lvl_down_slot     (lvl_down_slot[level]),
        .lvl_down_walk     (lvl_down_walk[level]),
        .lvl_spl_mask      (unused_spill_mask),
        .lvl_csr_completion(units_csr_completion[level])
    );
  end

  for (genvar level = LEVELS + 1; level <= MAX_LEVELS; level++) begin : g_absent_level
    assign units_csr_completion[level] = '0;
  end

  // SPILL
  jt_acl_spl #(
      .SPILL_ENTRIES(SPILL_ENTRIES),
      .LEVELS       (LEVELS)
  ) u_spl (
      .clk               (clk),
      .rst_n             (rst_n),
      .down_acl_hold     (down_acl_hold),
      .lvl_spl_slot      (lvl_down_slot[0]),
      .lvl_spl_mask      (lvl_spl_mask),
      .csr_spl_data      (csr_units_data),
      .spl_res_candidate (spl_res_candidate),
      .spl_csr_completion(units_csr_completion[TABLE_SPILL])
  );

  // BUCKETS
  jt_acl_bkt #(
      .WAYS  (WAYS),
      .ROWS  (ROWS),
      .LEVELS(LEVELS)
  ) u_bkt (
      .clk               (clk),
      .rst_n             (rst_n),
      .down_acl_hold     (down_acl_hold),
      .lvl_bkt_slot      (lvl_down_slot[LEVELS]),
      .lvl_bkt_walk      (lvl_down_walk[LEVELS]),
      .csr_bkt_data      (csr_units_data),
      .bkt_res_slot      (bkt_res_slot),
      .bkt_res_walk      (bkt_res_walk),
      .bkt_res_candidate (bkt_res_candidate),
      .bkt_csr_completion(units_csr_completion[TABLE_BUCKET])
  );

  // RESULT
  jt_acl_res #(
      .RULE_IDS(RULE_IDS),
      .LEVELS  (LEVELS)
  ) u_res (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .down_acl_hold         (down_acl_hold),
      .bkt_res_slot          (bkt_res_slot),
      .bkt_res_walk          (bkt_res_walk),
      .bkt_res_candidate     (bkt_res_candidate),
      .spl_res_candidate     (spl_res_candidate),
      .csr_res_data          (csr_units_data),
      .csr_res_global_default(csr_res_global_default),
      .res_csr_completion    (units_csr_completion[TABLE_RESULT]),
      .res_down_valid        (res_down_valid),
      .res_down_result       (res_down_result)
  );

  assign acl_down_valid   = res_down_valid;
  assign acl_down_hit     = res_down_result.hit;
  assign acl_down_rule_id = res_down_result.rule_id;
  assign acl_down_result  = res_down_result.result;
  assign acl_down_error   = res_down_result.error;
  assign acl_down_tag     = res_down_result.tag;

  // HOST REGISTERS
  jt_acl_csr #(
      .NUM_LISTS    (NUM_LISTS),
      .LEVELS       (LEVELS),
      .LEVEL_SIZE   (LEVEL_SIZE),
      .WAYS         (WAYS),
      .ROWS         (ROWS),
      .RULE_IDS     (RULE_IDS),
      .SPILL_ENTRIES(SPILL_ENTRIES)
  ) u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_awvalid         (s_axi_awvalid),
      .s_axi_awready         (s_axi_awready),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awprot          (s_axi_awprot),
      .s_axi_wvalid          (s_axi_wvalid),
      .s_axi_wready          (s_axi_wready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_bvalid          (s_axi_bvalid),
      .s_axi_bready          (s_axi_bready),
      .s_axi_bresp           (s_axi_bresp),
      .s_axi_arvalid         (s_axi_arvalid),
      .s_axi_arready         (s_axi_arready),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arprot          (s_axi_arprot),
      .s_axi_rvalid          (s_axi_rvalid),
      .s_axi_rready          (s_axi_rready),
      .s_axi_rdata           (s_axi_rdata),
      .s_axi_rresp           (s_axi_rresp),
      .ing_csr_grant         (ing_csr_grant),
      .ing_csr_error         (ing_csr_error),
      .units_csr_completion  (units_csr_completion),
      .csr_ing_pending       (csr_ing_pending),
      .csr_ing_command       (csr_ing_command),
      .csr_units_data        (csr_units_data),
      .csr_res_global_default(csr_res_global_default)
  );

endmodule
