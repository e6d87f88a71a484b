// Raster walk of one sub-tile with incremental evaluation of u, v and w for two lanes.
`include "atw_defines.vh"

module atw_warp_walk (
    input clk,
    input rst_n,
    input enable,

    input [11:0] cfg_out_width,
    input [11:0] cfg_out_height,

    // Descriptor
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

    // Pair with its accumulators
    output                    pair_valid,
    output                    pair_eye,
    output [ `ATW_BAND_W-1:0] pair_band,
    output [ `ATW_TILE_W-1:0] pair_tile_x,
    output [             4:0] pair_px,
    output [             4:0] pair_py,
    output                    pair_first_of_eye,
    output                    pair_last_of_tile,
    output                    pair_last_of_band,
    output [             1:0] pair_off_frame,
    output                    pair_poison,
    output                    pair_transparent,
    output [2*`ATW_ACC_W-1:0] pair_u,
    output [2*`ATW_ACC_W-1:0] pair_v,
    output [2*`ATW_ACC_W-1:0] pair_w
);

  localparam integer ACC_W = `ATW_ACC_W;
  localparam integer GI_W = `ATW_GI_W;
  localparam integer HALF_W = ACC_W / 2;  // accumulators add in two halves
  localparam integer COLUMN_W = 4;  // pair column within a row
  localparam integer ROW_W = 5;
  localparam integer POS_W = 5;

  // WALK STATE
  reg                   active_reg;
  reg [   COLUMN_W-1:0] column_reg;
  reg [      ROW_W-1:0] row_reg;

  // DESCRIPTOR STAGES
  // A descriptor waits here while the one before it is walked. Its start values are compressed
  // on entry and added in the following cycle, so that the load at the end of a sub-tile is a
  // plain select. A descriptor can be taken once its sums have settled.
  reg                   next_valid_reg;
  reg                   next_settled_reg;
  reg [            1:0] next_size_reg;
  reg [            1:0] next_sub_x_reg;
  reg [            1:0] next_sub_y_reg;
  reg                   next_eye_reg;
  reg [`ATW_BAND_W-1:0] next_band_reg;
  reg [`ATW_TILE_W-1:0] next_tile_x_reg;
  reg                   next_transparent_reg;
  reg                   next_poison_reg;
  reg                   next_first_of_eye_reg;
  reg                   next_last_of_tile_reg;
  reg                   next_last_of_band_reg;

  // DESCRIPTOR FIELDS
  reg [            1:0] size_reg;
  reg [            1:0] sub_x_reg;
  reg [            1:0] sub_y_reg;
  reg                   eye_reg;
  reg [`ATW_BAND_W-1:0] band_reg;
  reg [`ATW_TILE_W-1:0] tile_x_reg;
  reg                   transparent_reg;
  reg                   poison_reg;
  reg                   first_of_eye_reg;
  reg                   last_of_tile_reg;
  reg                   last_of_band_reg;

  reg [   COLUMN_W-1:0] last_column;
  reg [      ROW_W-1:0] last_row;

  always @(*) begin
    case (size_reg)
      `ATW_SIZE_8: begin
        last_column = 4'd3;
        last_row    = 5'd7;
      end
      `ATW_SIZE_16: begin
        last_column = 4'd7;
        last_row    = 5'd15;
      end
      default: begin
        last_column = 4'd15;
        last_row    = 5'd31;
      end
    endcase
  end

  wire at_last_column = (column_reg == last_column);
  wire at_last_pair = active_reg && at_last_column && (row_reg == last_row);
  wire take = enable && next_settled_reg && (!active_reg || at_last_pair);
  wire next_ready = !next_valid_reg || take;
  wire next_load = s_desc_valid && next_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid_reg   <= 1'b0;
      next_settled_reg <= 1'b0;
    end else begin
      if (next_load) begin
        next_valid_reg <= 1'b1;
      end else if (take) begin
        next_valid_reg <= 1'b0;
      end
      next_settled_reg <= next_valid_reg && !next_load && !take;
    end
  end

  always @(posedge clk) begin
    if (next_load) begin
      next_size_reg         <= s_desc_size;
      next_sub_x_reg        <= s_desc_sub_x;
      next_sub_y_reg        <= s_desc_sub_y;
      next_eye_reg          <= s_desc_eye;
      next_band_reg         <= s_desc_band;
      next_tile_x_reg       <= s_desc_tile_x;
      next_transparent_reg  <= s_desc_transparent;
      next_poison_reg       <= s_desc_poison;
      next_first_of_eye_reg <= s_desc_first_of_eye;
      next_last_of_tile_reg <= s_desc_last_of_tile;
      next_last_of_band_reg <= s_desc_last_of_band;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      column_reg <= {COLUMN_W{1'b0}};
      row_reg    <= {ROW_W{1'b0}};
    end else if (take) begin
      active_reg <= 1'b1;
      column_reg <= {COLUMN_W{1'b0}};
      row_reg    <= {ROW_W{1'b0}};
    end else if (enable && active_reg) begin
      if (at_last_pair) begin
        active_reg <= 1'b0;
      end else if (at_last_column) begin
        column_reg <= {COLUMN_W{1'b0}};
        row_reg    <= row_reg + 1'b1;
      end else begin
        column_reg <= column_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      size_reg         <= next_size_reg;
      sub_x_reg        <= next_sub_x_reg;
      sub_y_reg        <= next_sub_y_reg;
      eye_reg          <= next_eye_reg;
      band_reg         <= next_band_reg;
      tile_x_reg       <= next_tile_x_reg;
      transparent_reg  <= next_transparent_reg;
      poison_reg       <= next_poison_reg;
      first_of_eye_reg <= next_first_of_eye_reg;
      last_of_tile_reg <= next_last_of_tile_reg;
      last_of_band_reg <= next_last_of_band_reg;
    end
  end

  // CARRY-SAVE HELPERS
  function [2*ACC_W-1:0] compress;  // {carry, sum} of three addends
    input [ACC_W-1:0] a;
    input [ACC_W-1:0] b;
    input [ACC_W-1:0] c;
    reg [ACC_W-2:0] majority;
    begin
      majority = (a[ACC_W-2:0] & b[ACC_W-2:0]) | (a[ACC_W-2:0] & c[ACC_W-2:0]) |
          (b[ACC_W-2:0] & c[ACC_W-2:0]);
      compress = {majority, 1'b0, a ^ b ^ c};
    end
  endfunction

  // Two 24-bit adds whose carry between halves is kept apart: {high, carry, low}.
  function [ACC_W:0] split_add;
    input [ACC_W-1:0] a;
    input [ACC_W-1:0] b;
    reg [  HALF_W:0] low;
    reg [HALF_W-1:0] high;
    begin
      low       = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
      high      = a[ACC_W-1:HALF_W] + b[ACC_W-1:HALF_W];
      split_add = {high, low};
    end
  endfunction

  // ROW POSITION
  wire [  POS_W-1:0] px = {sub_x_reg, 3'b000} + {column_reg, 1'b0};
  wire [  POS_W-1:0] py = {sub_y_reg, 3'b000} + row_reg;

  // PER COMPONENT: START VALUES, STEPS AND ACCUMULATORS
  wire [6*ACC_W-1:0] resolved;  // lanes 0 and 1 of u, then v, then w

  genvar component;
  genvar lane;
  generate
    for (component = 0; component < 3; component = component + 1) begin : gen_component
      localparam integer ROW_BASE = 3 * component * GI_W;

      wire [GI_W-1:0] gi_0 = s_desc_g[ROW_BASE+:GI_W];
      wire [GI_W-1:0] gi_1 = s_desc_g[ROW_BASE+GI_W+:GI_W];
      wire [GI_W-1:0] gi_2 = s_desc_g[ROW_BASE+2*GI_W+:GI_W];
      wire [ACC_W-1:0] g_0 = {{(ACC_W - GI_W) {gi_0[GI_W-1]}}, gi_0};
      wire [ACC_W-1:0] g_1 = {{(ACC_W - GI_W) {gi_1[GI_W-1]}}, gi_1};
      wire [ACC_W-1:0] g_2 = {{(ACC_W - GI_W) {gi_2[GI_W-1]}}, gi_2};

      // Start of the sub-tile: g0 8 sub_x + g1 8 sub_y + g2, and one pixel on for lane 1
      wire [ACC_W-1:0] term_x0 = s_desc_sub_x[0] ? g_0 << 3 : {ACC_W{1'b0}};
      wire [ACC_W-1:0] term_x1 = s_desc_sub_x[1] ? g_0 << 4 : {ACC_W{1'b0}};
      wire [ACC_W-1:0] term_y0 = s_desc_sub_y[0] ? g_1 << 3 : {ACC_W{1'b0}};
      wire [ACC_W-1:0] term_y1 = s_desc_sub_y[1] ? g_1 << 4 : {ACC_W{1'b0}};

      wire [2*ACC_W-1:0] level_1 = compress(term_x0, term_x1, term_y0);
      wire [2*ACC_W-1:0] level_2 = compress(level_1[ACC_W-1:0], level_1[2*ACC_W-1:ACC_W], term_y1);
      wire [2*ACC_W-1:0] start_0 = compress(level_2[ACC_W-1:0], level_2[2*ACC_W-1:ACC_W], g_2);

      reg [2*ACC_W-1:0] start_0_reg;  // {carry, sum}
      reg [GI_W-1:0] gi_0_reg;
      reg [GI_W-1:0] gi_1_reg;

      always @(posedge clk) begin
        if (next_load) begin
          start_0_reg <= start_0;
          gi_0_reg    <= gi_0;
          gi_1_reg    <= gi_1;
        end
      end

      wire [ACC_W-1:0] g_0_held = {{(ACC_W - GI_W) {gi_0_reg[GI_W-1]}}, gi_0_reg};
      wire [ACC_W-1:0] g_1_held = {{(ACC_W - GI_W) {gi_1_reg[GI_W-1]}}, gi_1_reg};
      wire [2*ACC_W-1:0] start_1 = compress(
          start_0_reg[ACC_W-1:0], start_0_reg[2*ACC_W-1:ACC_W], g_0_held
      );

      // Row wrap from the last pair of a row to the first of the next: g1 - (n - 2) g0
      reg [ACC_W-1:0] wrap_span;

      always @(*) begin
        case (next_size_reg)
          `ATW_SIZE_8: wrap_span = g_0_held << 3;
          `ATW_SIZE_16: wrap_span = g_0_held << 4;
          default: wrap_span = g_0_held << 5;
        endcase
      end

      // The complement's +1 goes into the free low bit of the carry vector.
      wire [2*ACC_W-1:0] wrap_sum = compress(g_1_held, g_0_held << 1, ~wrap_span);

      reg [ACC_W:0] start_reg[0:1];
      reg [ACC_W:0] wrap_next_reg;

      always @(posedge clk) begin
        start_reg[0] <= split_add(start_0_reg[ACC_W-1:0], start_0_reg[2*ACC_W-1:ACC_W]);
        start_reg[1] <= split_add(start_1[ACC_W-1:0], start_1[2*ACC_W-1:ACC_W]);
        wrap_next_reg <= split_add(
            wrap_sum[ACC_W-1:0], wrap_sum[2*ACC_W-1:ACC_W] | {{(ACC_W - 1) {1'b0}}, 1'b1}
        );
      end

      reg [ACC_W-1:0] step_reg;
      reg [  ACC_W:0] wrap_split_reg;
      reg [ACC_W-1:0] wrap_reg;

      always @(posedge clk) begin
        if (take) begin
          step_reg       <= g_0_held << 1;
          wrap_split_reg <= wrap_next_reg;
        end
      end

      // The wrap settles one cycle after the load, at least three cycles before the first row
      // ends.
      always @(posedge clk) begin
        wrap_reg <= {
          wrap_split_reg[ACC_W:HALF_W+1] + {{(HALF_W - 1) {1'b0}}, wrap_split_reg[HALF_W]},
          wrap_split_reg[HALF_W-1:0]
        };
      end

      wire [ACC_W-1:0] increment = at_last_column ? wrap_reg : step_reg;

      for (lane = 0; lane < 2; lane = lane + 1) begin : gen_lane
        reg [HALF_W-1:0] high_reg;
        reg carry_reg;  // pending carry into the high half
        reg [HALF_W-1:0] low_reg;

        wire [HALF_W:0] low_sum = {1'b0, low_reg} + {1'b0, increment[HALF_W-1:0]};
        wire [HALF_W-1:0] high_sum = high_reg + increment[ACC_W-1:HALF_W] +
            {{(HALF_W - 1) {1'b0}}, carry_reg};

        always @(posedge clk) begin
          if (take) begin
            high_reg  <= start_reg[lane][ACC_W:HALF_W+1];
            carry_reg <= start_reg[lane][HALF_W];
            low_reg   <= start_reg[lane][HALF_W-1:0];
          end else if (enable && active_reg) begin
            high_reg  <= high_sum;
            carry_reg <= low_sum[HALF_W];
            low_reg   <= low_sum[HALF_W-1:0];
          end
        end

        // Resolve the pending carry in the output stage
        reg [ACC_W-1:0] value_reg;

        always @(posedge clk) begin
          if (enable) begin
            value_reg <= {high_reg + {{(HALF_W - 1) {1'b0}}, carry_reg}, low_reg};
          end
        end

        assign resolved[(2*component+lane)*ACC_W+:ACC_W] = value_reg;
      end
    end
  endgenerate

  // OUTPUT STAGE
  reg valid_reg;
  reg out_eye_reg;
  reg [`ATW_BAND_W-1:0] out_band_reg;
  reg [`ATW_TILE_W-1:0] out_tile_x_reg;
  reg [POS_W-1:0] out_px_reg;
  reg [POS_W-1:0] out_py_reg;
  reg out_first_of_eye_reg;
  reg out_last_of_tile_reg;
  reg out_last_of_band_reg;
  reg [1:0] out_off_frame_reg;
  reg out_poison_reg;
  reg out_transparent_reg;

  wire at_first_pair = (column_reg == {COLUMN_W{1'b0}}) && (row_reg == {ROW_W{1'b0}});
  wire off_frame_y = ({1'b0, band_reg, py} >= cfg_out_height);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else if (enable) begin
      valid_reg <= active_reg;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      out_eye_reg <= eye_reg;
      out_band_reg <= band_reg;
      out_tile_x_reg <= tile_x_reg;
      out_px_reg <= px;
      out_py_reg <= py;
      out_first_of_eye_reg <= first_of_eye_reg && at_first_pair;
      out_last_of_tile_reg <= last_of_tile_reg && at_last_pair;
      out_last_of_band_reg <= last_of_band_reg && at_last_pair;
      out_off_frame_reg[0] <= off_frame_y || ({1'b0, tile_x_reg, px[POS_W-1:1], 1'b0} >= cfg_out_width);
      out_off_frame_reg[1] <= off_frame_y || ({1'b0, tile_x_reg, px[POS_W-1:1], 1'b1} >= cfg_out_width);
      out_poison_reg <= poison_reg;
      out_transparent_reg <= transparent_reg;
    end
  end

  // OUTPUTS
  assign s_desc_ready      = next_ready;
  assign pair_valid        = valid_reg;
  assign pair_eye          = out_eye_reg;
  assign pair_band         = out_band_reg;
  assign pair_tile_x       = out_tile_x_reg;
  assign pair_px           = out_px_reg;
  assign pair_py           = out_py_reg;
  assign pair_first_of_eye = out_first_of_eye_reg;
  assign pair_last_of_tile = out_last_of_tile_reg;
  assign pair_last_of_band = out_last_of_band_reg;
  assign pair_off_frame    = out_off_frame_reg;
  assign pair_poison       = out_poison_reg;
  assign pair_transparent  = out_transparent_reg;
  assign pair_u            = resolved[0+:2*ACC_W];
  assign pair_v            = resolved[2*ACC_W+:2*ACC_W];
  assign pair_w            = resolved[4*ACC_W+:2*ACC_W];

endmodule
