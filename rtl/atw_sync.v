// Flop chain that brings one level signal into the clk domain.
module atw_sync #(
    parameter STAGES = 2  // at least 2
) (
    input  clk,
    input  rst_n,
    input  data_in,
    output data_out
);

  reg [STAGES-1:0] chain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg <= {STAGES{1'b0}};
    end else begin
      chain_reg <= {chain_reg[STAGES-2:0], data_in};
    end
  end

  assign data_out = chain_reg[STAGES-1];

endmodule
