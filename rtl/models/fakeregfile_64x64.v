// Simulation model of the ASAP7 fakeregfile_64x64 one-read one-write macro.
module fakeregfile_64x64 (
    input             rclk,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] memory[0:63];
  integer row;

  // READ PORT
  // Valid only in the cycle after a read. A read and a write of one row at
  // the same edge return the old word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 64'bx;
    end
  end

  // WRITE PORT
  // The platform's Verilog model is a copy of the one-port RAM, without the
  // mask, and ORs the word into the old one. This model keeps the ports and
  // mask of the Liberty and LEF views and writes the masked bits as given. A
  // write that may or may not happen, or may reach several rows, spoils every
  // bit it could change.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < 64; row = row + 1) begin
        if (|(waddr_in ^ row[5:0]) !== 1'b1) begin
          memory[row] <= (memory[row] & ~wmask_in) | (64'bx & wmask_in);
        end
      end
    end
  end

endmodule
