// Horizontal step of the bilinear mesh interpolation of one field, rounded to 8 fraction bits.
module atw_ldc_mesh_lerp #(
    parameter FIELD_W = 24
) (
    input clk,

    input [2:0] grid_log2,
    input [5:0] fx,

    // (S - fy) F0 + fy F1 + S / 2 of the left and right mesh columns
    input [FIELD_W+6:0] column0,
    input [FIELD_W+6:0] column1,

    output [FIELD_W-1:0] value
);

  localparam integer COLUMN_W = FIELD_W + 7;
  localparam integer DELTA_W = FIELD_W + 8;
  localparam integer SPLIT_W = 16;  // fx times delta in two parts
  localparam integer HIGH_W = DELTA_W - SPLIT_W;
  localparam integer LOW_PRODUCT_W = SPLIT_W + 6;
  localparam integer NUM_W = FIELD_W + 12;  // sum taken modulo 2^NUM_W, the result fits
  localparam integer HIGH_PRODUCT_W = NUM_W - SPLIT_W;
  localparam integer RESULT_W = NUM_W - 8;  // num without the bits below the smallest S^2
  localparam integer NUM_LOW_W = NUM_W / 2;  // num adds in two halves
  localparam integer NUM_HIGH_W = NUM_W - NUM_LOW_W;

  // STAGE 1: HORIZONTAL DELTA
  // Both columns carry S / 2. It cancels in the delta and becomes the S^2 / 2
  // of the final rounding through the base S * column0.
  reg [DELTA_W-1:0] delta_1_reg;
  reg [COLUMN_W-1:0] column0_1_reg;

  // Every field's interpolator keeps its own copy of fx. Merged into one
  // register, its fan-out to all the partial products missed the clock.
  (* keep *)
  reg [5:0] fx_1_reg;

  always @(posedge clk) begin
    delta_1_reg   <= {column1[COLUMN_W-1], column1} - {column0[COLUMN_W-1], column0};
    column0_1_reg <= column0;
    fx_1_reg      <= fx;
  end

  // STAGE 2: HORIZONTAL STEP, PARTIAL PRODUCTS
  // fx is split in two 3-bit halves because synthesis merges its register
  // across the six fields, and the full 6-bit products with that fan-out
  // missed the clock.
  localparam integer PART_LOW_W = SPLIT_W + 3;
  localparam integer PART_HIGH_W = HIGH_PRODUCT_W - 3;  // what survives the shift by 3

  reg [PART_LOW_W-1:0] low_part0_2_reg;
  reg [PART_LOW_W-1:0] low_part1_2_reg;
  reg [HIGH_PRODUCT_W-1:0] high_part0_2_reg;
  reg [PART_HIGH_W-1:0] high_part1_2_reg;
  reg [COLUMN_W-1:0] column0_2_reg;

  wire [SPLIT_W-1:0] delta_low = delta_1_reg[SPLIT_W-1:0];
  wire signed [HIGH_W-1:0] delta_high = delta_1_reg[DELTA_W-1:SPLIT_W];
  wire signed [3:0] fx_low_signed = {1'b0, fx_1_reg[2:0]};
  wire signed [3:0] fx_high_signed = {1'b0, fx_1_reg[5:3]};
  wire [PART_LOW_W-1:0] low_part0 = fx_1_reg[2:0] * delta_low;
  wire [PART_LOW_W-1:0] low_part1 = fx_1_reg[5:3] * delta_low;
  wire signed [HIGH_PRODUCT_W-1:0] high_part0 = fx_low_signed * delta_high;
  wire signed [PART_HIGH_W-1:0] high_part1 = fx_high_signed * delta_high;

  always @(posedge clk) begin
    low_part0_2_reg  <= low_part0;
    low_part1_2_reg  <= low_part1;
    high_part0_2_reg <= high_part0;
    high_part1_2_reg <= high_part1;
    column0_2_reg    <= column0_1_reg;
  end

  // STAGE 3: HORIZONTAL STEP, TWO PRODUCTS
  // The high product is kept modulo 2^HIGH_PRODUCT_W, as num is.
  reg [LOW_PRODUCT_W-1:0] low_product_3_reg;
  reg [HIGH_PRODUCT_W-1:0] high_product_3_reg;
  reg [COLUMN_W-1:0] column0_3_reg;

  wire [LOW_PRODUCT_W-1:0] low_product = {3'b000, low_part0_2_reg} + {low_part1_2_reg, 3'b000};
  wire [HIGH_PRODUCT_W-1:0] high_product = high_part0_2_reg + {high_part1_2_reg, 3'b000};

  always @(posedge clk) begin
    low_product_3_reg  <= low_product;
    high_product_3_reg <= high_product;
    column0_3_reg      <= column0_2_reg;
  end

  // STAGE 4: STEP AND BASE
  reg [NUM_W-1:0] step_4_reg;
  reg [NUM_W-1:0] base_4_reg;
  reg [NUM_W-1:0] base;

  wire [HIGH_PRODUCT_W-1:0] step_high = high_product_3_reg
      + {{(HIGH_PRODUCT_W - 6) {1'b0}}, low_product_3_reg[LOW_PRODUCT_W-1:SPLIT_W]};

  always @(*) begin
    case (grid_log2)
      3'd5: base = {column0_3_reg, 5'd0};
      3'd6: base = {column0_3_reg[COLUMN_W-2:0], 6'd0};
      default: base = {column0_3_reg[COLUMN_W-1], column0_3_reg, 4'd0};
    endcase
  end

  always @(posedge clk) begin
    step_4_reg <= {step_high, low_product_3_reg[SPLIT_W-1:0]};
    base_4_reg <= base;
  end

  // STAGE 5: LOW HALF OF NUM
  reg [NUM_LOW_W:0] num_low_5_reg;
  reg [NUM_HIGH_W-1:0] step_high_5_reg;
  reg [NUM_HIGH_W-1:0] base_high_5_reg;

  always @(posedge clk) begin
    num_low_5_reg   <= {1'b0, step_4_reg[NUM_LOW_W-1:0]} + {1'b0, base_4_reg[NUM_LOW_W-1:0]};
    step_high_5_reg <= step_4_reg[NUM_W-1:NUM_LOW_W];
    base_high_5_reg <= base_4_reg[NUM_W-1:NUM_LOW_W];
  end

  // STAGE 6: HIGH HALF OF NUM
  reg [RESULT_W-1:0] num_6_reg;

  always @(posedge clk) begin
    num_6_reg[NUM_LOW_W-9:0] <= num_low_5_reg[NUM_LOW_W-1:8];
    num_6_reg[RESULT_W-1:NUM_LOW_W-8] <= step_high_5_reg + base_high_5_reg
        + {{(NUM_HIGH_W - 1) {1'b0}}, num_low_5_reg[NUM_LOW_W]};
  end

  // STAGE 7: DIVIDE BY S^2
  reg [FIELD_W-1:0] value_7_reg;

  always @(posedge clk) begin
    case (grid_log2)
      3'd5: value_7_reg <= num_6_reg[2+:FIELD_W];
      3'd6: value_7_reg <= num_6_reg[4+:FIELD_W];
      default: value_7_reg <= num_6_reg[0+:FIELD_W];
    endcase
  end

  assign value = value_7_reg;

endmodule
