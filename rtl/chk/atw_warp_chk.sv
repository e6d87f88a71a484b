// Bound checker for atw_warp handshakes, pair order and lane contents.
`include "atw_defines.vh"

module atw_warp_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_desc_valid,
    input logic                      s_desc_ready,
    input logic                      s_desc_eye,
    input logic [   `ATW_BAND_W-1:0] s_desc_band,
    input logic [   `ATW_TILE_W-1:0] s_desc_tile_x,
    input logic [               1:0] s_desc_sub_x,
    input logic [               1:0] s_desc_sub_y,
    input logic [               1:0] s_desc_size,
    input logic                      s_desc_transparent,
    input logic                      s_desc_poison,
    input logic                      s_desc_first_of_eye,
    input logic                      s_desc_last_of_tile,
    input logic                      s_desc_last_of_band,
    input logic [      `ATW_G_W-1:0] s_desc_g,
    input logic                      m_pair_valid,
    input logic                      m_pair_ready,
    input logic                      m_pair_eye,
    input logic [   `ATW_BAND_W-1:0] m_pair_band,
    input logic [   `ATW_TILE_W-1:0] m_pair_tile_x,
    input logic [               4:0] m_pair_px,
    input logic [               4:0] m_pair_py,
    input logic                      m_pair_first_of_eye,
    input logic                      m_pair_last_of_tile,
    input logic                      m_pair_last_of_band,
    input logic [               3:0] m_pair_kind,
    input logic [2*`ATW_COORD_W-1:0] m_pair_x0,
    input logic [2*`ATW_COORD_W-1:0] m_pair_y0,
    input logic [ 2*`ATW_FRAC_W-1:0] m_pair_fx,
    input logic [ 2*`ATW_FRAC_W-1:0] m_pair_fy,
    input logic [               1:0] m_pair_x_clamp,
    input logic [               1:0] m_pair_y_clamp
);

  localparam int DEPTH = 8;  // descriptors accepted and not yet fully emitted
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int ENTRY_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 2 + 2 + 2 + 5;

  logic desc_push;
  logic pair_pop;

  assign desc_push = s_desc_valid && s_desc_ready;
  assign pair_pop  = m_pair_valid && m_pair_ready;

  // DESCRIPTOR QUEUE
  logic [ENTRY_W-1:0] queue[DEPTH];
  logic [POINTER_W-1:0] head;
  logic [POINTER_W-1:0] tail;
  logic [POINTER_W:0] count;
  logic [9:0] pair_count;  // pairs of the head descriptor already emitted

  logic head_eye;
  logic [`ATW_BAND_W-1:0] head_band;
  logic [`ATW_TILE_W-1:0] head_tile_x;
  logic [1:0] head_sub_x;
  logic [1:0] head_sub_y;
  logic [1:0] head_size;
  logic head_transparent;
  logic head_poison;
  logic head_first_of_eye;
  logic head_last_of_tile;
  logic head_last_of_band;

  assign {head_eye,
          head_band,
          head_tile_x,
          head_sub_x,
          head_sub_y,
          head_size,
          head_transparent,
          head_poison,
          head_first_of_eye,
          head_last_of_tile,
          head_last_of_band} = queue[head];

  logic [9:0] total_pairs;
  logic [9:0] column;
  logic [9:0] row;
  logic [4:0] expected_px;
  logic [4:0] expected_py;
  logic first_pair;
  logic last_pair;

  assign total_pairs = 10'd32 << (2 * head_size);
  assign column = pair_count & ((10'd4 << head_size) - 10'd1);
  assign row = pair_count >> (2 + head_size);
  assign expected_px = 5'(8 * head_sub_x + 2 * column);
  assign expected_py = 5'(8 * head_sub_y + row);
  assign first_pair = (pair_count == 10'd0);
  assign last_pair = (pair_count == total_pairs - 10'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      pair_count <= '0;
    end else begin
      if (desc_push) begin
        queue[tail] <= {
          s_desc_eye,
          s_desc_band,
          s_desc_tile_x,
          s_desc_sub_x,
          s_desc_sub_y,
          s_desc_size,
          s_desc_transparent,
          s_desc_poison,
          s_desc_first_of_eye,
          s_desc_last_of_tile,
          s_desc_last_of_band
        };
        tail <= tail + 1'b1;
      end
      if (pair_pop) begin
        if (last_pair) begin
          head       <= head + 1'b1;
          pair_count <= '0;
        end else begin
          pair_count <= pair_count + 1'b1;
        end
      end
      count <= count + (POINTER_W + 1)'(desc_push) - (POINTER_W + 1)'(pair_pop && last_pair);
    end
  end

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_desc_ready && !m_pair_valid)
  else $error("atw_warp: handshake active after reset");

  // HANDSHAKES
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_desc_valid && !s_desc_ready |=>
      s_desc_valid && $stable(
      {
        s_desc_eye,
        s_desc_band,
        s_desc_tile_x,
        s_desc_sub_x,
        s_desc_sub_y,
        s_desc_size,
        s_desc_transparent,
        s_desc_poison,
        s_desc_first_of_eye,
        s_desc_last_of_tile,
        s_desc_last_of_band,
        s_desc_g
      }
  ))
  else $error("atw_warp: descriptor dropped or changed before s_desc_ready");

  a_pair_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_pair_valid && !m_pair_ready |=>
      m_pair_valid && $stable(
      {
        m_pair_eye,
        m_pair_band,
        m_pair_tile_x,
        m_pair_px,
        m_pair_py,
        m_pair_first_of_eye,
        m_pair_last_of_tile,
        m_pair_last_of_band,
        m_pair_kind,
        m_pair_x0,
        m_pair_y0,
        m_pair_fx,
        m_pair_fy,
        m_pair_x_clamp,
        m_pair_y_clamp
      }
  ))
  else $error("atw_warp: pair dropped or changed before m_pair_ready");

  // DESCRIPTOR QUEUE LIMITS
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> (int'(count) < DEPTH))
  else $error("atw_warp: more than %0d descriptors in flight", DEPTH);

  a_pair_has_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) pair_pop |-> (count != 0))
  else $error("atw_warp: pair without an accepted descriptor");

  // PAIR ORDER
  a_px_even :
  assert property (@(posedge clk) disable iff (!rst_n) m_pair_valid |-> !m_pair_px[0])
  else $error("atw_warp: odd px %0d", m_pair_px);

  a_pair_in_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n) pair_pop && (count != 0) |->
      (m_pair_px == expected_px) && (m_pair_py == expected_py) && (m_pair_eye == head_eye) &&
      (m_pair_band == head_band) && (m_pair_tile_x == head_tile_x))
  else
    $error(
        "atw_warp: pair at (%0d, %0d), expected (%0d, %0d) of its descriptor",
        m_pair_px,
        m_pair_py,
        expected_px,
        expected_py
    );

  a_pair_flags :
  assert property (@(posedge clk) disable iff (!rst_n) pair_pop && (count != 0) |->
      (m_pair_first_of_eye == (head_first_of_eye && first_pair)) &&
      (m_pair_last_of_tile == (head_last_of_tile && last_pair)) &&
      (m_pair_last_of_band == (head_last_of_band && last_pair)))
  else $error("atw_warp: first or last flag on the wrong pair");

  // LANE CONTENTS
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane++) begin : gen_lane
      logic [1:0] kind;
      logic sample;

      assign kind   = m_pair_kind[2*lane+:2];
      assign sample = (kind == `ATW_KIND_SAMPLE);

      a_non_sample_zero :
      assert property (@(posedge clk) disable iff (!rst_n) m_pair_valid && !sample |->
          (m_pair_x0[lane*`ATW_COORD_W+:`ATW_COORD_W] == '0) &&
          (m_pair_y0[lane*`ATW_COORD_W+:`ATW_COORD_W] == '0) &&
          (m_pair_fx[lane*`ATW_FRAC_W+:`ATW_FRAC_W] == '0) &&
          (m_pair_fy[lane*`ATW_FRAC_W+:`ATW_FRAC_W] == '0) && !m_pair_x_clamp[lane] &&
          !m_pair_y_clamp[lane])
      else $error("atw_warp: lane %0d of kind %0d carries a coordinate", lane, kind);

      a_poisoned_descriptor :
      assert property (@(posedge clk) disable iff (!rst_n) pair_pop && (count != 0) && head_poison
          |-> (kind == `ATW_KIND_POISONED) || (kind == `ATW_KIND_OFF_FRAME))
      else $error("atw_warp: lane %0d of a poisoned descriptor has kind %0d", lane, kind);

      a_transparent_descriptor :
      assert property (@(posedge clk) disable iff (!rst_n)
          pair_pop && (count != 0) && head_transparent && !head_poison |->
          (kind == `ATW_KIND_TRANSPARENT) || (kind == `ATW_KIND_OFF_FRAME))
      else $error("atw_warp: lane %0d of a transparent descriptor has kind %0d", lane, kind);
    end
  endgenerate

endmodule

bind atw_warp atw_warp_chk u_atw_warp_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_desc_valid       (s_desc_valid),
    .s_desc_ready       (s_desc_ready),
    .s_desc_eye         (s_desc_eye),
    .s_desc_band        (s_desc_band),
    .s_desc_tile_x      (s_desc_tile_x),
    .s_desc_sub_x       (s_desc_sub_x),
    .s_desc_sub_y       (s_desc_sub_y),
    .s_desc_size        (s_desc_size),
    .s_desc_transparent (s_desc_transparent),
    .s_desc_poison      (s_desc_poison),
    .s_desc_first_of_eye(s_desc_first_of_eye),
    .s_desc_last_of_tile(s_desc_last_of_tile),
    .s_desc_last_of_band(s_desc_last_of_band),
    .s_desc_g           (s_desc_g),
    .m_pair_valid       (m_pair_valid),
    .m_pair_ready       (m_pair_ready),
    .m_pair_eye         (m_pair_eye),
    .m_pair_band        (m_pair_band),
    .m_pair_tile_x      (m_pair_tile_x),
    .m_pair_px          (m_pair_px),
    .m_pair_py          (m_pair_py),
    .m_pair_first_of_eye(m_pair_first_of_eye),
    .m_pair_last_of_tile(m_pair_last_of_tile),
    .m_pair_last_of_band(m_pair_last_of_band),
    .m_pair_kind        (m_pair_kind),
    .m_pair_x0          (m_pair_x0),
    .m_pair_y0          (m_pair_y0),
    .m_pair_fx          (m_pair_fx),
    .m_pair_fy          (m_pair_fy),
    .m_pair_x_clamp     (m_pair_x_clamp),
    .m_pair_y_clamp     (m_pair_y_clamp)
);
