// Validation pipeline with free outputs, for the equivalence miters.
module atw_regs_check #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [ 11:0] out_width,
    input  wire [ 11:0] out_height,
    input  wire [ 11:0] active_start,
    input  wire [  5:0] band_lead,
    input  wire [ 63:0] src_size,
    input  wire [127:0] src_base,
    input  wire [ 63:0] src_pitch,
    input  wire [127:0] plane_base,
    input  wire [127:0] out_base,
    input  wire [ 63:0] out_pitch,
    output wire         done,
    output wire         pass,
    output wire [  7:0] rule,
    output wire         rule_eye
);

  (* anyseq *) wire [10:0] free_result;

  assign {done, pass, rule, rule_eye} = free_result;

endmodule
