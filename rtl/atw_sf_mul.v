// Pipelined setup-float multiplier, five stages from operands to result.
`include "atw_defines.vh"

module atw_sf_mul #(
    parameter TAG_WIDTH = 6
) (
    input                  clk,
    input                  rst_n,
    input                  op_valid,
    input  [TAG_WIDTH-1:0] op_tag,
    input  [`ATW_SF_W-1:0] op_a,
    input  [`ATW_SF_W-1:0] op_b,
    output                 result_valid,
    output [TAG_WIDTH-1:0] result_tag,
    output [`ATW_SF_W-1:0] result
);

  localparam MANT_W = `ATW_SF_MANT_W;
  localparam EXP_W = `ATW_SF_EXP_W;
  localparam HALF_W = MANT_W / 2;
  localparam [EXP_W-1:0] PRODUCT_POINT = MANT_W;
  localparam [EXP_W-1:0] ONE_BIT = 1;
  localparam [EXP_W-1:0] TWO_BITS = 2;

  // VALID AND TAG PIPELINE
  reg [4:0] valid_reg;
  reg [TAG_WIDTH-1:0] tag_reg[0:4];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], op_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= op_tag;
    tag_reg[1] <= tag_reg[0];
    tag_reg[2] <= tag_reg[1];
    tag_reg[3] <= tag_reg[2];
    tag_reg[4] <= tag_reg[3];
  end

  // STAGE 1: OPERANDS
  // Each mantissa is held twice, one copy for the products with each half of the other operand,
  // so that a flop drives one multiplier. The copies are kept apart from the equal registers of
  // the caller, which would otherwise be joined with them.
  (* keep *)
  reg [MANT_W-1:0] a_mant_reg;  // times the high half of b
  (* keep *)
  reg [MANT_W-1:0] a_mant_copy_reg;  // times the low half of b
  (* keep *)
  reg [MANT_W-1:0] b_mant_reg;  // times the high half of a
  (* keep *)
  reg [MANT_W-1:0] b_mant_copy_reg;  // times the low half of a
  reg [ EXP_W-1:0] a_exp_reg;
  reg [ EXP_W-1:0] b_exp_reg;

  always @(posedge clk) begin
    a_mant_reg      <= op_a[MANT_W-1:0];
    a_mant_copy_reg <= op_a[MANT_W-1:0];
    b_mant_reg      <= op_b[MANT_W-1:0];
    b_mant_copy_reg <= op_b[MANT_W-1:0];
    a_exp_reg       <= op_a[`ATW_SF_W-1:MANT_W];
    b_exp_reg       <= op_b[`ATW_SF_W-1:MANT_W];
  end

  // STAGE 2: PARTIAL PRODUCTS
  // The low halves are unsigned, so they are widened with a zero before the
  // signed multiply.
  wire signed [HALF_W-1:0] a_high = a_mant_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W-1:0] b_high = b_mant_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W-1:0] a_high_copy = a_mant_copy_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W-1:0] b_high_copy = b_mant_copy_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W:0] a_low = {1'b0, a_mant_reg[HALF_W-1:0]};
  wire signed [HALF_W:0] b_low = {1'b0, b_mant_reg[HALF_W-1:0]};

  reg signed [MANT_W-1:0] high_high_reg;
  reg signed [MANT_W:0] high_low_reg;
  reg signed [MANT_W:0] low_high_reg;
  reg [MANT_W-1:0] low_low_reg;
  reg [EXP_W-1:0] exp_stage2_reg;
  reg zero_stage2_reg;

  wire [MANT_W-1:0] low_low = a_mant_copy_reg[HALF_W-1:0] * b_mant_copy_reg[HALF_W-1:0];

  always @(posedge clk) begin
    high_high_reg   <= a_high * b_high;
    high_low_reg    <= a_high_copy * b_low;
    low_high_reg    <= a_low * b_high_copy;
    low_low_reg     <= low_low;
    exp_stage2_reg  <= a_exp_reg + b_exp_reg + PRODUCT_POINT;
    zero_stage2_reg <= (a_mant_copy_reg == {MANT_W{1'b0}}) || (b_mant_copy_reg == {MANT_W{1'b0}});
  end

  // STAGE 3: MIDDLE SUM
  reg signed [MANT_W+1:0] middle_reg;
  reg        [MANT_W-1:0] high_high_stage3_reg;
  reg        [MANT_W-1:0] low_low_stage3_reg;
  reg        [ EXP_W-1:0] exp_stage3_reg;
  reg                     zero_stage3_reg;

  always @(posedge clk) begin
    middle_reg           <= high_low_reg + low_high_reg;
    high_high_stage3_reg <= high_high_reg;
    low_low_stage3_reg   <= low_low_reg;
    exp_stage3_reg       <= exp_stage2_reg;
    zero_stage3_reg      <= zero_stage2_reg;
  end

  // STAGE 4: LOW AND HIGH WORDS
  wire [MANT_W-1:0] middle_upper = {
    {(MANT_W - HALF_W - 2) {middle_reg[MANT_W+1]}}, middle_reg[MANT_W+1:HALF_W]
  };

  // verilator lint_off UNUSEDSIGNAL
  // The low product bits only make the carry, because the result is floored.
  reg [MANT_W:0] low_word_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [MANT_W-1:0] high_word_reg;
  reg [EXP_W-1:0] exp_stage4_reg;
  reg zero_stage4_reg;

  always @(posedge clk) begin
    low_word_reg <= {1'b0, low_low_stage3_reg} + {1'b0, middle_reg[HALF_W-1:0], {HALF_W{1'b0}}};
    high_word_reg <= high_high_stage3_reg + middle_upper;
    exp_stage4_reg <= exp_stage3_reg;
    zero_stage4_reg <= zero_stage3_reg;
  end

  // STAGE 5: CARRY AND NORMALIZE
  // Normalized operands leave at most two redundant sign bits in the
  // product, so the shift is a three-way select.
  wire [MANT_W-1:0] high_word = high_word_reg + {{(MANT_W - 1) {1'b0}}, low_word_reg[MANT_W]};
  // Only the top 34 product bits can reach the mantissa.
  wire [MANT_W+1:0] product_top = {high_word, low_word_reg[MANT_W-1:MANT_W-2]};

  reg  [MANT_W-1:0] mant_next;
  reg  [ EXP_W-1:0] exp_next;

  always @(*) begin
    if (product_top[MANT_W+1] != product_top[MANT_W]) begin
      mant_next = product_top[MANT_W+1:2];
      exp_next  = exp_stage4_reg;
    end else if (product_top[MANT_W] != product_top[MANT_W-1]) begin
      mant_next = product_top[MANT_W:1];
      exp_next  = exp_stage4_reg - ONE_BIT;
    end else begin
      mant_next = product_top[MANT_W-1:0];
      exp_next  = exp_stage4_reg - TWO_BITS;
    end
    if (zero_stage4_reg) begin
      mant_next = {MANT_W{1'b0}};
      exp_next  = {EXP_W{1'b0}};
    end
  end

  reg [`ATW_SF_W-1:0] result_reg;

  always @(posedge clk) begin
    result_reg <= {exp_next, mant_next};
  end

  // OUTPUTS
  assign result_valid = valid_reg[4];
  assign result_tag   = tag_reg[4];
  assign result       = result_reg;

endmodule
