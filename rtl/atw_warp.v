// Warp of sub-tile descriptors into pixel pairs with texel coordinates and fractions.
`include "atw_defines.vh"

module atw_warp (
    input clk,
    input rst_n,

    // Active configuration
    input [              11:0] cfg_out_width,
    input [              11:0] cfg_out_height,
    input [2*`ATW_COORD_W-1:0] cfg_src_width,
    input [2*`ATW_COORD_W-1:0] cfg_src_height,

    // Descriptors from setup
    input                    s_desc_valid,
    output                   s_desc_ready,
    input                    s_desc_eye,
    input  [`ATW_BAND_W-1:0] s_desc_band,
    input  [`ATW_TILE_W-1:0] s_desc_tile_x,
    input  [            1:0] s_desc_sub_x,
    input  [            1:0] s_desc_sub_y,
    input  [            1:0] s_desc_size,
    input                    s_desc_transparent,
    input                    s_desc_poison,
    input                    s_desc_first_of_eye,
    input                    s_desc_last_of_tile,
    input                    s_desc_last_of_band,
    input  [   `ATW_G_W-1:0] s_desc_g,

    // Pixel pairs to the texel cache
    output                      m_pair_valid,
    input                       m_pair_ready,
    output                      m_pair_eye,
    output [   `ATW_BAND_W-1:0] m_pair_band,
    output [   `ATW_TILE_W-1:0] m_pair_tile_x,
    output [               4:0] m_pair_px,
    output [               4:0] m_pair_py,
    output                      m_pair_first_of_eye,
    output                      m_pair_last_of_tile,
    output                      m_pair_last_of_band,
    output [               3:0] m_pair_kind,
    output [2*`ATW_COORD_W-1:0] m_pair_x0,
    output [2*`ATW_COORD_W-1:0] m_pair_y0,
    output [ 2*`ATW_FRAC_W-1:0] m_pair_fx,
    output [ 2*`ATW_FRAC_W-1:0] m_pair_fy,
    output [               1:0] m_pair_x_clamp,
    output [               1:0] m_pair_y_clamp
);

  localparam integer ACC_W = `ATW_ACC_W;
  localparam integer COORD_W = `ATW_COORD_W;
  localparam integer FRAC_W = `ATW_FRAC_W;
  localparam integer COORD_Q_W = 24;  // projected coordinate, 8 fraction bits
  localparam integer PROJECT_LATENCY = 15;  // must equal the latency of atw_project
  localparam integer DESC_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 2 + 2 + 2 + 5 + `ATW_G_W;
  localparam integer SIDE_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 3 + 2 + 2;
  localparam integer PAIR_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 3 + 4 +
      4 * COORD_W + 4 * FRAC_W + 4;

  // DESCRIPTOR BUFFER
  wire                   desc_valid;
  wire                   desc_ready;
  wire                   desc_eye;
  wire [`ATW_BAND_W-1:0] desc_band;
  wire [`ATW_TILE_W-1:0] desc_tile_x;
  wire [            1:0] desc_sub_x;
  wire [            1:0] desc_sub_y;
  wire [            1:0] desc_size;
  wire                   desc_transparent;
  wire                   desc_poison;
  wire                   desc_first_of_eye;
  wire                   desc_last_of_tile;
  wire                   desc_last_of_band;
  wire [   `ATW_G_W-1:0] desc_g;

  atw_skid #(
      .WIDTH(DESC_W)
  ) u_desc_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_desc_valid),
      .s_ready(s_desc_ready),
      .s_data({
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
      }),
      .m_valid(desc_valid),
      .m_ready(desc_ready),
      .m_data({
        desc_eye,
        desc_band,
        desc_tile_x,
        desc_sub_x,
        desc_sub_y,
        desc_size,
        desc_transparent,
        desc_poison,
        desc_first_of_eye,
        desc_last_of_tile,
        desc_last_of_band,
        desc_g
      })
  );

  // PIPELINE ADVANCE
  // The whole pipeline moves when the output buffer can take one more pair. Its ready is a flop,
  // so no path runs from m_pair_ready into the pipeline.
  wire                   advance;

  // WALK AND EVALUATE
  wire                   walk_valid;
  wire                   walk_eye;
  wire [`ATW_BAND_W-1:0] walk_band;
  wire [`ATW_TILE_W-1:0] walk_tile_x;
  wire [            4:0] walk_px;
  wire [            4:0] walk_py;
  wire                   walk_first_of_eye;
  wire                   walk_last_of_tile;
  wire                   walk_last_of_band;
  wire [            1:0] walk_off_frame;
  wire                   walk_poison;
  wire                   walk_transparent;
  wire [    2*ACC_W-1:0] walk_u;
  wire [    2*ACC_W-1:0] walk_v;
  wire [    2*ACC_W-1:0] walk_w;

  atw_warp_walk u_walk (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (advance),
      .cfg_out_width      (cfg_out_width),
      .cfg_out_height     (cfg_out_height),
      .s_desc_valid       (desc_valid),
      .s_desc_ready       (desc_ready),
      .s_desc_eye         (desc_eye),
      .s_desc_band        (desc_band),
      .s_desc_tile_x      (desc_tile_x),
      .s_desc_sub_x       (desc_sub_x),
      .s_desc_sub_y       (desc_sub_y),
      .s_desc_size        (desc_size),
      .s_desc_transparent (desc_transparent),
      .s_desc_poison      (desc_poison),
      .s_desc_first_of_eye(desc_first_of_eye),
      .s_desc_last_of_tile(desc_last_of_tile),
      .s_desc_last_of_band(desc_last_of_band),
      .s_desc_g           (desc_g),
      .pair_valid         (walk_valid),
      .pair_eye           (walk_eye),
      .pair_band          (walk_band),
      .pair_tile_x        (walk_tile_x),
      .pair_px            (walk_px),
      .pair_py            (walk_py),
      .pair_first_of_eye  (walk_first_of_eye),
      .pair_last_of_tile  (walk_last_of_tile),
      .pair_last_of_band  (walk_last_of_band),
      .pair_off_frame     (walk_off_frame),
      .pair_poison        (walk_poison),
      .pair_transparent   (walk_transparent),
      .pair_u             (walk_u),
      .pair_v             (walk_v),
      .pair_w             (walk_w)
  );

  // PROJECTION, ONE PIPELINE PER LANE
  wire [            1:0] project_valid;
  wire [            1:0] project_front;
  wire [2*COORD_Q_W-1:0] project_uq;
  wire [2*COORD_Q_W-1:0] project_vq;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : gen_project
      atw_project u_project (
          .clk      (clk),
          .rst_n    (rst_n),
          .enable   (advance),
          .in_valid (walk_valid),
          .in_u     (walk_u[lane*ACC_W+:ACC_W]),
          .in_v     (walk_v[lane*ACC_W+:ACC_W]),
          .in_w     (walk_w[lane*ACC_W+:ACC_W]),
          .out_valid(project_valid[lane]),
          .out_front(project_front[lane]),
          .out_uq   (project_uq[lane*COORD_Q_W+:COORD_Q_W]),
          .out_vq   (project_vq[lane*COORD_Q_W+:COORD_Q_W])
      );
    end
  endgenerate

  // SIDEBAND DELAY
  reg     [SIDE_W-1:0] side_reg[0:PROJECT_LATENCY-1];
  integer              stage;

  always @(posedge clk) begin
    if (advance) begin
      side_reg[0] <= {
        walk_eye,
        walk_band,
        walk_tile_x,
        walk_px,
        walk_py,
        walk_first_of_eye,
        walk_last_of_tile,
        walk_last_of_band,
        walk_off_frame,
        walk_poison,
        walk_transparent
      };
      for (stage = 1; stage < PROJECT_LATENCY; stage = stage + 1) begin
        side_reg[stage] <= side_reg[stage-1];
      end
    end
  end

  wire                   side_eye;
  wire [`ATW_BAND_W-1:0] side_band;
  wire [`ATW_TILE_W-1:0] side_tile_x;
  wire [            4:0] side_px;
  wire [            4:0] side_py;
  wire                   side_first_of_eye;
  wire                   side_last_of_tile;
  wire                   side_last_of_band;
  wire [            1:0] side_off_frame;
  wire                   side_poison;
  wire                   side_transparent;

  assign {side_eye,
          side_band,
          side_tile_x,
          side_px,
          side_py,
          side_first_of_eye,
          side_last_of_tile,
          side_last_of_band,
          side_off_frame,
          side_poison,
          side_transparent} = side_reg[PROJECT_LATENCY-1];

  // SAMPLING
  wire [COORD_W-1:0] src_width = side_eye ? cfg_src_width[COORD_W+:COORD_W] :
      cfg_src_width[0+:COORD_W];
  wire [COORD_W-1:0] src_height = side_eye ? cfg_src_height[COORD_W+:COORD_W] :
      cfg_src_height[0+:COORD_W];
  wire [COORD_W-1:0] last_x = src_width - 1'b1;
  wire [COORD_W-1:0] last_y = src_height - 1'b1;

  wire [3:0] kind;
  wire [2*COORD_W-1:0] x0;
  wire [2*COORD_W-1:0] y0;
  wire [2*FRAC_W-1:0] fx;
  wire [2*FRAC_W-1:0] fy;
  wire [1:0] x_clamp;
  wire [1:0] y_clamp;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : gen_sample
      wire [COORD_Q_W-1:0] uq = project_uq[lane*COORD_Q_W+:COORD_Q_W];
      wire [COORD_Q_W-1:0] vq = project_vq[lane*COORD_Q_W+:COORD_Q_W];

      // 0 <= uq <= 256 (SRC_WIDTH - 1), the same for vq
      wire inside_x = !uq[COORD_Q_W-1] && (uq[COORD_Q_W-2:0] <= {3'b000, last_x, 8'h00});
      wire inside_y = !vq[COORD_Q_W-1] && (vq[COORD_Q_W-2:0] <= {3'b000, last_y, 8'h00});
      wire in_source = project_front[lane] && inside_x && inside_y;

      reg [1:0] lane_kind;

      always @(*) begin
        if (side_off_frame[lane]) begin
          lane_kind = `ATW_KIND_OFF_FRAME;
        end else if (side_poison) begin
          lane_kind = `ATW_KIND_POISONED;
        end else if (side_transparent || !in_source) begin
          lane_kind = `ATW_KIND_TRANSPARENT;
        end else begin
          lane_kind = `ATW_KIND_SAMPLE;
        end
      end

      wire sample = (lane_kind == `ATW_KIND_SAMPLE);
      wire [COORD_W-1:0] lane_x0 = uq[FRAC_W+:COORD_W];
      wire [COORD_W-1:0] lane_y0 = vq[FRAC_W+:COORD_W];

      assign kind[lane*2+:2] = lane_kind;
      assign x0[lane*COORD_W+:COORD_W] = sample ? lane_x0 : {COORD_W{1'b0}};
      assign y0[lane*COORD_W+:COORD_W] = sample ? lane_y0 : {COORD_W{1'b0}};
      assign fx[lane*FRAC_W+:FRAC_W] = sample ? uq[FRAC_W-1:0] : {FRAC_W{1'b0}};
      assign fy[lane*FRAC_W+:FRAC_W] = sample ? vq[FRAC_W-1:0] : {FRAC_W{1'b0}};
      assign x_clamp[lane] = sample && (lane_x0 == last_x);
      assign y_clamp[lane] = sample && (lane_y0 == last_y);
    end
  endgenerate

  // OUTPUT BUFFER
  atw_skid #(
      .WIDTH(PAIR_W)
  ) u_pair_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(&project_valid),
      .s_ready(advance),
      .s_data({
        side_eye,
        side_band,
        side_tile_x,
        side_px,
        side_py,
        side_first_of_eye,
        side_last_of_tile,
        side_last_of_band,
        kind,
        x0,
        y0,
        fx,
        fy,
        x_clamp,
        y_clamp
      }),
      .m_valid(m_pair_valid),
      .m_ready(m_pair_ready),
      .m_data({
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
      })
  );

endmodule
