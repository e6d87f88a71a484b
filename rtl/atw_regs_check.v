// Pipelined validation of the shadow configuration set on commit.
`include "atw_defines.vh"

module atw_regs_check #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [ 11:0] out_width,
    input  wire [ 11:0] out_height,
    input  wire [ 11:0] active_start,
    input  wire [  5:0] band_lead,
    input  wire [ 63:0] src_size,
    input  wire [127:0] src_base,
    input  wire [ 63:0] src_pitch,
    input  wire [127:0] plane_base,
    input  wire [127:0] out_base,
    input  wire [ 63:0] out_pitch,
    output wire         done,
    output wire         pass,
    output wire [  7:0] rule,
    output wire         rule_eye
);

  localparam EYES = 2;
  localparam WORD_W = 32;
  localparam BASE_W = 64;
  localparam SUM_W = BASE_W + 1;
  localparam HALF_W = 32;
  localparam EXTENT_W = 40;
  localparam SIZE_W = `ATW_COORD_W;
  localparam LEAD_W = 6;
  localparam RULE_W = 8;
  localparam EYE_RULES = 6;  // rules 4 to 9

  localparam [SIZE_W-1:0] MAX_OUT_WIDTH = 12'd1920;
  localparam [SIZE_W-1:0] MAX_OUT_HEIGHT = 12'd1080;
  localparam [SIZE_W-1:0] MIN_SRC_SIZE = 12'd2;
  localparam [SIZE_W-1:0] MAX_SRC_SIZE = 12'd2048;
  localparam [LEAD_W-1:0] MAX_BAND_LEAD = 6'd32;
  localparam [SIZE_W:0] MAX_LINE = 13'd4095;
  localparam [WORD_W-1:0] PITCH_LIMIT = 32'h0010_0000;
  localparam [SUM_W-1:0] SUM_ONE = 1;

  localparam [RULE_W-1:0] RULE_OUT_WIDTH = 8'd1;
  localparam [RULE_W-1:0] RULE_OUT_HEIGHT = 8'd2;
  localparam [RULE_W-1:0] RULE_TIMING = 8'd3;
  localparam [RULE_W-1:0] RULE_SRC_SIZE = 8'd4;

  integer eye;

  // Tiles per row and bands per frame, by shifts
  wire [7:0] tiles_x = {1'b0, out_width[11:5]} + {7'd0, |out_width[4:0]};
  wire [7:0] bands = {1'b0, out_height[11:5]} + {7'd0, |out_height[4:0]};
  wire [5:0] record_groups = tiles_x[7:2] + {5'd0, |tiles_x[1:0]};
  wire [SIZE_W:0] last_line = {1'b0, active_start} + {1'b0, out_height};

  // STAGE 1: RANGES, ALIGNMENTS AND OPERANDS
  reg stage1_valid_reg;
  reg rule_out_width_ok_reg;
  reg rule_out_height_ok_reg;
  reg rule_timing_ok_reg;
  reg [EYES-1:0] rule_src_size_ok_reg;
  reg [EYES-1:0] rule_src_align_ok_reg;
  reg [EYES-1:0] rule_plane_align_ok_reg;
  reg [EYES-1:0] rule_out_buffer_ok_reg;
  reg [11:0] src_pitch_blocks_reg[0:EYES-1];  // pitch in units of 256 bytes
  reg [9:0] src_block_rows_reg[0:EYES-1];
  reg [12:0] out_pitch_lines_reg[0:EYES-1];  // pitch in units of 128 bytes
  (* keep *) reg [7:0] out_height_rows_reg[0:EYES-1];  // in units of 8 lines, a copy per eye
  reg [5:0] record_groups_reg;
  reg [7:0] bands_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= start;
    end
  end

  always @(posedge clk) begin
    rule_out_width_ok_reg <= (out_width[2:0] == 3'd0) && (out_width != 12'd0) &&
        (out_width <= MAX_OUT_WIDTH);
    rule_out_height_ok_reg <= (out_height[2:0] == 3'd0) && (out_height != 12'd0) &&
        (out_height <= MAX_OUT_HEIGHT);
    rule_timing_ok_reg <= (band_lead != 6'd0) && (band_lead <= MAX_BAND_LEAD) &&
        (last_line <= MAX_LINE);
    record_groups_reg <= record_groups;
    bands_reg <= bands;

    for (eye = 0; eye < EYES; eye = eye + 1) begin
      rule_src_size_ok_reg[eye] <= (src_size[eye*WORD_W+0+:SIZE_W] >= MIN_SRC_SIZE) &&
          (src_size[eye*WORD_W+0+:SIZE_W] <= MAX_SRC_SIZE) &&
          (src_size[eye*WORD_W+16+:SIZE_W] >= MIN_SRC_SIZE) &&
          (src_size[eye*WORD_W+16+:SIZE_W] <= MAX_SRC_SIZE);
      rule_src_align_ok_reg[eye] <= (src_base[eye*BASE_W+:8] == 8'd0) &&
          (src_pitch[eye*WORD_W+:8] == 8'd0) && (src_pitch[eye*WORD_W+:WORD_W] < PITCH_LIMIT) &&
          (src_pitch[eye*WORD_W+8+:12] >= ({3'd0, src_size[eye*WORD_W+3+:9]} +
                                           {11'd0, |src_size[eye*WORD_W+:3]}));
      rule_plane_align_ok_reg[eye] <= (plane_base[eye*BASE_W+:6] == 6'd0);
      rule_out_buffer_ok_reg[eye] <= (out_base[eye*BASE_W+:7] == 7'd0) &&
          (out_pitch[eye*WORD_W+:7] == 7'd0) && (out_pitch[eye*WORD_W+:WORD_W] < PITCH_LIMIT) &&
          (out_pitch[eye*WORD_W+:WORD_W] >= {18'd0, out_width, 2'b00});
      src_pitch_blocks_reg[eye] <= src_pitch[eye*WORD_W+8+:12];
      src_block_rows_reg[eye] <= {1'b0, src_size[eye*WORD_W+19+:9]} +
          {9'd0, |src_size[eye*WORD_W+16+:3]};
      out_pitch_lines_reg[eye] <= out_pitch[eye*WORD_W+7+:13];
      out_height_rows_reg[eye] <= out_height[10:3];
    end
  end

  // STAGE 2: EXTENT PRODUCTS
  // Pitches and the height are taken without the bits that their rules require to be zero,
  // because the extent only counts once those rules have passed.
  reg stage2_valid_reg;
  reg [21:0] src_blocks_reg[0:EYES-1];
  reg [13:0] record_blocks_reg;
  reg [24:0] out_lines_reg[0:EYES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg <= 1'b0;
    end else begin
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    record_blocks_reg <= record_groups_reg * bands_reg;
    for (eye = 0; eye < EYES; eye = eye + 1) begin
      src_blocks_reg[eye] <= src_pitch_blocks_reg[eye] * src_block_rows_reg[eye];
      out_lines_reg[eye]  <= (out_pitch_lines_reg[eye] * out_height_rows_reg[eye]) << 3;
    end
  end

  // EXTENTS IN BYTES
  // Index 3 eye + k: k = 0 source, 1 plane records, 2 output
  localparam EXTENTS = 3 * EYES;

  reg [EXTENT_W-1:0] extent[0:EXTENTS-1];
  reg [BASE_W-1:0] extent_base[0:EXTENTS-1];

  always @(*) begin
    for (eye = 0; eye < EYES; eye = eye + 1) begin
      extent[3*eye+0] = {10'd0, src_blocks_reg[eye], 8'd0};
      extent[3*eye+1] = {20'd0, record_blocks_reg, 6'd0};
      extent[3*eye+2] = {8'd0, out_lines_reg[eye], 7'd0};
      extent_base[3*eye+0] = src_base[eye*BASE_W+:BASE_W];
      extent_base[3*eye+1] = plane_base[eye*BASE_W+:BASE_W];
      extent_base[3*eye+2] = out_base[eye*BASE_W+:BASE_W];
    end
  end

  // STAGE 3: LOW HALF OF BASE PLUS EXTENT
  reg stage3_valid_reg;
  reg [HALF_W:0] low_sum_reg[0:EXTENTS-1];
  reg [EXTENT_W-HALF_W-1:0] extent_high_reg[0:EXTENTS-1];

  integer index;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage3_valid_reg <= 1'b0;
    end else begin
      stage3_valid_reg <= stage2_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < EXTENTS; index = index + 1) begin
      low_sum_reg[index] <= {1'b0, extent_base[index][HALF_W-1:0]} +
          {1'b0, extent[index][HALF_W-1:0]};
      extent_high_reg[index] <= extent[index][EXTENT_W-1:HALF_W];
    end
  end

  // STAGE 4: HIGH HALF WITH CARRY
  reg stage4_valid_reg;
  reg [SUM_W-1:0] sum_reg[0:EXTENTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage4_valid_reg <= 1'b0;
    end else begin
      stage4_valid_reg <= stage3_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < EXTENTS; index = index + 1) begin
      sum_reg[index][HALF_W-1:0] <= low_sum_reg[index][HALF_W-1:0];
      sum_reg[index][SUM_W-1:HALF_W] <= {1'b0, extent_base[index][BASE_W-1:HALF_W]} +
          {25'd0, extent_high_reg[index]} + {32'd0, low_sum_reg[index][HALF_W]};
    end
  end

  // STAGE 5: EXTENT LIMIT
  // The end of a buffer may equal 2^AXI_ADDR_WIDTH but not pass it.
  reg stage5_valid_reg;
  reg rule_out_width_ok_stage5_reg;
  reg rule_out_height_ok_stage5_reg;
  reg rule_timing_ok_stage5_reg;
  reg [EYE_RULES*EYES-1:0] eye_rule_ok_reg;

  wire [EXTENTS-1:0] extent_ok;

  genvar extent_index;
  generate
    for (
        extent_index = 0; extent_index < EXTENTS; extent_index = extent_index + 1
    ) begin : gen_limit
      wire [SUM_W-AXI_ADDR_WIDTH-1:0] sum_high = sum_reg[extent_index][SUM_W-1:AXI_ADDR_WIDTH];
      wire low_zero = (sum_reg[extent_index][AXI_ADDR_WIDTH-1:0] == {AXI_ADDR_WIDTH{1'b0}});

      assign extent_ok[extent_index] = (sum_high == {(SUM_W - AXI_ADDR_WIDTH) {1'b0}}) ||
          ((sum_high == SUM_ONE[SUM_W-AXI_ADDR_WIDTH-1:0]) && low_zero);
    end
  endgenerate

  // Stage 1 results wait for the extents in a delay line.
  reg [2:0] shared_ok_delay_reg[0:2];
  reg [4*EYES-1:0] eye_ok_delay_reg[0:2];

  always @(posedge clk) begin
    shared_ok_delay_reg[0] <= {rule_timing_ok_reg, rule_out_height_ok_reg, rule_out_width_ok_reg};
    eye_ok_delay_reg[0] <= {
      rule_out_buffer_ok_reg, rule_plane_align_ok_reg, rule_src_align_ok_reg, rule_src_size_ok_reg
    };
    shared_ok_delay_reg[1] <= shared_ok_delay_reg[0];
    eye_ok_delay_reg[1] <= eye_ok_delay_reg[0];
    shared_ok_delay_reg[2] <= shared_ok_delay_reg[1];
    eye_ok_delay_reg[2] <= eye_ok_delay_reg[1];
  end

  wire [EYES-1:0] src_size_ok = eye_ok_delay_reg[2][0*EYES+:EYES];
  wire [EYES-1:0] src_align_ok = eye_ok_delay_reg[2][1*EYES+:EYES];
  wire [EYES-1:0] plane_align_ok = eye_ok_delay_reg[2][2*EYES+:EYES];
  wire [EYES-1:0] out_buffer_ok = eye_ok_delay_reg[2][3*EYES+:EYES];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage5_valid_reg <= 1'b0;
    end else begin
      stage5_valid_reg <= stage4_valid_reg;
    end
  end

  always @(posedge clk) begin
    rule_out_width_ok_stage5_reg  <= shared_ok_delay_reg[2][0];
    rule_out_height_ok_stage5_reg <= shared_ok_delay_reg[2][1];
    rule_timing_ok_stage5_reg     <= shared_ok_delay_reg[2][2];
    for (eye = 0; eye < EYES; eye = eye + 1) begin
      eye_rule_ok_reg[eye*EYE_RULES+0] <= src_size_ok[eye];
      eye_rule_ok_reg[eye*EYE_RULES+1] <= src_align_ok[eye];
      eye_rule_ok_reg[eye*EYE_RULES+2] <= extent_ok[3*eye+0];
      eye_rule_ok_reg[eye*EYE_RULES+3] <= plane_align_ok[eye];
      eye_rule_ok_reg[eye*EYE_RULES+4] <= extent_ok[3*eye+1];
      eye_rule_ok_reg[eye*EYE_RULES+5] <= out_buffer_ok[eye] && extent_ok[3*eye+2];
    end
  end

  // STAGE 6: FIRST FAILING RULE
  reg stage6_valid_reg;
  reg pass_reg;
  reg [RULE_W-1:0] rule_reg;
  reg rule_eye_reg;
  reg first_pass;
  reg [RULE_W-1:0] first_rule;
  reg first_eye;
  integer check;

  always @(*) begin
    first_pass = 1'b1;
    first_rule = {RULE_W{1'b0}};
    first_eye  = 1'b0;
    for (eye = EYES - 1; eye >= 0; eye = eye - 1) begin
      for (check = EYE_RULES - 1; check >= 0; check = check - 1) begin
        if (!eye_rule_ok_reg[eye*EYE_RULES+check]) begin
          first_pass = 1'b0;
          first_rule = RULE_SRC_SIZE + check[RULE_W-1:0];
          first_eye  = eye[0];
        end
      end
    end
    if (!rule_timing_ok_stage5_reg) begin
      first_pass = 1'b0;
      first_rule = RULE_TIMING;
      first_eye  = 1'b0;
    end
    if (!rule_out_height_ok_stage5_reg) begin
      first_pass = 1'b0;
      first_rule = RULE_OUT_HEIGHT;
      first_eye  = 1'b0;
    end
    if (!rule_out_width_ok_stage5_reg) begin
      first_pass = 1'b0;
      first_rule = RULE_OUT_WIDTH;
      first_eye  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage6_valid_reg <= 1'b0;
      pass_reg         <= 1'b0;
      rule_reg         <= {RULE_W{1'b0}};
      rule_eye_reg     <= 1'b0;
    end else begin
      stage6_valid_reg <= stage5_valid_reg;
      if (stage5_valid_reg) begin
        pass_reg     <= first_pass;
        rule_reg     <= first_rule;
        rule_eye_reg <= first_eye;
      end
    end
  end

  // OUTPUTS
  assign done     = stage6_valid_reg;
  assign pass     = pass_reg;
  assign rule     = rule_reg;
  assign rule_eye = rule_eye_reg;

endmodule
