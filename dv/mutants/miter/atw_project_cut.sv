// Projection pipeline with free outputs, for the equivalence miters.
`include "atw_defines.vh"

module atw_project (
    input                          clk,
    input                          rst_n,
    input                          enable,
    input                          in_valid,
    input  signed [`ATW_ACC_W-1:0] in_u,
    input  signed [`ATW_ACC_W-1:0] in_v,
    input  signed [`ATW_ACC_W-1:0] in_w,
    output                         out_valid,
    output                         out_front,
    output signed [          23:0] out_uq,
    output signed [          23:0] out_vq
);

  (* anyseq *) wire [49:0] free_result;

  assign {out_valid, out_front, out_uq, out_vq} = free_result;

endmodule
