// Bilinear blend of two pixels per clock.
`include "atw_defines.vh"

module atw_filter (
    input clk,
    input rst_n,

    // Texel entries from the cache
    input                       s_texel_valid,
    output                      s_texel_ready,
    input                       s_texel_eye,
    input  [   `ATW_BAND_W-1:0] s_texel_band,
    input  [   `ATW_TILE_W-1:0] s_texel_tile_x,
    input  [               4:0] s_texel_px,
    input  [               4:0] s_texel_py,
    input                       s_texel_last_of_tile,
    input                       s_texel_last_of_band,
    input  [               1:0] s_texel_lane_valid,
    input  [               3:0] s_texel_kind,
    input  [               1:0] s_texel_poison,
    input  [8*`ATW_TEXEL_W-1:0] s_texel_data,
    input  [ 2*`ATW_FRAC_W-1:0] s_texel_fx,
    input  [ 2*`ATW_FRAC_W-1:0] s_texel_fy,

    // Filtered pixels to the write unit
    output                   m_pixel_valid,
    input                    m_pixel_ready,
    output                   m_pixel_eye,
    output [`ATW_BAND_W-1:0] m_pixel_band,
    output [`ATW_TILE_W-1:0] m_pixel_tile_x,
    output [            4:0] m_pixel_px,
    output [            4:0] m_pixel_py,
    output                   m_pixel_last_of_tile,
    output                   m_pixel_last_of_band,
    output [            1:0] m_pixel_lane_valid,
    output [           63:0] m_pixel_data,
    output [            1:0] m_pixel_poison
);

  localparam integer TEXEL_W = `ATW_TEXEL_W;
  localparam integer FRAC_W = `ATW_FRAC_W;
  localparam integer CHANNEL_W = 8;
  localparam integer CHANNELS = TEXEL_W / CHANNEL_W;
  localparam integer WEIGHT_W = FRAC_W + 1;  // 256 - f reaches 256
  localparam integer ROW_W = CHANNEL_W + FRAC_W;  // one row blend, at most 255 * 256
  localparam integer SUM_W = ROW_W + FRAC_W + 1;
  localparam integer LOW_WEIGHT_W = 5;  // weight bits of the low part product
  localparam integer HIGH_WEIGHT_W = WEIGHT_W - LOW_WEIGHT_W;
  localparam [WEIGHT_W-1:0] FULL_WEIGHT = 9'd256;
  localparam [SUM_W-1:0] ROUNDING = 25'h000_8000;
  localparam integer SIDE_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 5 + 5 + 2 + 2;
  localparam integer PIXEL_W = SIDE_W + 2 * TEXEL_W + 2;

  // PIPELINE ADVANCE
  // Every stage moves when the output buffer can take one more entry. That ready is a flop and
  // is also the input ready.
  wire advance;
  wire take = s_texel_valid && advance;

  // LANE DECISIONS
  reg  [1:0] blend;
  reg  [1:0] poison;
  integer    lane_index;

  always @(*) begin
    for (lane_index = 0; lane_index < 2; lane_index = lane_index + 1) begin
      blend[lane_index] = s_texel_lane_valid[lane_index] &&
          (s_texel_kind[2*lane_index+:2] == `ATW_KIND_SAMPLE) && !s_texel_poison[lane_index];
      poison[lane_index] = s_texel_lane_valid[lane_index] &&
          ((s_texel_kind[2*lane_index+:2] == `ATW_KIND_POISONED) ||
           ((s_texel_kind[2*lane_index+:2] == `ATW_KIND_SAMPLE) && s_texel_poison[lane_index]));
    end
  end

  // VALID CHAIN
  reg valid_1_reg;
  reg valid_2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
    end else if (advance) begin
      valid_1_reg <= take;
      valid_2_reg <= valid_1_reg;
    end
  end

  // SIDEBAND
  reg [SIDE_W-1:0] side_1_reg;
  reg [SIDE_W-1:0] side_2_reg;
  reg [       1:0] blend_1_reg;
  reg [       1:0] blend_2_reg;
  reg [       1:0] poison_1_reg;
  reg [       1:0] poison_2_reg;

  always @(posedge clk) begin
    if (advance) begin
      side_1_reg <= {
        s_texel_eye,
        s_texel_band,
        s_texel_tile_x,
        s_texel_px,
        s_texel_py,
        s_texel_last_of_tile,
        s_texel_last_of_band,
        s_texel_lane_valid
      };
      side_2_reg <= side_1_reg;
      blend_1_reg <= blend;
      blend_2_reg <= blend_1_reg;
      poison_1_reg <= poison;
      poison_2_reg <= poison_1_reg;
    end
  end

  // BLEND PER LANE AND CHANNEL
  wire [2*TEXEL_W-1:0] pixels;

  genvar lane;
  genvar channel;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : gen_lane
      wire [  FRAC_W-1:0] fx = s_texel_fx[lane*FRAC_W+:FRAC_W];
      wire [  FRAC_W-1:0] fy = s_texel_fy[lane*FRAC_W+:FRAC_W];
      wire [WEIGHT_W-1:0] fx_weight = {1'b0, fx};
      wire [WEIGHT_W-1:0] fx_rest = FULL_WEIGHT - fx_weight;

      wire [WEIGHT_W-1:0] fy_weight = {1'b0, fy};
      wire [WEIGHT_W-1:0] fy_rest = FULL_WEIGHT - fy_weight;

      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : gen_channel
        localparam integer BASE = lane * 4 * TEXEL_W + channel * CHANNEL_W;

        wire [CHANNEL_W-1:0] t00 = s_texel_data[BASE+:CHANNEL_W];
        wire [CHANNEL_W-1:0] t10 = s_texel_data[BASE+TEXEL_W+:CHANNEL_W];
        wire [CHANNEL_W-1:0] t01 = s_texel_data[BASE+2*TEXEL_W+:CHANNEL_W];
        wire [CHANNEL_W-1:0] t11 = s_texel_data[BASE+3*TEXEL_W+:CHANNEL_W];

        // Stage 1: blend along x
        // Each channel holds its own copy of the y weights, which keeps their fan-out to one
        // multiplier.
        reg [ROW_W-1:0] top_1_reg;
        reg [ROW_W-1:0] bottom_1_reg;
        (* keep *)
        reg [WEIGHT_W-1:0] fy_weight_1_reg;
        (* keep *)
        reg [WEIGHT_W-1:0] fy_rest_1_reg;

        always @(posedge clk) begin
          if (advance) begin
            top_1_reg       <= t00 * fx_rest + t10 * fx_weight;
            bottom_1_reg    <= t01 * fx_rest + t11 * fx_weight;
            fy_weight_1_reg <= fy_weight;
            fy_rest_1_reg   <= fy_rest;
          end
        end

        // Stage 2: weight the rows
        // Each row is multiplied by the low and the high bits of its weight apart, and stage 3
        // adds the parts. A whole 16x9 product left stage 2 with almost no slack.
        reg [ ROW_W+LOW_WEIGHT_W-1:0] top_low_2_reg;
        reg [ROW_W+HIGH_WEIGHT_W-1:0] top_high_2_reg;
        reg [ ROW_W+LOW_WEIGHT_W-1:0] bottom_low_2_reg;
        reg [ROW_W+HIGH_WEIGHT_W-1:0] bottom_high_2_reg;

        always @(posedge clk) begin
          if (advance) begin
            top_low_2_reg     <= top_1_reg * fy_rest_1_reg[0+:LOW_WEIGHT_W];
            top_high_2_reg    <= top_1_reg * fy_rest_1_reg[LOW_WEIGHT_W+:HIGH_WEIGHT_W];
            bottom_low_2_reg  <= bottom_1_reg * fy_weight_1_reg[0+:LOW_WEIGHT_W];
            bottom_high_2_reg <= bottom_1_reg * fy_weight_1_reg[LOW_WEIGHT_W+:HIGH_WEIGHT_W];
          end
        end

        // Stage 3: sum and round, into the output buffer
        // The low 16 bits are rounded off here.
        wire [SUM_W-1:0] top_low = {{(SUM_W - ROW_W - LOW_WEIGHT_W) {1'b0}}, top_low_2_reg};
        wire [SUM_W-1:0] top_high = {top_high_2_reg, {LOW_WEIGHT_W{1'b0}}};
        wire [SUM_W-1:0] bottom_low = {{(SUM_W - ROW_W - LOW_WEIGHT_W) {1'b0}}, bottom_low_2_reg};
        wire [SUM_W-1:0] bottom_high = {bottom_high_2_reg, {LOW_WEIGHT_W{1'b0}}};
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SUM_W-1:0] sum = top_low + top_high + bottom_low + bottom_high + ROUNDING;
        /* verilator lint_on UNUSEDSIGNAL */

        assign pixels[lane*TEXEL_W+channel*CHANNEL_W+:CHANNEL_W] = blend_2_reg[lane] ?
            sum[2*FRAC_W+:CHANNEL_W] : {CHANNEL_W{1'b0}};
      end
    end
  endgenerate

  // OUTPUT BUFFER
  atw_skid #(
      .WIDTH(PIXEL_W)
  ) u_pixel_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(valid_2_reg),
      .s_ready(advance),
      .s_data({side_2_reg, pixels, poison_2_reg}),
      .m_valid(m_pixel_valid),
      .m_ready(m_pixel_ready),
      .m_data({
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
      })
  );

  assign s_texel_ready = advance;

endmodule
