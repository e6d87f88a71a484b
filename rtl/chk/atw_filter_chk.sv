// Bound checker for atw_filter handshakes, order and poisoned or empty lanes.
`include "atw_defines.vh"

module atw_filter_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_texel_valid,
    input logic                      s_texel_ready,
    input logic                      s_texel_eye,
    input logic [   `ATW_BAND_W-1:0] s_texel_band,
    input logic [   `ATW_TILE_W-1:0] s_texel_tile_x,
    input logic [               4:0] s_texel_px,
    input logic [               4:0] s_texel_py,
    input logic                      s_texel_last_of_tile,
    input logic                      s_texel_last_of_band,
    input logic [               1:0] s_texel_lane_valid,
    input logic [               3:0] s_texel_kind,
    input logic [               1:0] s_texel_poison,
    input logic [8*`ATW_TEXEL_W-1:0] s_texel_data,
    input logic [ 2*`ATW_FRAC_W-1:0] s_texel_fx,
    input logic [ 2*`ATW_FRAC_W-1:0] s_texel_fy,
    input logic                      m_pixel_valid,
    input logic                      m_pixel_ready,
    input logic                      m_pixel_eye,
    input logic [   `ATW_BAND_W-1:0] m_pixel_band,
    input logic [   `ATW_TILE_W-1:0] m_pixel_tile_x,
    input logic [               4:0] m_pixel_px,
    input logic [               4:0] m_pixel_py,
    input logic                      m_pixel_last_of_tile,
    input logic                      m_pixel_last_of_band,
    input logic [               1:0] m_pixel_lane_valid,
    input logic [              63:0] m_pixel_data,
    input logic [               1:0] m_pixel_poison
);

  localparam int DEPTH = 8;  // entries inside the unit
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int ENTRY_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 2 + 2 + 2 + 2;

  logic push;
  logic pop;

  assign push = s_texel_valid && s_texel_ready;
  assign pop  = m_pixel_valid && m_pixel_ready;

  // EXPECTED POISON AND BLEND PER LANE
  logic [1:0] expected_poison;
  logic [1:0] expected_blend;

  always_comb begin
    for (int lane_index = 0; lane_index < 2; lane_index++) begin
      expected_poison[lane_index] = s_texel_lane_valid[lane_index] &&
          ((s_texel_kind[2*lane_index+:2] == `ATW_KIND_POISONED) ||
           ((s_texel_kind[2*lane_index+:2] == `ATW_KIND_SAMPLE) && s_texel_poison[lane_index]));
      expected_blend[lane_index] = s_texel_lane_valid[lane_index] &&
          (s_texel_kind[2*lane_index+:2] == `ATW_KIND_SAMPLE) && !s_texel_poison[lane_index];
    end
  end

  // SCOREBOARD
  logic [  ENTRY_W-1:0] queue [DEPTH];
  logic [POINTER_W-1:0] head;
  logic [POINTER_W-1:0] tail;
  logic [  POINTER_W:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        queue[tail] <= {
          s_texel_eye,
          s_texel_band,
          s_texel_tile_x,
          s_texel_px,
          s_texel_py,
          s_texel_last_of_tile,
          s_texel_last_of_band,
          s_texel_lane_valid,
          expected_poison,
          expected_blend
        };
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + (POINTER_W + 1)'(push) - (POINTER_W + 1)'(pop);
    end
  end

  logic [ENTRY_W-3:0] head_fields;
  logic [1:0] head_blend;

  assign {head_fields, head_blend} = queue[head];

  // RESET
  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !s_texel_ready && !m_pixel_valid)
  else $error("atw_filter: handshake active after reset");

  // HANDSHAKES
  a_texel_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_texel_valid && !s_texel_ready |=>
      s_texel_valid && $stable(
      {
        s_texel_eye,
        s_texel_band,
        s_texel_tile_x,
        s_texel_px,
        s_texel_py,
        s_texel_last_of_tile,
        s_texel_last_of_band,
        s_texel_lane_valid,
        s_texel_kind,
        s_texel_poison,
        s_texel_data,
        s_texel_fx,
        s_texel_fy
      }
  ))
  else $error("atw_filter: texel entry dropped or changed before s_texel_ready");

  a_pixel_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_pixel_valid && !m_pixel_ready |=>
      m_pixel_valid && $stable(
      {
        m_pixel_eye,
        m_pixel_band,
        m_pixel_tile_x,
        m_pixel_px,
        m_pixel_py,
        m_pixel_last_of_tile,
        m_pixel_last_of_band,
        m_pixel_lane_valid,
        m_pixel_data,
        m_pixel_poison
      }
  ))
  else $error("atw_filter: pixel dropped or changed before m_pixel_ready");

  // OCCUPANCY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (int'(count) < DEPTH))
  else $error("atw_filter: more than %0d entries inside", DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != 0))
  else $error("atw_filter: pixel without a texel entry");

  // ORDER, FLAGS AND POISON
  a_pixel_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop && (count != 0) |-> head_fields == {
      m_pixel_eye,
      m_pixel_band,
      m_pixel_tile_x,
      m_pixel_px,
      m_pixel_py,
      m_pixel_last_of_tile,
      m_pixel_last_of_band,
      m_pixel_lane_valid,
      m_pixel_poison
  })
  else $error("atw_filter: pixel position, flags or poison differ from its texel entry");

  // A lane that is not blended is transparent black.
  genvar lane;
  generate
    for (lane = 0; lane < 2; lane++) begin : gen_lane
      a_unblended_lane_zero :
      assert property (@(posedge clk) disable iff (!rst_n) pop && (count != 0) && !head_blend[lane]
          |-> m_pixel_data[lane*`ATW_TEXEL_W+:`ATW_TEXEL_W] == '0)
      else $error("atw_filter: lane %0d is not blended but carries colour", lane);

      a_poison_on_valid_lane :
      assert property (@(posedge clk) disable iff (!rst_n) m_pixel_valid && m_pixel_poison[lane]
          |-> m_pixel_lane_valid[lane])
      else $error("atw_filter: poison on empty lane %0d", lane);
    end
  endgenerate

endmodule

bind atw_filter atw_filter_chk u_atw_filter_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_texel_valid       (s_texel_valid),
    .s_texel_ready       (s_texel_ready),
    .s_texel_eye         (s_texel_eye),
    .s_texel_band        (s_texel_band),
    .s_texel_tile_x      (s_texel_tile_x),
    .s_texel_px          (s_texel_px),
    .s_texel_py          (s_texel_py),
    .s_texel_last_of_tile(s_texel_last_of_tile),
    .s_texel_last_of_band(s_texel_last_of_band),
    .s_texel_lane_valid  (s_texel_lane_valid),
    .s_texel_kind        (s_texel_kind),
    .s_texel_poison      (s_texel_poison),
    .s_texel_data        (s_texel_data),
    .s_texel_fx          (s_texel_fx),
    .s_texel_fy          (s_texel_fy),
    .m_pixel_valid       (m_pixel_valid),
    .m_pixel_ready       (m_pixel_ready),
    .m_pixel_eye         (m_pixel_eye),
    .m_pixel_band        (m_pixel_band),
    .m_pixel_tile_x      (m_pixel_tile_x),
    .m_pixel_px          (m_pixel_px),
    .m_pixel_py          (m_pixel_py),
    .m_pixel_last_of_tile(m_pixel_last_of_tile),
    .m_pixel_last_of_band(m_pixel_last_of_band),
    .m_pixel_lane_valid  (m_pixel_lane_valid),
    .m_pixel_data        (m_pixel_data),
    .m_pixel_poison      (m_pixel_poison)
);
