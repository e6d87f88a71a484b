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
  localparam BYTE_W = 8;
  localparam PART_W = HALF_W + BYTE_W;  // unsigned half times one byte
  localparam MIDDLE_W = HALF_W + 3;  // middle products above bit 16, with sign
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
  // a is held once per byte of b and b once per half of a, so that a flop drives one multiplier.
  // The copies are kept apart from the equal registers of the caller, which would otherwise be
  // joined with them.
  (* keep *)
  reg [MANT_W-1:0] a_mant_0_reg;  // times byte 0 of b
  (* keep *)
  reg [MANT_W-1:0] a_mant_1_reg;
  (* keep *)
  reg [MANT_W-1:0] a_mant_2_reg;
  (* keep *)
  reg [MANT_W-1:0] a_mant_3_reg;
  (* keep *)
  reg [MANT_W-1:0] b_mant_low_reg;  // times the low half of a
  (* keep *)
  reg [MANT_W-1:0] b_mant_high_reg;  // times the high half of a
  reg [ EXP_W-1:0] a_exp_reg;
  reg [ EXP_W-1:0] b_exp_reg;

  always @(posedge clk) begin
    a_mant_0_reg    <= op_a[MANT_W-1:0];
    a_mant_1_reg    <= op_a[MANT_W-1:0];
    a_mant_2_reg    <= op_a[MANT_W-1:0];
    a_mant_3_reg    <= op_a[MANT_W-1:0];
    b_mant_low_reg  <= op_b[MANT_W-1:0];
    b_mant_high_reg <= op_b[MANT_W-1:0];
    a_exp_reg       <= op_a[`ATW_SF_W-1:MANT_W];
    b_exp_reg       <= op_b[`ATW_SF_W-1:MANT_W];
  end

  // STAGE 2: PARTIAL PRODUCTS
  // Each half of a times each byte of b. Only the top byte of b is signed, so the other bytes are
  // widened with a zero before a signed multiply.
  wire [HALF_W-1:0] a_low_0 = a_mant_0_reg[HALF_W-1:0];
  wire [HALF_W-1:0] a_low_1 = a_mant_1_reg[HALF_W-1:0];
  wire [HALF_W-1:0] a_low_2 = a_mant_2_reg[HALF_W-1:0];
  wire signed [HALF_W:0] a_low_3 = {1'b0, a_mant_3_reg[HALF_W-1:0]};
  wire signed [HALF_W-1:0] a_high_0 = a_mant_0_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W-1:0] a_high_1 = a_mant_1_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W-1:0] a_high_2 = a_mant_2_reg[MANT_W-1:HALF_W];
  wire signed [HALF_W-1:0] a_high_3 = a_mant_3_reg[MANT_W-1:HALF_W];
  wire signed [BYTE_W:0] b_high_0 = {1'b0, b_mant_high_reg[BYTE_W-1:0]};
  wire signed [BYTE_W:0] b_high_1 = {1'b0, b_mant_high_reg[2*BYTE_W-1:BYTE_W]};
  wire signed [BYTE_W:0] b_high_2 = {1'b0, b_mant_high_reg[3*BYTE_W-1:2*BYTE_W]};
  wire signed [BYTE_W-1:0] b_high_3 = b_mant_high_reg[MANT_W-1:3*BYTE_W];
  wire signed [BYTE_W-1:0] b_low_3 = b_mant_low_reg[MANT_W-1:3*BYTE_W];

  reg [PART_W-1:0] low_0_reg;  // low half of a times byte 0 of b
  reg [PART_W-1:0] low_1_reg;
  reg [PART_W-1:0] low_2_reg;
  reg signed [PART_W:0] low_3_reg;
  reg signed [PART_W:0] high_0_reg;  // high half of a times byte 0 of b
  reg signed [PART_W:0] high_1_reg;
  reg signed [PART_W:0] high_2_reg;
  reg signed [PART_W-1:0] high_3_reg;
  reg [EXP_W-1:0] exp_stage2_reg;
  reg zero_stage2_reg;

  always @(posedge clk) begin
    low_0_reg       <= a_low_0 * b_mant_low_reg[BYTE_W-1:0];
    low_1_reg       <= a_low_1 * b_mant_low_reg[2*BYTE_W-1:BYTE_W];
    low_2_reg       <= a_low_2 * b_mant_low_reg[3*BYTE_W-1:2*BYTE_W];
    low_3_reg       <= a_low_3 * b_low_3;
    high_0_reg      <= a_high_0 * b_high_0;
    high_1_reg      <= a_high_1 * b_high_1;
    high_2_reg      <= a_high_2 * b_high_2;
    high_3_reg      <= a_high_3 * b_high_3;
    exp_stage2_reg  <= a_exp_reg + b_exp_reg + PRODUCT_POINT;
    zero_stage2_reg <= (a_mant_0_reg == {MANT_W{1'b0}}) || (b_mant_low_reg == {MANT_W{1'b0}});
  end

  // STAGE 3: OUTER PRODUCTS AND THE MIDDLE IN TWO PARTS
  // The middle products a_high b_low and a_low b_high are summed at bit 16 in a low part of 16 bits
  // with up to two carry bits and a signed high part, so no add here spans all 34 bits.
  reg signed [  MANT_W-1:0] high_high_reg;
  reg        [  MANT_W-1:0] low_low_reg;
  reg        [  HALF_W+1:0] middle_low_reg;
  reg signed [MIDDLE_W-1:0] middle_high_reg;
  reg        [   EXP_W-1:0] exp_stage3_reg;
  reg                       zero_stage3_reg;

  always @(posedge clk) begin
    high_high_reg <= {{(MANT_W - PART_W - 1) {high_2_reg[PART_W]}}, high_2_reg} +
        {high_3_reg, {BYTE_W{1'b0}}};
    low_low_reg <= {{(MANT_W - PART_W) {1'b0}}, low_0_reg} + {low_1_reg, {BYTE_W{1'b0}}};
    middle_low_reg <= {2'b00, high_0_reg[HALF_W-1:0]} +
        {2'b00, high_1_reg[BYTE_W-1:0], {BYTE_W{1'b0}}} + {2'b00, low_2_reg[HALF_W-1:0]} +
        {2'b00, low_3_reg[BYTE_W-1:0], {BYTE_W{1'b0}}};
    middle_high_reg <= {{(MIDDLE_W - BYTE_W - 1) {high_0_reg[PART_W]}}, high_0_reg[PART_W:HALF_W]} +
        {{(MIDDLE_W - HALF_W - 1) {high_1_reg[PART_W]}}, high_1_reg[PART_W:BYTE_W]} +
        {{(MIDDLE_W - BYTE_W) {1'b0}}, low_2_reg[PART_W-1:HALF_W]} +
        {{(MIDDLE_W - HALF_W - 1) {low_3_reg[PART_W]}}, low_3_reg[PART_W:BYTE_W]};
    exp_stage3_reg <= exp_stage2_reg;
    zero_stage3_reg <= zero_stage2_reg;
  end

  // STAGE 4: LOW AND HIGH WORDS
  wire [MANT_W-1:0] middle_upper = {
    {(MANT_W - MIDDLE_W) {middle_high_reg[MIDDLE_W-1]}}, middle_high_reg
  };

  // verilator lint_off UNUSEDSIGNAL
  // The low product bits only make the carry, because the result is floored.
  reg [MANT_W:0] low_word_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [MANT_W-1:0] high_word_reg;
  reg [EXP_W-1:0] exp_stage4_reg;
  reg zero_stage4_reg;

  always @(posedge clk) begin
    low_word_reg <= {1'b0, low_low_reg} + {1'b0, middle_low_reg[HALF_W-1:0], {HALF_W{1'b0}}};
    high_word_reg <= high_high_reg + middle_upper +
        {{(MANT_W - 2) {1'b0}}, middle_low_reg[HALF_W+1:HALF_W]};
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
