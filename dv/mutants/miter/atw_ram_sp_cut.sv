// Single-port RAM with a free read port, for the equivalence miters.
module atw_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 64
) (
    input                      clk,
    input                      enable,
    input                      write,
    input  [$clog2(DEPTH)-1:0] address,
    input  [        WIDTH-1:0] write_data,
    output [        WIDTH-1:0] read_data
);

  (* anyseq *) wire [WIDTH-1:0] free_result;

  assign read_data = free_result;

endmodule
