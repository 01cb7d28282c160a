// Round-robin arbiter with a thermometer mask of the positions after the last grant.
module jt_shp_sel_rr #(
    parameter int WIDTH = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic [WIDTH-1:0] request,
    input  logic             advance,  // the grant is taken, so the mask moves past it
    output logic [WIDTH-1:0] grant,
    output logic             any
);

  logic [WIDTH-1:0] mask;  // positions after the last grant
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] masked_below;
  logic [WIDTH-1:0] open_below;
  logic             masked_any;
  logic [WIDTH-1:0] mask_next;

  // Parallel prefix OR of the positions below each bit, in log2(WIDTH) levels
  function automatic logic [WIDTH-1:0] below(logic [WIDTH-1:0] value);
    logic [WIDTH-1:0] span;
    span = value;
    for (int step = 1; step < WIDTH; step = step * 2) begin
      span = span | (span << step);
    end
    return span << 1;
  endfunction

  // MASKED PRIORITY
  // Both searches run side by side. The first request above the mask wins, and
  // with none the first request from position zero. The prefix of the winning
  // search is also the mask after its grant.
  assign masked = request & mask;
  assign masked_below = below(masked);
  assign open_below = below(request);
  assign masked_any = |masked;
  assign any = |request;

  assign grant = masked_any ? (masked & ~masked_below) : (request & ~open_below);
  assign mask_next = masked_any ? masked_below : open_below;

  // POINTER
  // An empty mask puts the pointer at the highest position, so position zero
  // comes first after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '0;
    end else if (advance) begin
      mask <= mask_next;
    end
  end

endmodule
