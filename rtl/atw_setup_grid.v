// Grid mapping, source footprint and sub-tile split of one tile.
`include "atw_defines.vh"

module atw_setup_grid #(
    parameter TCACHE_KB = 32
) (
    input wire clk,
    input wire rst_n,

    input wire [              11:0] cfg_out_width,
    input wire [              11:0] cfg_out_height,
    input wire [2*`ATW_COORD_W-1:0] cfg_src_width,
    input wire [2*`ATW_COORD_W-1:0] cfg_src_height,

    input  wire                   s_tile_valid,
    output wire                   s_tile_ready,
    input  wire                   s_tile_eye,
    input  wire [`ATW_BAND_W-1:0] s_tile_band,
    input  wire [`ATW_TILE_W-1:0] s_tile_x,
    input  wire                   s_tile_first_of_eye,
    input  wire                   s_tile_last_of_band,
    input  wire                   s_tile_poison,
    input  wire [   `ATW_G_W-1:0] s_tile_g,

    output wire                   m_desc_valid,
    input  wire                   m_desc_ready,
    output wire                   m_desc_eye,
    output wire [`ATW_BAND_W-1:0] m_desc_band,
    output wire [`ATW_TILE_W-1:0] m_desc_tile_x,
    output wire [            1:0] m_desc_sub_x,
    output wire [            1:0] m_desc_sub_y,
    output wire [            1:0] m_desc_size,
    output wire                   m_desc_transparent,
    output wire                   m_desc_poison,
    output wire                   m_desc_first_of_eye,
    output wire                   m_desc_last_of_tile,
    output wire                   m_desc_last_of_band,
    output wire [   `ATW_G_W-1:0] m_desc_g
);

  // WINDOW
  localparam WIN_X = (TCACHE_KB >= 32) ? 32 : 16;
  localparam WIN_Y = (TCACHE_KB >= 64) ? 32 : 16;

  // WIDTHS
  localparam ACC_W = `ATW_ACC_W;
  localparam GI_W = `ATW_GI_W;
  localparam POS_W = 16;  // integer texel position of a grid point
  localparam BOX_W = 18;  // padded box edge before clamping
  localparam POINTS = 25;
  localparam POINT_SLOTS = 32;  // a power of two, so every 5-bit index is in range
  localparam CELLS = 16;
  localparam [3:0] LAST_CELL = 4'd15;
  localparam DESC_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 2 + 2 + 2 + 5 + `ATW_G_W;
  localparam DESC_DEPTH = 8;

  // STATES
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_GRID = 3'd1;
  localparam [2:0] STATE_CELLS = 3'd2;
  localparam [2:0] STATE_FIT = 3'd3;
  localparam [2:0] STATE_EMIT = 3'd4;

  // TILE REGISTERS
  reg  [            2:0] state_reg;
  reg                    ready_reg;
  reg                    eye_reg;
  reg  [`ATW_BAND_W-1:0] band_reg;
  reg  [`ATW_TILE_W-1:0] tile_x_reg;
  reg                    first_of_eye_reg;
  reg                    last_of_band_reg;
  reg                    poison_reg;
  reg  [   `ATW_G_W-1:0] g_reg;

  wire                   tile_accept = s_tile_valid && ready_reg;

  assign s_tile_ready = ready_reg;

  // MATRIX ENTRIES
  wire signed [GI_W-1:0] g00 = g_reg[0*GI_W+:GI_W];
  wire signed [GI_W-1:0] g01 = g_reg[1*GI_W+:GI_W];
  wire signed [GI_W-1:0] g02 = g_reg[2*GI_W+:GI_W];
  wire signed [GI_W-1:0] g10 = g_reg[3*GI_W+:GI_W];
  wire signed [GI_W-1:0] g11 = g_reg[4*GI_W+:GI_W];
  wire signed [GI_W-1:0] g12 = g_reg[5*GI_W+:GI_W];
  wire signed [GI_W-1:0] g20 = g_reg[6*GI_W+:GI_W];
  wire signed [GI_W-1:0] g21 = g_reg[7*GI_W+:GI_W];
  wire signed [GI_W-1:0] g22 = g_reg[8*GI_W+:GI_W];

  // Steps of eight pixels along x and y
  wire signed [ACC_W-1:0] step_u_x = {{(ACC_W - GI_W - 3) {g00[GI_W-1]}}, g00, 3'b000};
  wire signed [ACC_W-1:0] step_v_x = {{(ACC_W - GI_W - 3) {g10[GI_W-1]}}, g10, 3'b000};
  wire signed [ACC_W-1:0] step_w_x = {{(ACC_W - GI_W - 3) {g20[GI_W-1]}}, g20, 3'b000};
  wire signed [ACC_W-1:0] step_u_y = {{(ACC_W - GI_W - 3) {g01[GI_W-1]}}, g01, 3'b000};
  wire signed [ACC_W-1:0] step_v_y = {{(ACC_W - GI_W - 3) {g11[GI_W-1]}}, g11, 3'b000};
  wire signed [ACC_W-1:0] step_w_y = {{(ACC_W - GI_W - 3) {g21[GI_W-1]}}, g21, 3'b000};
  wire signed [ACC_W-1:0] origin_u = {{(ACC_W - GI_W) {g02[GI_W-1]}}, g02};
  wire signed [ACC_W-1:0] origin_v = {{(ACC_W - GI_W) {g12[GI_W-1]}}, g12};
  wire signed [ACC_W-1:0] origin_w = {{(ACC_W - GI_W) {g22[GI_W-1]}}, g22};

  // EYE SELECTION
  wire [`ATW_COORD_W-1:0] src_width = eye_reg ? cfg_src_width[`ATW_COORD_W+:`ATW_COORD_W]
                                               : cfg_src_width[0+:`ATW_COORD_W];
  wire [`ATW_COORD_W-1:0] src_height = eye_reg ? cfg_src_height[`ATW_COORD_W+:`ATW_COORD_W]
                                                : cfg_src_height[0+:`ATW_COORD_W];
  wire signed [BOX_W-1:0] src_x_last = $signed({{(BOX_W - `ATW_COORD_W) {1'b0}}, src_width}) - 1;
  wire signed [BOX_W-1:0] src_y_last = $signed({{(BOX_W - `ATW_COORD_W) {1'b0}}, src_height}) - 1;

  // GRID WALK
  // One point every two cycles: the 48-bit step is added as two halves with
  // a registered carry, so no stage holds a full-width add.
  localparam HALF_W = ACC_W / 2;

  reg [2:0] grid_i_reg;
  reg [2:0] grid_j_reg;
  reg grid_load_reg;
  reg grid_active_reg;
  reg grid_high_reg;  // the upper half of the next point is due
  reg point_valid_reg;  // point_*_reg holds a point not yet projected
  reg signed [ACC_W-1:0] row_u_reg;
  reg signed [ACC_W-1:0] row_v_reg;
  reg signed [ACC_W-1:0] row_w_reg;
  reg signed [ACC_W-1:0] point_u_reg;
  reg signed [ACC_W-1:0] point_v_reg;
  reg signed [ACC_W-1:0] point_w_reg;
  reg [4:0] result_count_reg;

  wire grid_last_column = (grid_i_reg == 3'd4);
  wire grid_last_point = grid_last_column && (grid_j_reg == 3'd4);

  // Lower half: a new row starts from the row origin, otherwise from the last point.
  wire [ACC_W-1:0] base_u = grid_last_column ? row_u_reg : point_u_reg;
  wire [ACC_W-1:0] base_v = grid_last_column ? row_v_reg : point_v_reg;
  wire [ACC_W-1:0] base_w = grid_last_column ? row_w_reg : point_w_reg;
  wire [ACC_W-1:0] step_u = grid_last_column ? step_u_y : step_u_x;
  wire [ACC_W-1:0] step_v = grid_last_column ? step_v_y : step_v_x;
  wire [ACC_W-1:0] step_w = grid_last_column ? step_w_y : step_w_x;

  reg [HALF_W:0] low_u_reg;
  reg [HALF_W:0] low_v_reg;
  reg [HALF_W:0] low_w_reg;
  reg [HALF_W-1:0] high_base_u_reg;
  reg [HALF_W-1:0] high_base_v_reg;
  reg [HALF_W-1:0] high_base_w_reg;
  reg [HALF_W-1:0] high_step_u_reg;
  reg [HALF_W-1:0] high_step_v_reg;
  reg [HALF_W-1:0] high_step_w_reg;
  reg new_row_reg;

  wire [HALF_W-1:0] high_u = high_base_u_reg + high_step_u_reg + {{(HALF_W - 1) {1'b0}}, low_u_reg[HALF_W]};
  wire [HALF_W-1:0] high_v = high_base_v_reg + high_step_v_reg + {{(HALF_W - 1) {1'b0}}, low_v_reg[HALF_W]};
  wire [HALF_W-1:0] high_w = high_base_w_reg + high_step_w_reg + {{(HALF_W - 1) {1'b0}}, low_w_reg[HALF_W]};

  // The walk starts one cycle after the tile is taken, once g_reg holds it.
  always @(posedge clk) begin
    if (!rst_n) begin
      grid_load_reg   <= 1'b0;
      grid_active_reg <= 1'b0;
      grid_high_reg   <= 1'b0;
      point_valid_reg <= 1'b0;
      grid_i_reg      <= 3'd0;
      grid_j_reg      <= 3'd0;
    end else begin
      grid_load_reg   <= (state_reg == STATE_IDLE) && tile_accept && !s_tile_poison;
      point_valid_reg <= 1'b0;
      if (grid_load_reg) begin
        grid_active_reg <= 1'b1;
        grid_high_reg   <= 1'b0;
        point_valid_reg <= 1'b1;
        grid_i_reg      <= 3'd0;
        grid_j_reg      <= 3'd0;
      end else if (grid_active_reg) begin
        if (!grid_high_reg) begin
          if (grid_last_point) begin
            grid_active_reg <= 1'b0;
          end else begin
            grid_high_reg <= 1'b1;
          end
        end else begin
          grid_high_reg   <= 1'b0;
          point_valid_reg <= 1'b1;
          if (grid_last_column) begin
            grid_i_reg <= 3'd0;
            grid_j_reg <= grid_j_reg + 3'd1;
          end else begin
            grid_i_reg <= grid_i_reg + 3'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (grid_active_reg && !grid_high_reg) begin
      low_u_reg       <= {1'b0, base_u[HALF_W-1:0]} + {1'b0, step_u[HALF_W-1:0]};
      low_v_reg       <= {1'b0, base_v[HALF_W-1:0]} + {1'b0, step_v[HALF_W-1:0]};
      low_w_reg       <= {1'b0, base_w[HALF_W-1:0]} + {1'b0, step_w[HALF_W-1:0]};
      high_base_u_reg <= base_u[ACC_W-1:HALF_W];
      high_base_v_reg <= base_v[ACC_W-1:HALF_W];
      high_base_w_reg <= base_w[ACC_W-1:HALF_W];
      high_step_u_reg <= step_u[ACC_W-1:HALF_W];
      high_step_v_reg <= step_v[ACC_W-1:HALF_W];
      high_step_w_reg <= step_w[ACC_W-1:HALF_W];
      new_row_reg     <= grid_last_column;
    end
  end

  always @(posedge clk) begin
    if (grid_load_reg) begin
      row_u_reg   <= origin_u;
      row_v_reg   <= origin_v;
      row_w_reg   <= origin_w;
      point_u_reg <= origin_u;
      point_v_reg <= origin_v;
      point_w_reg <= origin_w;
    end else if (grid_active_reg && grid_high_reg) begin
      point_u_reg <= {high_u, low_u_reg[HALF_W-1:0]};
      point_v_reg <= {high_v, low_v_reg[HALF_W-1:0]};
      point_w_reg <= {high_w, low_w_reg[HALF_W-1:0]};
      if (new_row_reg) begin
        row_u_reg <= {high_u, low_u_reg[HALF_W-1:0]};
        row_v_reg <= {high_v, low_v_reg[HALF_W-1:0]};
        row_w_reg <= {high_w, low_w_reg[HALF_W-1:0]};
      end
    end
  end

  // PROJECTION
  // The footprint needs only the integer texel, so the fraction bits of uq and vq stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               project_out_valid;
  wire               project_out_front;
  wire signed [23:0] project_out_uq;
  wire signed [23:0] project_out_vq;
  /* verilator lint_on UNUSEDSIGNAL */

  atw_project u_project (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .in_valid (point_valid_reg),
      .in_u     (point_u_reg),
      .in_v     (point_v_reg),
      .in_w     (point_w_reg),
      .out_valid(project_out_valid),
      .out_front(project_out_front),
      .out_uq   (project_out_uq),
      .out_vq   (project_out_vq)
  );

  // POINT RESULTS
  reg [POINT_SLOTS-1:0] point_front_reg;
  reg [POS_W-1:0] point_x_reg[0:POINT_SLOTS-1];
  reg [POS_W-1:0] point_y_reg[0:POINT_SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      result_count_reg <= 5'd0;
    end else if (state_reg == STATE_IDLE) begin
      result_count_reg <= 5'd0;
    end else if (project_out_valid) begin
      result_count_reg <= result_count_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (project_out_valid) begin
      point_front_reg[result_count_reg] <= project_out_front;
      point_x_reg[result_count_reg]     <= project_out_uq[23:8];
      point_y_reg[result_count_reg]     <= project_out_vq[23:8];
    end
  end

  wire grid_done = project_out_valid && (result_count_reg == POINTS - 1);

  // CELL WALK
  reg [3:0] cell_reg;
  reg cell_issue_reg;
  wire [1:0] cell_x = cell_reg[1:0];
  wire [1:0] cell_y = cell_reg[3:2];
  wire [4:0] corner00 = {1'b0, cell_y, 2'b00} + {3'b000, cell_y} + {3'b000, cell_x};
  wire [4:0] corner10 = corner00 + 5'd1;
  wire [4:0] corner01 = corner00 + 5'd5;
  wire [4:0] corner11 = corner00 + 5'd6;

  // Cell display position against the output frame
  wire [`ATW_COORD_W:0] cell_left = {2'b00, tile_x_reg, 5'b00000} + {8'd0, cell_x, 3'b000};
  wire [`ATW_COORD_W:0] cell_top = {2'b00, band_reg, 5'b00000} + {8'd0, cell_y, 3'b000};
  wire cell_off_frame = (cell_left >= {1'b0, cfg_out_width}) || (cell_top >= {1'b0, cfg_out_height});

  always @(posedge clk) begin
    if (!rst_n) begin
      cell_reg       <= 4'd0;
      cell_issue_reg <= 1'b0;
    end else if (grid_done) begin
      cell_reg       <= 4'd0;
      cell_issue_reg <= 1'b1;
    end else if (cell_issue_reg) begin
      cell_reg <= cell_reg + 4'd1;
      if (cell_reg == LAST_CELL) begin
        cell_issue_reg <= 1'b0;
      end
    end
  end

  // Cell stage 1: corners and pairwise extremes
  reg s1_valid_reg;
  reg [3:0] s1_cell_reg;
  reg s1_off_frame_reg;
  reg s1_all_front_reg;
  reg s1_any_front_reg;
  reg signed [POS_W-1:0] s1_x_min_a_reg;
  reg signed [POS_W-1:0] s1_x_max_a_reg;
  reg signed [POS_W-1:0] s1_x_min_b_reg;
  reg signed [POS_W-1:0] s1_x_max_b_reg;
  reg signed [POS_W-1:0] s1_y_min_a_reg;
  reg signed [POS_W-1:0] s1_y_max_a_reg;
  reg signed [POS_W-1:0] s1_y_min_b_reg;
  reg signed [POS_W-1:0] s1_y_max_b_reg;

  wire signed [POS_W-1:0] x00 = point_x_reg[corner00];
  wire signed [POS_W-1:0] x10 = point_x_reg[corner10];
  wire signed [POS_W-1:0] x01 = point_x_reg[corner01];
  wire signed [POS_W-1:0] x11 = point_x_reg[corner11];
  wire signed [POS_W-1:0] y00 = point_y_reg[corner00];
  wire signed [POS_W-1:0] y10 = point_y_reg[corner10];
  wire signed [POS_W-1:0] y01 = point_y_reg[corner01];
  wire signed [POS_W-1:0] y11 = point_y_reg[corner11];
  wire [3:0] corner_front = {
    point_front_reg[corner11],
    point_front_reg[corner01],
    point_front_reg[corner10],
    point_front_reg[corner00]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= cell_issue_reg;
    end
  end

  always @(posedge clk) begin
    s1_cell_reg      <= cell_reg;
    s1_off_frame_reg <= cell_off_frame;
    s1_all_front_reg <= &corner_front;
    s1_any_front_reg <= |corner_front;
    s1_x_min_a_reg   <= (x00 < x10) ? x00 : x10;
    s1_x_max_a_reg   <= (x00 < x10) ? x10 : x00;
    s1_x_min_b_reg   <= (x01 < x11) ? x01 : x11;
    s1_x_max_b_reg   <= (x01 < x11) ? x11 : x01;
    s1_y_min_a_reg   <= (y00 < y10) ? y00 : y10;
    s1_y_max_a_reg   <= (y00 < y10) ? y10 : y00;
    s1_y_min_b_reg   <= (y01 < y11) ? y01 : y11;
    s1_y_max_b_reg   <= (y01 < y11) ? y11 : y01;
  end

  // Cell stage 2: padded box
  reg s2_valid_reg;
  reg [3:0] s2_cell_reg;
  reg s2_off_frame_reg;
  reg s2_all_front_reg;
  reg s2_any_front_reg;
  reg signed [BOX_W-1:0] s2_x0_reg;
  reg signed [BOX_W-1:0] s2_x1_reg;
  reg signed [BOX_W-1:0] s2_y0_reg;
  reg signed [BOX_W-1:0] s2_y1_reg;

  wire signed [POS_W-1:0] x_min = (s1_x_min_a_reg < s1_x_min_b_reg) ? s1_x_min_a_reg : s1_x_min_b_reg;
  wire signed [POS_W-1:0] x_max = (s1_x_max_a_reg < s1_x_max_b_reg) ? s1_x_max_b_reg : s1_x_max_a_reg;
  wire signed [POS_W-1:0] y_min = (s1_y_min_a_reg < s1_y_min_b_reg) ? s1_y_min_a_reg : s1_y_min_b_reg;
  wire signed [POS_W-1:0] y_max = (s1_y_max_a_reg < s1_y_max_b_reg) ? s1_y_max_b_reg : s1_y_max_a_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_cell_reg      <= s1_cell_reg;
    s2_off_frame_reg <= s1_off_frame_reg;
    s2_all_front_reg <= s1_all_front_reg;
    s2_any_front_reg <= s1_any_front_reg;
    s2_x0_reg        <= $signed({{(BOX_W - POS_W) {x_min[POS_W-1]}}, x_min}) - 1;
    s2_x1_reg        <= $signed({{(BOX_W - POS_W) {x_max[POS_W-1]}}, x_max}) + 2;
    s2_y0_reg        <= $signed({{(BOX_W - POS_W) {y_min[POS_W-1]}}, y_min}) - 1;
    s2_y1_reg        <= $signed({{(BOX_W - POS_W) {y_max[POS_W-1]}}, y_max}) + 2;
  end

  // Cell stage 3: transparency and clamp
  reg s3_valid_reg;
  reg [3:0] s3_cell_reg;
  reg s3_transparent_reg;
  reg [`ATW_COORD_W-1:0] s3_x0_reg;
  reg [`ATW_COORD_W-1:0] s3_x1_reg;
  reg [`ATW_COORD_W-1:0] s3_y0_reg;
  reg [`ATW_COORD_W-1:0] s3_y1_reg;

  wire box_misses = (s2_x1_reg < 0) || (s2_y1_reg < 0) || (s2_x0_reg > src_x_last) ||
      (s2_y0_reg > src_y_last);
  wire cell_transparent = s2_off_frame_reg || !s2_any_front_reg || (s2_all_front_reg && box_misses);
  // Clamped edges fit the coordinate width, so their upper bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [BOX_W-1:0] clamp_x0 = !s2_all_front_reg ? 0 : (s2_x0_reg < 0) ? 0 : s2_x0_reg;
  wire signed [BOX_W-1:0] clamp_x1 = (!s2_all_front_reg || s2_x1_reg > src_x_last) ? src_x_last : s2_x1_reg;
  wire signed [BOX_W-1:0] clamp_y0 = !s2_all_front_reg ? 0 : (s2_y0_reg < 0) ? 0 : s2_y0_reg;
  wire signed [BOX_W-1:0] clamp_y1 = (!s2_all_front_reg || s2_y1_reg > src_y_last) ? src_y_last : s2_y1_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_cell_reg        <= s2_cell_reg;
    s3_transparent_reg <= cell_transparent;
    s3_x0_reg          <= clamp_x0[`ATW_COORD_W-1:0];
    s3_x1_reg          <= clamp_x1[`ATW_COORD_W-1:0];
    s3_y0_reg          <= clamp_y0[`ATW_COORD_W-1:0];
    s3_y1_reg          <= clamp_y1[`ATW_COORD_W-1:0];
  end

  // UNION BOXES
  // Index 0 to 3 are the 16x16 quadrants in raster order, index 4 the whole tile.
  localparam UNIONS = 5;
  localparam TILE_UNION = 4;

  reg     [       CELLS-1:0] cell_transparent_reg;
  reg     [      UNIONS-1:0] union_any_reg;
  reg     [`ATW_COORD_W-1:0] union_x0_reg                                         [0:UNIONS-1];
  reg     [`ATW_COORD_W-1:0] union_x1_reg                                         [0:UNIONS-1];
  reg     [`ATW_COORD_W-1:0] union_y0_reg                                         [0:UNIONS-1];
  reg     [`ATW_COORD_W-1:0] union_y1_reg                                         [0:UNIONS-1];
  wire    [             2:0] s3_quadrant = {1'b0, s3_cell_reg[3], s3_cell_reg[1]};
  reg                        cells_done_reg;

  integer                    union_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      union_any_reg  <= {UNIONS{1'b0}};
      cells_done_reg <= 1'b0;
    end else if (state_reg == STATE_IDLE) begin
      union_any_reg  <= {UNIONS{1'b0}};
      cells_done_reg <= 1'b0;
    end else if (s3_valid_reg) begin
      cells_done_reg <= (s3_cell_reg == LAST_CELL);
      if (!s3_transparent_reg) begin
        union_any_reg[s3_quadrant] <= 1'b1;
        union_any_reg[TILE_UNION]  <= 1'b1;
      end
    end else begin
      cells_done_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      cell_transparent_reg[s3_cell_reg] <= s3_transparent_reg;
      for (union_index = 0; union_index < UNIONS; union_index = union_index + 1) begin
        if (!s3_transparent_reg && (union_index == TILE_UNION || union_index[2:0] == s3_quadrant)) begin
          if (!union_any_reg[union_index] || s3_x0_reg < union_x0_reg[union_index]) begin
            union_x0_reg[union_index] <= s3_x0_reg;
          end
          if (!union_any_reg[union_index] || s3_x1_reg > union_x1_reg[union_index]) begin
            union_x1_reg[union_index] <= s3_x1_reg;
          end
          if (!union_any_reg[union_index] || s3_y0_reg < union_y0_reg[union_index]) begin
            union_y0_reg[union_index] <= s3_y0_reg;
          end
          if (!union_any_reg[union_index] || s3_y1_reg > union_y1_reg[union_index]) begin
            union_y1_reg[union_index] <= s3_y1_reg;
          end
        end
      end
    end
  end

  // FIT TEST
  reg [UNIONS-1:0] union_fits_reg;

  integer fit_index;

  always @(posedge clk) begin
    if (state_reg == STATE_FIT) begin
      for (fit_index = 0; fit_index < UNIONS; fit_index = fit_index + 1) begin
        union_fits_reg[fit_index] <=
            ((union_x1_reg[fit_index][`ATW_COORD_W-1:2] - union_x0_reg[fit_index][`ATW_COORD_W-1:2]) < WIN_X) &&
            ((union_y1_reg[fit_index][`ATW_COORD_W-1:2] - union_y0_reg[fit_index][`ATW_COORD_W-1:2]) < WIN_Y);
      end
    end
  end

  // DESCRIPTOR SEQUENCE
  reg [1:0] emit_quadrant_reg;
  reg [1:0] emit_cell_reg;
  reg emit_split_reg;  // the current quadrant is emitted as four 8x8 sub-tiles
  reg emit_first_reg;

  wire tile_whole = poison_reg || !union_any_reg[TILE_UNION] || union_fits_reg[TILE_UNION];
  wire [3:0] quadrant_any = union_any_reg[3:0];
  wire [3:0] quadrant_fits = union_fits_reg[3:0];
  wire quadrant_whole = !quadrant_any[emit_quadrant_reg] || quadrant_fits[emit_quadrant_reg];
  wire [3:0] emit_cell_index = {
    emit_quadrant_reg[1], emit_cell_reg[1], emit_quadrant_reg[0], emit_cell_reg[0]
  };

  reg [1:0] desc_sub_x;
  reg [1:0] desc_sub_y;
  reg [1:0] desc_size;
  reg desc_transparent;
  reg desc_last;

  always @(*) begin
    if (tile_whole) begin
      desc_sub_x       = 2'd0;
      desc_sub_y       = 2'd0;
      desc_size        = `ATW_SIZE_32;
      desc_transparent = !poison_reg && !union_any_reg[TILE_UNION];
      desc_last        = 1'b1;
    end else if (!emit_split_reg) begin
      desc_sub_x       = {emit_quadrant_reg[0], 1'b0};
      desc_sub_y       = {emit_quadrant_reg[1], 1'b0};
      desc_size        = `ATW_SIZE_16;
      desc_transparent = !quadrant_any[emit_quadrant_reg];
      desc_last        = (emit_quadrant_reg == 2'd3);
    end else begin
      desc_sub_x       = {emit_quadrant_reg[0], emit_cell_reg[0]};
      desc_sub_y       = {emit_quadrant_reg[1], emit_cell_reg[1]};
      desc_size        = `ATW_SIZE_8;
      desc_transparent = cell_transparent_reg[emit_cell_index];
      desc_last        = (emit_quadrant_reg == 2'd3) && (emit_cell_reg == 2'd3);
    end
  end

  // OUTPUT FIFO
  wire desc_push_ready;
  wire desc_emit = tile_whole || emit_split_reg || quadrant_whole;
  wire desc_push = (state_reg == STATE_EMIT) && desc_emit && desc_push_ready;
  wire [DESC_W-1:0] desc_push_data = {
    eye_reg,
    band_reg,
    tile_x_reg,
    desc_sub_x,
    desc_sub_y,
    desc_size,
    desc_transparent,
    poison_reg,
    first_of_eye_reg && emit_first_reg,
    desc_last,
    last_of_band_reg && desc_last,
    g_reg
  };
  wire [DESC_W-1:0] desc_pop_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(DESC_DEPTH+1)-1:0] desc_level;  // only the checker reads it
  /* verilator lint_on UNUSEDSIGNAL */

  atw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(desc_push),
      .s_ready(desc_push_ready),
      .s_data (desc_push_data),
      .m_valid(m_desc_valid),
      .m_ready(m_desc_ready),
      .m_data (desc_pop_data),
      .level  (desc_level)
  );

  assign {m_desc_eye,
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
          m_desc_g} = desc_pop_data;

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= STATE_IDLE;
      ready_reg         <= 1'b0;
      emit_quadrant_reg <= 2'd0;
      emit_cell_reg     <= 2'd0;
      emit_split_reg    <= 1'b0;
      emit_first_reg    <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          ready_reg <= 1'b1;
          if (tile_accept) begin
            ready_reg <= 1'b0;
            state_reg <= s_tile_poison ? STATE_EMIT : STATE_GRID;
          end
          emit_quadrant_reg <= 2'd0;
          emit_cell_reg     <= 2'd0;
          emit_split_reg    <= 1'b0;
          emit_first_reg    <= 1'b1;
        end
        STATE_GRID: begin
          if (grid_done) begin
            state_reg <= STATE_CELLS;
          end
        end
        STATE_CELLS: begin
          if (cells_done_reg) begin
            state_reg <= STATE_FIT;
          end
        end
        STATE_FIT: begin
          state_reg <= STATE_EMIT;
        end
        STATE_EMIT: begin
          // A quadrant that must split first emits nothing and turns into its 8x8 walk.
          if (!desc_emit) begin
            emit_split_reg <= 1'b1;
            emit_cell_reg  <= 2'd0;
          end else if (desc_push) begin
            emit_first_reg <= 1'b0;
            if (desc_last) begin
              state_reg <= STATE_IDLE;
            end else if (emit_split_reg && emit_cell_reg != 2'd3) begin
              emit_cell_reg <= emit_cell_reg + 2'd1;
            end else begin
              emit_split_reg    <= 1'b0;
              emit_quadrant_reg <= emit_quadrant_reg + 2'd1;
            end
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // TILE CAPTURE
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && tile_accept) begin
      eye_reg          <= s_tile_eye;
      band_reg         <= s_tile_band;
      tile_x_reg       <= s_tile_x;
      first_of_eye_reg <= s_tile_first_of_eye;
      last_of_band_reg <= s_tile_last_of_band;
      poison_reg       <= s_tile_poison;
      g_reg            <= s_tile_g;
    end
  end

endmodule
