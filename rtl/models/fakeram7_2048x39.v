// Simulation model of the ASAP7 fakeram7_2048x39 single-port macro.
module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);

  reg [38:0] memory[0:2047];
  integer row;

  // A write leaves rd_out alone, and so does a cycle without ce_in: the RAM
  // wrappers take the read word at the next unheld edge, which a hold can put
  // several cycles after the read. An unknown control or address spoils what
  // the access could have touched, and only a possible write touches the
  // array.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      if (^addr_in === 1'bx) begin
        for (row = 0; row < 2048; row = row + 1) memory[row] <= 39'bx;
      end else begin
        memory[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 39'bx;
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (row = 0; row < 2048; row = row + 1) memory[row] <= 39'bx;
        end else begin
          memory[addr_in] <= 39'bx;
        end
      end
    end
  end

endmodule
