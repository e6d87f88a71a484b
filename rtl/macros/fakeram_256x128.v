// Simulation model of the ASAP7 fakeram_256x128 single-port macro.
module fakeram_256x128 (
    input              clk,
    output reg [127:0] rd_out,
    input              we_in,
    input              ce_in,
    input      [  7:0] addr_in,
    input      [127:0] wd_in
);

  reg [127:0] memory[0:255];

  // Read data after a write is not given by the Liberty model, so the model
  // drives X to expose any use of it.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out          <= {128{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
