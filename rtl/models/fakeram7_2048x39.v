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

  // READ OUTPUT
  // Valid only in the cycle after an access. A write cycle loads the word
  // the row held before the write.
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 39'bx;
    end
  end

  // ARRAY
  // The word is stored as given. The platform's model ORs it into the old
  // word, which is not how the macro writes.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      memory[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (row = 0; row < 2048; row = row + 1) begin
        if (|(addr_in ^ row[10:0]) !== 1'b1) memory[row] <= 39'bx;
      end
    end
  end

endmodule
