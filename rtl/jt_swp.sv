// Refresh sweeper: interval timer, owed-sweep count and meter pointer.
module jt_swp
  import jt_pkg::*;
#(
    parameter int NUM_METERS = 32768
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] csr_swp_interval,
    input logic        mem_swp_init_busy,
    input logic        ing_swp_grant,

    output logic               swp_ing_request,
    output logic [INDEX_W-1:0] swp_ing_meter
);

  localparam int TIMER_W = 32;
  localparam int OWED_W = $clog2(NUM_METERS + 1);
  localparam logic [OWED_W-1:0] OWED_MAX = OWED_W'(NUM_METERS);
  localparam logic [INDEX_W-1:0] LAST_METER = INDEX_W'(NUM_METERS - 1);

  logic [TIMER_W-1:0] timer_r;
  logic [  TIMER_W:0] timer_step;
  logic               expired;
  logic [ OWED_W-1:0] owed_r;
  logic [ OWED_W-1:0] owed_next;

  // INTERVAL TIMER
  // The timer runs on every clock, held or not. The >= compare lets a shorter interval take effect
  // at once instead of after a wrap of the timer.
  assign timer_step = {1'b0, timer_r} + 1'b1;
  assign expired = timer_step >= {1'b0, csr_swp_interval};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_r <= '0;
    end else if (mem_swp_init_busy || expired) begin
      timer_r <= '0;
    end else begin
      timer_r <= timer_step[TIMER_W-1:0];
    end
  end

  // OWED SWEEPS
  always_comb begin
    owed_next = owed_r;
    if (expired && !ing_swp_grant && owed_r != OWED_MAX) begin
      owed_next = owed_r + 1'b1;
    end else if (!expired && ing_swp_grant) begin
      owed_next = owed_r - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_r          <= '0;
      swp_ing_request <= 1'b0;
    end else if (mem_swp_init_busy) begin
      owed_r          <= '0;
      swp_ing_request <= 1'b0;
    end else begin
      owed_r          <= owed_next;
      swp_ing_request <= owed_next != '0;
    end
  end

  // METER POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swp_ing_meter <= '0;
    end else if (mem_swp_init_busy) begin
      swp_ing_meter <= '0;
    end else if (ing_swp_grant) begin
      swp_ing_meter <= (swp_ing_meter == LAST_METER) ? '0 : swp_ing_meter + 1'b1;
    end
  end

endmodule
