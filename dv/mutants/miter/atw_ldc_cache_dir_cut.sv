// Cache directory bank with free outputs, for the equivalence miters.
module atw_ldc_cache_dir #(
    parameter ENTRIES = 512,
    parameter TAG_W   = 7,
    parameter PORTS   = 3,
    parameter INDEX_W = $clog2(ENTRIES)  // derived
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire [        PORTS-1:0] write_enable,
    input  wire [PORTS*INDEX_W-1:0] write_index,
    input  wire [  PORTS*TAG_W-1:0] write_tag,
    input  wire [PORTS*INDEX_W-1:0] read_index,
    output wire [        PORTS-1:0] read_valid,
    output wire [  PORTS*TAG_W-1:0] read_tag
);

  (* anyseq *) wire [PORTS*(TAG_W+1)-1:0] free_result;

  assign {read_valid, read_tag} = free_result;

endmodule
