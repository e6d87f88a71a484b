// Stand-ins for the texel cache memories, used only by the cache's formal harness.

// DATA BANKS AND FILL BUFFER
// Texel values do not steer any control, so the RAMs are cut and their read
// data is left free.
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

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule

module atw_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input                      clk,
    input                      write_enable,
    input  [$clog2(DEPTH)-1:0] write_address,
    input  [        WIDTH-1:0] write_data,
    input                      read_enable,
    input  [$clog2(DEPTH)-1:0] read_address,
    output [        WIDTH-1:0] read_data
);

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign read_data = free_data;

endmodule

// REQUEST QUEUE
// A four-entry flop FIFO with the queue's ports takes the place of the
// 256-entry RAM queue, which is proved on its own at a smaller depth.
module atw_tcache_queue #(
    parameter WIDTH = 160,
    parameter DEPTH = 256
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  wire [2:0] level_unused;

  atw_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(4)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level_unused)
  );

endmodule
