// Bound checker for atw_ram_1r1w port use.
module atw_ram_1r1w_chk #(
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     write_enable,
    input logic [$clog2(DEPTH)-1:0] write_address,
    input logic                     read_enable,
    input logic [$clog2(DEPTH)-1:0] read_address
);

  // The wrapper has no reset, so the first cycles are skipped while the
  // user's control logic is still in reset.
  // The counter starts from its declared value, because the wrapper has no reset to start it.
  // verilator lint_off PROCASSINIT
  logic [3:0] settle_count = '0;
  // verilator lint_on PROCASSINIT
  logic       settled;

  always_ff @(posedge clk) begin
    if (settle_count != 4'hf) settle_count <= settle_count + 4'd1;
  end

  assign settled = (settle_count == 4'hf);

  // The macro gives undefined data for a read of the row written in the same
  // cycle, so the user must stall or forward around it.
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!settled) !(write_enable && read_enable && (write_address == read_address)))
  else $error("atw_ram_1r1w: read and write of address %0d in one cycle", read_address);

  a_write_address_in_range :
  assert property (@(posedge clk) disable iff (!settled) write_enable |-> (int'(write_address) < DEPTH))
  else $error("atw_ram_1r1w: write address %0d out of range", write_address);

  a_read_address_in_range :
  assert property (@(posedge clk) disable iff (!settled) read_enable |-> (int'(read_address) < DEPTH))
  else $error("atw_ram_1r1w: read address %0d out of range", read_address);

endmodule

bind atw_ram_1r1w atw_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_atw_ram_1r1w_chk (
    .clk          (clk),
    .write_enable (write_enable),
    .write_address(write_address),
    .read_enable  (read_enable),
    .read_address (read_address)
);
