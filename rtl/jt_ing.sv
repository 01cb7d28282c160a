// Intake register R0 with the slot arbiter, and the stage-4 length and cost.
module jt_ing
  import jt_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The range check uses the METER_LIMIT register, which jt_csr keeps at or below N.
    parameter int NUM_METERS = 32768
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic hold,

    // DESCRIPTOR
    input logic                up_ing_valid,
    input logic [ INDEX_W-1:0] up_ing_index,
    input logic [LENGTH_W-1:0] up_ing_length,
    input logic [ COLOR_W-1:0] up_ing_precolor,
    input logic [   TAG_W-1:0] up_ing_tag,

    // CONTROL
    input logic               csr_ing_enable,
    input logic [  INDEX_W:0] csr_ing_limit,
    input logic [STAMP_W-1:0] csr_ing_time,
    input logic               csr_ing_grant_stop,

    // SLOT REQUESTS
    input logic                   swp_ing_request,
    input logic     [INDEX_W-1:0] swp_ing_meter,
    input logic                   csr_ing_host_request,
    input host_op_e               csr_ing_host_op,
    input logic     [INDEX_W-1:0] csr_ing_host_meter,
    input logic                   csr_ing_host_flag,

    // STAGE 4 SOURCES
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind and length of the op and the mode and adjust fields of the profile are used.
    input op_t      haz_ing_op_r3,
    input profile_t mem_ing_profile_r3,
    // verilator lint_on UNUSEDSIGNAL

    // OUTPUTS
    output op_t                     ing_op_r0,
    output logic                    ing_swp_grant,
    output logic                    ing_csr_host_grant,
    output logic                    ing_csr_out_of_range,
    output logic                    ing_csr_drained,
    output logic [      COST_W-1:0] ing_acc_cost_r4,
    output logic [ADJ_LENGTH_W-1:0] ing_acc_length_r4
);

  localparam int SUM_W = ADJ_LENGTH_W + 1;

  logic                           load;
  logic                           in_range;
  logic                           out_of_range;
  logic                           slot_open;
  logic                           host_turn_r;  // host wins the next tie
  op_t                            op_next;
  logic                           busy_next;
  logic        [       LATENCY:0] busy_r;  // state or counter op in R0 to R14
  logic signed [       SUM_W-1:0] length_sum;
  logic        [ADJ_LENGTH_W-1:0] length_next;
  logic        [      COST_W-1:0] cost_next;

  assign load = !hold;

  // RANGE CHECK
  assign in_range = {1'b0, up_ing_index} < csr_ing_limit;
  assign out_of_range = up_ing_valid && csr_ing_enable && !in_range;

  // The error pulse is raised in the cycle the descriptor is taken, which is always an unheld cycle.
  assign ing_csr_out_of_range = load && out_of_range;

  // SLOT ARBITER
  assign slot_open = load && !up_ing_valid && !csr_ing_grant_stop;
  assign ing_swp_grant = slot_open && swp_ing_request && !(csr_ing_host_request && host_turn_r);
  assign ing_csr_host_grant = slot_open && csr_ing_host_request &&
      !(swp_ing_request && !host_turn_r);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_turn_r <= 1'b0;
    end else if (ing_swp_grant) begin
      host_turn_r <= 1'b1;
    end else if (ing_csr_host_grant) begin
      host_turn_r <= 1'b0;
    end
  end

  // OP SELECT
  always_comb begin
    op_next       = '0;
    op_next.kind  = OP_BUBBLE;
    op_next.stamp = csr_ing_time;

    if (up_ing_valid) begin
      op_next.kind     = (csr_ing_enable && in_range) ? OP_PACKET : OP_PASS;
      op_next.meter    = up_ing_index;
      op_next.length   = up_ing_length;
      op_next.precolor = (up_ing_precolor == 2'd3) ? COLOR_RED : color_e'(up_ing_precolor);
      op_next.tag      = up_ing_tag;
      op_next.flag     = out_of_range;
    end else if (ing_swp_grant) begin
      op_next.kind  = OP_SWEEP;
      op_next.meter = swp_ing_meter;
    end else if (ing_csr_host_grant) begin
      op_next.meter = csr_ing_host_meter;
      case (csr_ing_host_op)
        HOST_SNAPSHOT: op_next.kind = OP_SNAPSHOT;
        HOST_COMMIT: begin
          op_next.kind = OP_COMMIT;
          op_next.flag = csr_ing_host_flag;
        end
        HOST_COUNT: begin
          op_next.kind = OP_COUNT;
          op_next.flag = csr_ing_host_flag;
        end
        default: op_next.kind = OP_BUBBLE;
      endcase
    end
  end

  // R0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_op_r0 <= '0;
    end else if (load) begin
      ing_op_r0 <= op_next;
    end
  end

  // DRAIN TRACKING
  assign busy_next = is_state_op(op_next.kind) || is_count_op(op_next.kind);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_r <= '0;
    end else if (load) begin
      busy_r <= {busy_r[LATENCY-1:0], busy_next};
    end
  end

  assign ing_csr_drained = ~|busy_r;

  // STAGE 4 LENGTH AND COST
  assign length_sum = $signed(
      {2'b00, haz_ing_op_r3.length}
  ) + SUM_W'($signed(
      mem_ing_profile_r3.length_adjust
  ));
  assign length_next = length_sum[SUM_W-1] ? '0 : length_sum[ADJ_LENGTH_W-1:0];

  assign cost_next = mem_ing_profile_r3.packet_mode ? COST_W'(1) << FRAC_W :
      {length_next, FRAC_W'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_acc_length_r4 <= '0;
      ing_acc_cost_r4   <= '0;
    end else if (load) begin
      if (haz_ing_op_r3.kind == OP_PACKET) begin
        ing_acc_length_r4 <= length_next;
        ing_acc_cost_r4   <= cost_next;
      end else begin
        ing_acc_length_r4 <= '0;
        ing_acc_cost_r4   <= '0;
      end
    end
  end

endmodule
