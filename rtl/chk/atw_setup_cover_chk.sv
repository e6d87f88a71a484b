// Cover points of the setup grid: drawn 8x8 sub-tiles and cells where w changes sign.
`include "atw_defines.vh"

module atw_setup_cover_chk (
    input logic clk,
    input logic rst_n,

    input logic       cell_valid,
    input logic       cell_off_frame,
    input logic       cell_any_front,
    input logic       cell_all_front,
    input logic       m_desc_valid,
    input logic       m_desc_ready,
    input logic [1:0] m_desc_size,
    input logic       m_desc_transparent
);

  // COVER POINTS
  // 8x8 sub-tile
  c_sub_tile_8x8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_ready && m_desc_size == `ATW_SIZE_8 && !m_desc_transparent);

  // w crossing zero
  c_w_crossing_in_cell :
  cover property (@(posedge clk) disable iff (!rst_n)
      cell_valid && !cell_off_frame && cell_any_front && !cell_all_front);

endmodule

bind atw_setup_grid atw_setup_cover_chk u_atw_setup_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cell_valid        (s1_valid_reg),
    .cell_off_frame    (s1_off_frame_reg),
    .cell_any_front    (s1_any_front_reg),
    .cell_all_front    (s1_all_front_reg),
    .m_desc_valid      (m_desc_valid),
    .m_desc_ready      (m_desc_ready),
    .m_desc_size       (m_desc_size),
    .m_desc_transparent(m_desc_transparent)
);
