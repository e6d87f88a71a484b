// Pipelined setup-float adder, six stages from operands to result.
`include "atw_defines.vh"

module atw_sf_add #(
    parameter TAG_WIDTH = 6
) (
    input                      clk,
    input                      rst_n,
    input                      op_valid,
    input                      op_negate,     // subtract op_b instead of adding it
    input  [    TAG_WIDTH-1:0] op_tag,
    input  [    `ATW_SF_W-1:0] op_a,
    input  [             32:0] op_b_mant,     // 33 bits so that raw integers load unnormalized
    input  [`ATW_SF_EXP_W-1:0] op_b_exp,
    output                     result_valid,
    output [    TAG_WIDTH-1:0] result_tag,
    output [    `ATW_SF_W-1:0] result
);

  localparam MANT_W = `ATW_SF_MANT_W;
  localparam EXP_W = `ATW_SF_EXP_W;
  localparam B_MANT_W = MANT_W + 1;
  localparam NEG_MANT_W = MANT_W + 2;
  localparam SUM_W = NEG_MANT_W + MANT_W;
  localparam LOW_W = SUM_W / 3;
  localparam MID_W = SUM_W / 3;
  localparam HIGH_W = SUM_W - LOW_W - MID_W;
  localparam MID_LSB = LOW_W;
  localparam HIGH_LSB = LOW_W + MID_W;
  localparam SHIFT_W = 7;
  localparam COUNT_W = 7;
  localparam [SHIFT_W-1:0] SHIFT_LIMIT = 7'd64;
  localparam [EXP_W:0] SHIFT_LIMIT_WIDE = 13'd64;
  localparam [EXP_W-1:0] NORM_OFFSET = SUM_W - 2 * MANT_W;
  localparam [COUNT_W-1:0] TOP_COUNT = SUM_W - 2;
  localparam [COUNT_W-1:0] FULL_COUNT = SUM_W - 1;

  // VALID AND TAG PIPELINE
  reg [5:0] valid_reg;
  reg [TAG_WIDTH-1:0] tag_reg[0:5];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 6'd0;
    end else begin
      valid_reg <= {valid_reg[4:0], op_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= op_tag;
    for (stage = 1; stage < 6; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  // STAGE 1: OPERANDS
  reg [  MANT_W-1:0] a_mant_reg;
  reg [   EXP_W-1:0] a_exp_reg;
  reg [B_MANT_W-1:0] b_mant_reg;
  reg [   EXP_W-1:0] b_exp_reg;
  reg                negate_reg;

  always @(posedge clk) begin
    a_mant_reg <= op_a[MANT_W-1:0];
    a_exp_reg  <= op_a[`ATW_SF_W-1:MANT_W];
    b_mant_reg <= op_b_mant;
    b_exp_reg  <= op_b_exp;
    negate_reg <= op_negate;
  end

  // STAGE 2: SIGN AND EXPONENT ALIGNMENT
  // A zero operand takes no part in choosing the exponent, so the other one
  // passes through without losing bits.
  wire signed [NEG_MANT_W-1:0] b_wide = {b_mant_reg[B_MANT_W-1], b_mant_reg};
  wire signed [   EXP_W:0] a_minus_b = {a_exp_reg[EXP_W-1], a_exp_reg} - {b_exp_reg[EXP_W-1], b_exp_reg};
  wire signed [   EXP_W:0] b_minus_a = {b_exp_reg[EXP_W-1], b_exp_reg} - {a_exp_reg[EXP_W-1], a_exp_reg};
  wire a_zero = (a_mant_reg == {MANT_W{1'b0}});
  wire b_zero = (b_mant_reg == {B_MANT_W{1'b0}});

  reg [SHIFT_W-1:0] a_shift_next;
  reg [SHIFT_W-1:0] b_shift_next;
  reg [EXP_W-1:0] high_exp_next;

  always @(*) begin
    a_shift_next  = {SHIFT_W{1'b0}};
    b_shift_next  = {SHIFT_W{1'b0}};
    high_exp_next = a_exp_reg;
    if (b_zero) begin
      high_exp_next = a_exp_reg;
    end else if (a_zero) begin
      high_exp_next = b_exp_reg;
    end else if (!a_minus_b[EXP_W]) begin
      high_exp_next = a_exp_reg;
      b_shift_next = (a_minus_b > $signed(SHIFT_LIMIT_WIDE)) ? SHIFT_LIMIT : a_minus_b[SHIFT_W-1:0];
    end else begin
      high_exp_next = b_exp_reg;
      a_shift_next = (b_minus_a > $signed(SHIFT_LIMIT_WIDE)) ? SHIFT_LIMIT : b_minus_a[SHIFT_W-1:0];
    end
  end

  reg [    MANT_W-1:0] a_mant_stage2_reg;
  reg [NEG_MANT_W-1:0] b_mant_stage2_reg;
  reg [   SHIFT_W-1:0] a_shift_reg;
  reg [   SHIFT_W-1:0] b_shift_reg;
  reg [     EXP_W-1:0] high_exp_stage2_reg;

  always @(posedge clk) begin
    a_mant_stage2_reg   <= a_mant_reg;
    b_mant_stage2_reg   <= negate_reg ? -b_wide : b_wide;
    a_shift_reg         <= a_shift_next;
    b_shift_reg         <= b_shift_next;
    high_exp_stage2_reg <= high_exp_next;
  end

  // STAGE 3: ALIGN SHIFT
  wire signed [SUM_W-1:0] a_unshifted = {
    {(SUM_W - 2 * MANT_W) {a_mant_stage2_reg[MANT_W-1]}}, a_mant_stage2_reg, {MANT_W{1'b0}}
  };
  wire signed [SUM_W-1:0] b_unshifted = {b_mant_stage2_reg, {MANT_W{1'b0}}};

  reg [SUM_W-1:0] a_aligned_reg;
  reg [SUM_W-1:0] b_aligned_reg;
  reg [EXP_W-1:0] high_exp_stage3_reg;

  always @(posedge clk) begin
    a_aligned_reg       <= a_unshifted >>> a_shift_reg;
    b_aligned_reg       <= b_unshifted >>> b_shift_reg;
    high_exp_stage3_reg <= high_exp_stage2_reg;
  end

  // STAGE 4: SPLIT SUM WITH CARRY SELECT
  // Three parts, with the middle and high parts summed for both carries in.
  reg [LOW_W:0] low_sum_reg;
  reg [MID_W:0] mid_sum_reg;
  reg [MID_W:0] mid_sum_carry_reg;
  reg [HIGH_W-1:0] high_sum_reg;
  reg [HIGH_W-1:0] high_sum_carry_reg;
  reg [EXP_W-1:0] high_exp_stage4_reg;

  wire [MID_W-1:0] a_mid = a_aligned_reg[MID_LSB+:MID_W];
  wire [MID_W-1:0] b_mid = b_aligned_reg[MID_LSB+:MID_W];
  wire [HIGH_W-1:0] a_high = a_aligned_reg[HIGH_LSB+:HIGH_W];
  wire [HIGH_W-1:0] b_high = b_aligned_reg[HIGH_LSB+:HIGH_W];

  always @(posedge clk) begin
    low_sum_reg <= {1'b0, a_aligned_reg[LOW_W-1:0]} + {1'b0, b_aligned_reg[LOW_W-1:0]};
    mid_sum_reg <= {1'b0, a_mid} + {1'b0, b_mid};
    mid_sum_carry_reg <= {1'b0, a_mid} + {1'b0, b_mid} + 1'b1;
    high_sum_reg <= a_high + b_high;
    high_sum_carry_reg <= a_high + b_high + 1'b1;
    high_exp_stage4_reg <= high_exp_stage3_reg;
  end

  // STAGE 5: SUM AND LEADING SIGN COUNT
  wire low_carry = low_sum_reg[LOW_W];
  wire mid_carry = mid_sum_reg[MID_W] || (low_carry && mid_sum_carry_reg[MID_W]);
  wire [SUM_W-1:0] sum = {
    mid_carry ? high_sum_carry_reg : high_sum_reg,
    low_carry ? mid_sum_carry_reg[MID_W-1:0] : mid_sum_reg[MID_W-1:0],
    low_sum_reg[LOW_W-1:0]
  };
  wire [SUM_W-2:0] sign_change = sum[SUM_W-1:1] ^ sum[SUM_W-2:0];

  reg [COUNT_W-1:0] sign_count_next;
  integer bit_index;

  // Counts the bits below the sign that still equal it; a sum of 0 or -1
  // counts them all.
  always @(*) begin
    sign_count_next = FULL_COUNT;
    for (bit_index = 0; bit_index < SUM_W - 1; bit_index = bit_index + 1) begin
      if (sign_change[bit_index]) begin
        sign_count_next = TOP_COUNT - bit_index[COUNT_W-1:0];
      end
    end
  end

  reg [  SUM_W-1:0] sum_reg;
  reg [COUNT_W-1:0] sign_count_reg;
  reg               sum_zero_reg;
  reg [  EXP_W-1:0] high_exp_stage5_reg;

  always @(posedge clk) begin
    sum_reg             <= sum;
    sign_count_reg      <= sign_count_next;
    sum_zero_reg        <= (sum == {SUM_W{1'b0}});
    high_exp_stage5_reg <= high_exp_stage4_reg;
  end

  // STAGE 6: NORMALIZE
  // The mantissa is the top 32 bits after the redundant sign bits are shifted
  // out, which floors when bits fall off and pads with zeros otherwise.
  // verilator lint_off UNUSEDSIGNAL
  // The bits below the mantissa are dropped, which is the floor rounding.
  wire [SUM_W-1:0] sum_shifted = sum_reg << sign_count_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [  EXP_W-1:0] exp_normal = high_exp_stage5_reg + NORM_OFFSET -
      {{(EXP_W - COUNT_W) {1'b0}}, sign_count_reg};

  reg [`ATW_SF_W-1:0] result_reg;

  always @(posedge clk) begin
    if (sum_zero_reg) begin
      result_reg <= {`ATW_SF_W{1'b0}};
    end else begin
      result_reg <= {exp_normal, sum_shifted[SUM_W-1:SUM_W-MANT_W]};
    end
  end

  // OUTPUTS
  assign result_valid = valid_reg[5];
  assign result_tag   = tag_reg[5];
  assign result       = result_reg;

endmodule
