// Checker of the sub-tile descriptors leaving the grid stage.
module atw_setup_grid_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_tile_valid,
    input logic        s_tile_ready,
    input logic        m_desc_valid,
    input logic        m_desc_ready,
    input logic [ 1:0] m_desc_sub_x,
    input logic [ 1:0] m_desc_sub_y,
    input logic [ 1:0] m_desc_size,
    input logic        m_desc_transparent,
    input logic        m_desc_poison,
    input logic        m_desc_last_of_tile,
    input logic        m_desc_last_of_band,
    input logic [71:0] m_desc_key
);

  logic [10:0] area_reg;
  logic [10:0] desc_area;

  always_comb begin
    case (m_desc_size)
      2'd0: desc_area = 11'd64;
      2'd1: desc_area = 11'd256;
      default: desc_area = 11'd1024;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      area_reg <= '0;
    end else if (m_desc_valid && m_desc_ready) begin
      area_reg <= m_desc_last_of_tile ? '0 : area_reg + desc_area;
    end
  end

  // HANDSHAKE
  tile_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tile_valid && !s_tile_ready |=> s_tile_valid);

  desc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && !m_desc_ready |=> m_desc_valid);

  desc_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid && !m_desc_ready |=> $stable(
      m_desc_key
  ));

  // COVERAGE OF THE TILE
  desc_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_desc_valid |-> m_desc_size != 2'd3);

  desc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_size == 2'd1 |-> !m_desc_sub_x[0] && !m_desc_sub_y[0]);

  desc_whole_tile_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_size == 2'd2 |-> m_desc_sub_x == 2'd0 && m_desc_sub_y == 2'd0);

  desc_area_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_ready && m_desc_last_of_tile |-> area_reg + desc_area == 11'd1024);

  desc_area_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_ready && !m_desc_last_of_tile |-> area_reg + desc_area < 11'd1024);

  band_end_is_tile_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_last_of_band |-> m_desc_last_of_tile);

  poison_is_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_desc_valid && m_desc_poison |-> m_desc_size == 2'd2 && !m_desc_transparent);

endmodule

bind atw_setup_grid atw_setup_grid_chk u_setup_grid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_tile_valid(s_tile_valid),
    .s_tile_ready(s_tile_ready),
    .m_desc_valid(m_desc_valid),
    .m_desc_ready(m_desc_ready),
    .m_desc_sub_x(m_desc_sub_x),
    .m_desc_sub_y(m_desc_sub_y),
    .m_desc_size(m_desc_size),
    .m_desc_transparent(m_desc_transparent),
    .m_desc_poison(m_desc_poison),
    .m_desc_last_of_tile(m_desc_last_of_tile),
    .m_desc_last_of_band(m_desc_last_of_band),
    .m_desc_key({
      m_desc_eye,
      m_desc_band,
      m_desc_tile_x,
      m_desc_sub_x,
      m_desc_sub_y,
      m_desc_size,
      m_desc_transparent,
      m_desc_poison,
      m_desc_first_of_eye,
      m_desc_last_of_tile,
      m_desc_last_of_band,
      m_desc_g[47:0]
    })
);
