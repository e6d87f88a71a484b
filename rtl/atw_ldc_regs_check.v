// Pipelined validation of the lens corrector's shadow set on commit.
`include "atw_ldc_defines.vh"

module atw_ldc_regs_check #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [                63:0] src_base,
    input  wire [`ATW_LDC_PITCH_W-1:0] src_pitch,
    input  wire [`ATW_LDC_COORD_W-1:0] src_width,
    input  wire [`ATW_LDC_COORD_W-1:0] src_height,
    input  wire [`ATW_LDC_COORD_W-1:0] out_width,
    input  wire [`ATW_LDC_COORD_W-1:0] out_height,
    input  wire [                63:0] mesh_base,
    input  wire [`ATW_LDC_PITCH_W-1:0] mesh_pitch,
    input  wire [                 6:0] mesh_spacing,
    output wire                        done,
    output wire                        pass,
    output wire [                 7:0] rule
);

  localparam SIZE_W = `ATW_LDC_COORD_W;
  localparam PITCH_W = `ATW_LDC_PITCH_W;
  localparam BLOCK_W = PITCH_W - 6;  // pitch in 64-byte blocks
  localparam CELLS_W = 9;  // mesh cells or points along one axis
  localparam HALF_W = 32;
  localparam BASE_W = 64;
  localparam SUM_W = BASE_W + 1;
  localparam LIMIT_W = SUM_W - AXI_ADDR_WIDTH;
  localparam SRC_PRODUCT_W = BLOCK_W + SIZE_W;
  localparam MESH_PRODUCT_W = BLOCK_W + CELLS_W;
  localparam SRC_SPLIT = SIZE_W / 3;  // row bits in each source partial product
  localparam MESH_SPLIT = 5;  // row bits in the low mesh partial product
  localparam SRC_PART_W = BLOCK_W + SRC_SPLIT;
  localparam MESH_LOW_PART_W = BLOCK_W + MESH_SPLIT;
  localparam MESH_HIGH_PART_W = MESH_PRODUCT_W - MESH_SPLIT;
  localparam RULES = 7;
  localparam RULE_W = 8;
  localparam STAGES = 6;

  localparam [SIZE_W:0] MAX_SIZE = 13'd2048;
  localparam [LIMIT_W-1:0] LIMIT_ONE = {{(LIMIT_W - 1) {1'b0}}, 1'b1};

  // Rule positions in the ok vectors, rule n at bit n-1
  localparam RULE_SRC_SIZE = 0;
  localparam RULE_SRC_LAYOUT = 1;
  localparam RULE_SRC_EXTENT = 2;
  localparam RULE_OUT_SIZE = 3;
  localparam RULE_GRID = 4;
  localparam RULE_MESH_LAYOUT = 5;
  localparam RULE_MESH_EXTENT = 6;

  integer index;

  // VALID CHAIN
  reg [STAGES-1:0] stage_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[STAGES-2:0], start};
    end
  end

  // SIZES AND SPACING
  wire src_width_ok = (src_width != {SIZE_W{1'b0}}) && ({1'b0, src_width} <= MAX_SIZE);
  wire src_height_ok = (src_height != {SIZE_W{1'b0}}) && ({1'b0, src_height} <= MAX_SIZE);
  wire out_width_ok = (out_width != {SIZE_W{1'b0}}) && ({1'b0, out_width} <= MAX_SIZE);
  wire out_height_ok = (out_height != {SIZE_W{1'b0}}) && ({1'b0, out_height} <= MAX_SIZE);
  wire spacing_16 = (mesh_spacing == 7'd16);
  wire spacing_32 = (mesh_spacing == 7'd32);
  wire spacing_64 = (mesh_spacing == 7'd64);

  // Lines per source row, ceil(width / 16)
  wire [CELLS_W-1:0] src_lines = {1'b0, src_width[SIZE_W-1:4]} + {{(CELLS_W - 1) {1'b0}},
                                                                  |src_width[3:0]};

  // Whole groups of four cells per mesh row, floor(ceil(width / S) / 4), and mesh rows
  // ceil(height / S) + 1, by the shift of the spacing
  reg [CELLS_W-3:0] cell_groups;
  reg [CELLS_W-1:0] mesh_rows;

  always @(*) begin
    if (spacing_64) begin
      cell_groups = {3'd0, out_width[SIZE_W-1:8]} +
          {6'd0, (out_width[7:6] == 2'b11) && |out_width[5:0]};
      mesh_rows = {3'd0, out_height[SIZE_W-1:6]} + {7'd0, |out_height[5:0], !(|out_height[5:0])};
    end else if (spacing_32) begin
      cell_groups = {2'd0, out_width[SIZE_W-1:7]} +
          {6'd0, (out_width[6:5] == 2'b11) && |out_width[4:0]};
      mesh_rows = {2'd0, out_height[SIZE_W-1:5]} + {7'd0, |out_height[4:0], !(|out_height[4:0])};
    end else begin
      cell_groups = {1'b0, out_width[SIZE_W-1:6]} +
          {6'd0, (out_width[5:4] == 2'b11) && |out_width[3:0]};
      mesh_rows = {1'b0, out_height[SIZE_W-1:4]} + {7'd0, |out_height[3:0], !(|out_height[3:0])};
    end
  end

  // STAGE 1: RANGES, ALIGNMENTS AND OPERANDS
  // Pitches are carried in 64-byte blocks because their extent rules only count once the
  // alignment rules before them have passed.
  reg [RULES-1:0] stage1_ok_reg;
  reg [BLOCK_W-1:0] src_blocks_reg;
  reg [SIZE_W-1:0] src_rows_reg;
  reg [BLOCK_W-1:0] mesh_blocks_reg;
  reg [CELLS_W-1:0] mesh_rows_reg;
  reg [CELLS_W-3:0] cell_groups_reg;  // whole groups of four cells in a row
  reg mesh_aligned_reg;

  always @(posedge clk) begin
    stage1_ok_reg <= {RULES{1'b1}};
    stage1_ok_reg[RULE_SRC_SIZE] <= src_width_ok && src_height_ok;
    stage1_ok_reg[RULE_SRC_LAYOUT] <= (src_base[5:0] == 6'd0) && (src_pitch[5:0] == 6'd0) &&
        (src_pitch[PITCH_W-1:6] >= {5'd0, src_lines});
    stage1_ok_reg[RULE_OUT_SIZE] <= out_width_ok && out_height_ok;
    stage1_ok_reg[RULE_GRID] <= spacing_16 || spacing_32 || spacing_64;
    src_blocks_reg <= src_pitch[PITCH_W-1:6];
    src_rows_reg <= src_height;
    mesh_blocks_reg <= mesh_pitch[PITCH_W-1:6];
    mesh_rows_reg <= mesh_rows;
    cell_groups_reg <= cell_groups;
    mesh_aligned_reg <= (mesh_base[5:0] == 6'd0) && (mesh_pitch[5:0] == 6'd0);
  end

  // STAGE 2: PARTIAL PRODUCTS AND MESH PITCH
  // A row of NX = cells + 1 points needs ceil(NX / 4) = floor(cells / 4) + 1 bursts.
  // Both extent products are split by rows into partial products that stage 3 adds. A whole
  // product in one cycle left too little slack, and the commit holds the bus until done anyway.
  reg [RULES-1:0] stage2_ok_reg;
  reg [SRC_PART_W-1:0] src_low_part_reg;
  reg [SRC_PART_W-1:0] src_middle_part_reg;
  reg [SRC_PART_W-1:0] src_high_part_reg;
  reg [MESH_LOW_PART_W-1:0] mesh_low_part_reg;
  reg [MESH_HIGH_PART_W-1:0] mesh_high_part_reg;

  always @(posedge clk) begin
    stage2_ok_reg <= stage1_ok_reg;
    stage2_ok_reg[RULE_MESH_LAYOUT] <= mesh_aligned_reg &&
        (mesh_blocks_reg > {7'd0, cell_groups_reg});
    src_low_part_reg <= src_blocks_reg * src_rows_reg[SRC_SPLIT-1:0];
    src_middle_part_reg <= src_blocks_reg * src_rows_reg[2*SRC_SPLIT-1:SRC_SPLIT];
    src_high_part_reg <= src_blocks_reg * src_rows_reg[SIZE_W-1:2*SRC_SPLIT];
    mesh_low_part_reg <= mesh_blocks_reg * mesh_rows_reg[MESH_SPLIT-1:0];
    mesh_high_part_reg <= mesh_blocks_reg * mesh_rows_reg[CELLS_W-1:MESH_SPLIT];
  end

  // STAGE 3: EXTENT PRODUCTS
  reg [RULES-1:0] stage3_ok_reg;
  reg [SRC_PRODUCT_W-1:0] src_product_reg;
  reg [MESH_PRODUCT_W-1:0] mesh_product_reg;

  always @(posedge clk) begin
    stage3_ok_reg <= stage2_ok_reg;
    src_product_reg <= {{(SRC_PRODUCT_W - SRC_PART_W) {1'b0}}, src_low_part_reg} +
        {{(SRC_PRODUCT_W - SRC_PART_W - SRC_SPLIT) {1'b0}}, src_middle_part_reg,
         {SRC_SPLIT{1'b0}}} +
        {src_high_part_reg, {(2 * SRC_SPLIT) {1'b0}}};
    mesh_product_reg <= {{(MESH_PRODUCT_W - MESH_LOW_PART_W) {1'b0}}, mesh_low_part_reg} +
        {mesh_high_part_reg, {MESH_SPLIT{1'b0}}};
  end

  // EXTENTS IN BYTES
  wire [HALF_W-1:0] src_extent = {src_product_reg, 6'd0};
  wire [HALF_W-1:0] mesh_extent = {{(HALF_W - MESH_PRODUCT_W - 6) {1'b0}}, mesh_product_reg, 6'd0};

  // STAGE 4: LOW HALF OF BASE PLUS EXTENT
  reg  [ RULES-1:0] stage4_ok_reg;
  reg  [  HALF_W:0] src_low_reg;
  reg  [  HALF_W:0] mesh_low_reg;

  always @(posedge clk) begin
    stage4_ok_reg <= stage3_ok_reg;
    src_low_reg   <= {1'b0, src_base[HALF_W-1:0]} + {1'b0, src_extent};
    mesh_low_reg  <= {1'b0, mesh_base[HALF_W-1:0]} + {1'b0, mesh_extent};
  end

  // STAGE 5: HIGH HALF WITH CARRY
  reg [RULES-1:0] stage5_ok_reg;
  reg [SUM_W-1:0] src_end_reg;
  reg [SUM_W-1:0] mesh_end_reg;

  always @(posedge clk) begin
    stage5_ok_reg <= stage4_ok_reg;
    src_end_reg[HALF_W-1:0] <= src_low_reg[HALF_W-1:0];
    src_end_reg[SUM_W-1:HALF_W] <= {1'b0, src_base[BASE_W-1:HALF_W]} +
        {{HALF_W{1'b0}}, src_low_reg[HALF_W]};
    mesh_end_reg[HALF_W-1:0] <= mesh_low_reg[HALF_W-1:0];
    mesh_end_reg[SUM_W-1:HALF_W] <= {1'b0, mesh_base[BASE_W-1:HALF_W]} +
        {{HALF_W{1'b0}}, mesh_low_reg[HALF_W]};
  end

  // STAGE 6: ADDRESS LIMIT AND FIRST FAILING RULE
  // An extent may end exactly at 2^AXI_ADDR_WIDTH but not past it.
  wire [LIMIT_W-1:0] src_end_high = src_end_reg[SUM_W-1:AXI_ADDR_WIDTH];
  wire [LIMIT_W-1:0] mesh_end_high = mesh_end_reg[SUM_W-1:AXI_ADDR_WIDTH];
  wire src_end_low_zero = (src_end_reg[AXI_ADDR_WIDTH-1:0] == {AXI_ADDR_WIDTH{1'b0}});
  wire mesh_end_low_zero = (mesh_end_reg[AXI_ADDR_WIDTH-1:0] == {AXI_ADDR_WIDTH{1'b0}});

  reg [RULES-1:0] rule_ok;
  reg first_pass;
  reg [RULE_W-1:0] first_rule;

  always @(*) begin
    rule_ok = stage5_ok_reg;
    rule_ok[RULE_SRC_EXTENT] = (src_end_high == {LIMIT_W{1'b0}}) ||
        ((src_end_high == LIMIT_ONE) && src_end_low_zero);
    rule_ok[RULE_MESH_EXTENT] = (mesh_end_high == {LIMIT_W{1'b0}}) ||
        ((mesh_end_high == LIMIT_ONE) && mesh_end_low_zero);

    first_pass = 1'b1;
    first_rule = {RULE_W{1'b0}};
    for (index = RULES - 1; index >= 0; index = index - 1) begin
      if (!rule_ok[index]) begin
        first_pass = 1'b0;
        first_rule = index[RULE_W-1:0] + 8'd1;
      end
    end
  end

  reg pass_reg;
  reg [RULE_W-1:0] rule_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_reg <= 1'b0;
      rule_reg <= {RULE_W{1'b0}};
    end else if (stage_valid_reg[STAGES-2]) begin
      pass_reg <= first_pass;
      rule_reg <= first_rule;
    end
  end

  // OUTPUTS
  assign done = stage_valid_reg[STAGES-1];
  assign pass = pass_reg;
  assign rule = rule_reg;

endmodule
