// Simulation model of the ASAP7 fakeregfile_128x64 one-read one-write macro.
module fakeregfile_128x64 (
    input             rclk,
    input             wclk,
    output reg [63:0] rdata_out,
    input             wen_in,
    input             ren_in,
    input      [ 6:0] raddr_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] memory[0:127];

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // A read of the row being written in the same cycle is undefined. The check
  // samples the write port at the read clock, which is valid only when both
  // clocks are driven from one source.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= memory[raddr_in];
      end
    end
  end

endmodule
