// Block-level invariants: one configuration per band, tile order, reads inside the buffers.
`include "atw_defines.vh"

module atw_invariants_chk #(
    parameter int AXI_ADDR_WIDTH  = 40,
    parameter int MAX_READ_BURSTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic engine_rst_n,

    // Configuration
    input logic [                11:0] cfg_out_width,
    input logic [                11:0] cfg_out_height,
    input logic [ 2*`ATW_MATRIX_W-1:0] cfg_a,
    input logic [ 2*`ATW_MATRIX_W-1:0] cfg_b,
    input logic [2*AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input logic [  2*`ATW_COORD_W-1:0] cfg_src_height,
    input logic [  2*`ATW_PITCH_W-1:0] cfg_src_pitch,
    input logic [2*AXI_ADDR_WIDTH-1:0] cfg_plane_base,
    input logic [2*AXI_ADDR_WIDTH-1:0] cfg_out_base,
    input logic [  2*`ATW_PITCH_W-1:0] cfg_out_pitch,
    input logic                        pipeline_idle,

    // Tiles leaving the filter
    input logic                   pixel_valid,
    input logic                   pixel_ready,
    input logic                   pixel_eye,
    input logic [`ATW_BAND_W-1:0] pixel_band,
    input logic [`ATW_TILE_W-1:0] pixel_tile_x,
    input logic                   pixel_last_of_tile,
    input logic                   pixel_last_of_band,

    // Reads
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_arid,
    input logic [       AXI_ADDR_WIDTH-1:0] m_axi_araddr
);

  localparam int AW = AXI_ADDR_WIDTH;

  // ONE CONFIGURATION PER BAND
  // The active set may change only while no band is in flight.
  localparam int KEY_W = 24 + 4 * `ATW_MATRIX_W + 2 * `ATW_COORD_W + 4 * `ATW_PITCH_W + 6 * AW;

  logic [KEY_W-1:0] config_key;

  assign config_key = {
    cfg_out_width,
    cfg_out_height,
    cfg_a,
    cfg_b,
    cfg_src_base,
    cfg_src_height,
    cfg_src_pitch,
    cfg_plane_base,
    cfg_out_base,
    cfg_out_pitch
  };

  a_config_stable_in_band :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      pipeline_idle
  ) && !pipeline_idle |-> $stable(
      config_key
  ))
  else $error("atw_top: active configuration changed while a band was in flight");

  // TILE ORDER
  // Within a band the tiles finish left eye first, each eye in increasing column, and the
  // band ends with the right eye's last column.
  logic [6:0] tiles_x;
  logic       expect_band_start_reg;
  logic       expect_eye_reg;
  logic [5:0] expect_x_reg;
  logic [5:0] band_reg;
  logic       tile_done;

  assign tiles_x   = 7'((cfg_out_width + 12'd31) >> 5);
  assign tile_done = pixel_valid && pixel_ready && pixel_last_of_tile;

  // The order restarts with the engine, because an abort drops the bands in flight.
  always_ff @(posedge clk) begin
    if (!engine_rst_n) begin
      expect_band_start_reg <= 1'b1;
      expect_eye_reg        <= 1'b0;
      expect_x_reg          <= '0;
      band_reg              <= '0;
    end else if (tile_done) begin
      expect_band_start_reg <= 1'b0;
      band_reg              <= pixel_band;
      if (pixel_last_of_band) begin
        expect_band_start_reg <= 1'b1;
        expect_eye_reg        <= 1'b0;
        expect_x_reg          <= '0;
      end else if (7'(pixel_tile_x) + 7'd1 == tiles_x) begin
        expect_eye_reg <= 1'b1;
        expect_x_reg   <= '0;
      end else begin
        expect_x_reg <= pixel_tile_x + 6'd1;
      end
    end
  end

  a_tile_in_display_order :
  assert property (@(posedge clk) disable iff (!engine_rst_n)
      tile_done |-> (pixel_eye == expect_eye_reg) && (pixel_tile_x == expect_x_reg)
                    && (expect_band_start_reg || (pixel_band == band_reg)))
  else
    $error(
        "atw_top: tile eye %0d column %0d of band %0d finished out of order",
        pixel_eye,
        pixel_tile_x,
        pixel_band
    );

  a_band_ends_with_last_tile :
  assert property (@(posedge clk) disable iff (!engine_rst_n)
      tile_done && pixel_last_of_band |-> pixel_eye && (7'(pixel_tile_x) + 7'd1 == tiles_x))
  else $error("atw_top: band %0d ended before its right eye's last tile", pixel_band);

  // READS INSIDE THE BUFFERS
  // A plane-record read lies inside either eye's record array, a line fill inside either
  // eye's buffer.
  logic [5:0] bands;
  logic [6:0] record_bursts;
  logic       ar_fire;
  logic       is_plane;
  logic [1:0] in_plane;
  logic [1:0] in_source;

  assign bands         = 6'((cfg_out_height + 12'd31) >> 5);
  assign record_bursts = (tiles_x + 7'd3) >> 2;
  assign ar_fire       = m_axi_arvalid && m_axi_arready;
  assign is_plane      = (m_axi_arid == ($clog2(MAX_READ_BURSTS) + 1)'(MAX_READ_BURSTS));

  always_comb begin
    for (int eye = 0; eye < 2; eye++) begin
      logic [AW+8:0] plane_end;
      logic [AW+8:0] source_end;
      logic [  12:0] block_rows;
      block_rows = (13'(cfg_src_height[eye*`ATW_COORD_W+:`ATW_COORD_W]) + 13'd7) >> 3;
      plane_end = (AW + 9)'(cfg_plane_base[eye*AW+:AW]) + (AW + 9)'(64 * record_bursts * bands);
      source_end = (AW + 9)'(cfg_src_base[eye*AW+:AW])
          + (AW + 9)'(cfg_src_pitch[eye*`ATW_PITCH_W+:`ATW_PITCH_W])
          * (AW + 9)'(block_rows);
      in_plane[eye] = (m_axi_araddr >= cfg_plane_base[eye*AW+:AW])
          && ((AW + 9)'(m_axi_araddr) + (AW + 9)'(64) <= plane_end);
      in_source[eye] = (m_axi_araddr >= cfg_src_base[eye*AW+:AW])
          && ((AW + 9)'(m_axi_araddr) + (AW + 9)'(64) <= source_end);
    end
  end

  a_plane_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && is_plane |-> |in_plane)
  else $error("atw_top: plane-record read at %h outside both record arrays", m_axi_araddr);

  a_fill_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire && !is_plane |-> |in_source)
  else $error("atw_top: line fill at %h outside both eye buffers", m_axi_araddr);

endmodule

bind atw_top atw_invariants_chk #(
    .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_invariants_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .engine_rst_n      (engine_rst_n),
    .cfg_out_width     (cfg_out_width),
    .cfg_out_height    (cfg_out_height),
    .cfg_a             (cfg_a),
    .cfg_b             (cfg_b),
    .cfg_src_base      (cfg_src_base),
    .cfg_src_height    (cfg_src_height),
    .cfg_src_pitch     (cfg_src_pitch),
    .cfg_plane_base    (cfg_plane_base),
    .cfg_out_base      (cfg_out_base),
    .cfg_out_pitch     (cfg_out_pitch),
    .pipeline_idle     (pipeline_idle),
    .pixel_valid       (pixel_valid),
    .pixel_ready       (pixel_ready),
    .pixel_eye         (pixel_eye),
    .pixel_band        (pixel_band),
    .pixel_tile_x      (pixel_tile_x),
    .pixel_last_of_tile(pixel_last_of_tile),
    .pixel_last_of_band(pixel_last_of_band),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr)
);
