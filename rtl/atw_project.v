// Reciprocal of w and projection of u and v to source texels with 8 fraction bits.
`include "atw_defines.vh"

module atw_project (
    input                          clk,
    input                          rst_n,
    input                          enable,
    input                          in_valid,
    input  signed [`ATW_ACC_W-1:0] in_u,
    input  signed [`ATW_ACC_W-1:0] in_v,
    input  signed [`ATW_ACC_W-1:0] in_w,
    output                         out_valid,
    output                         out_front,
    output signed [          23:0] out_uq,
    output signed [          23:0] out_vq
);

  localparam integer LATENCY = 13;
  localparam integer ACC_W = `ATW_ACC_W;
  localparam integer COORD_Q_W = 24;
  localparam integer NORM_W = ACC_W - 1;  // magnitude bits of a positive w
  localparam integer SHIFT_W = 6;
  localparam integer DIVISOR_W = 24;  // d
  localparam integer SEED_W = 16;  // r0
  localparam integer INDEX_W = 8;
  localparam integer ERROR_W = 24;  // e2
  localparam integer RECIP_W = 25;  // rc
  localparam integer HALF_W = 16;
  localparam integer BYTE_W = 8;
  localparam integer PART_W = SEED_W + BYTE_W;  // seed times one byte
  localparam integer RECIP_TOP_W = RECIP_W - HALF_W;
  localparam integer TOP_PART_W = RECIP_TOP_W + BYTE_W;  // top of rc times one byte
  localparam integer REMAINDER_W = DIVISOR_W + SEED_W;
  localparam integer PRODUCT_W = 57;  // bits 72:16 of the 48 x 25 product
  localparam integer SPLIT_W = 21;  // low part of the last add
  localparam [31:0] TOP_BIT_VALUE = NORM_W - 1;
  localparam [SHIFT_W-1:0] TOP_BIT = TOP_BIT_VALUE[SHIFT_W-1:0];
  localparam signed [COORD_Q_W-1:0] COORD_MAX = {1'b0, {(COORD_Q_W - 1) {1'b1}}};
  localparam signed [COORD_Q_W-1:0] COORD_MIN = {1'b1, {(COORD_Q_W - 1) {1'b0}}};

  // VALID CHAIN
  reg [LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else if (enable) begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  // STAGE 1: LEADING ZERO COUNT OF W
  // A tree over a 64-bit word with w at the top. Each node takes the count of its upper half
  // while that half holds a one, so an all-zero w counts 63, as a binary search would.
  localparam integer TREE_W = 64;
  localparam integer TREE_GROUPS = TREE_W / 2;
  localparam integer FLAG_BITS = TREE_W - 1;
  localparam integer COUNT_BITS = 120;  // (L + 1) bits for each of the 32 >> L groups of level L

  function integer count_base;
    input integer tree_level;
    integer lower;
    begin
      count_base = 0;
      for (lower = 0; lower < tree_level; lower = lower + 1) begin
        count_base = count_base + (TREE_GROUPS >> lower) * (lower + 1);
      end
    end
  endfunction

  wire [    TREE_W-1:0] tree_input = {in_w[NORM_W-1:0], {(TREE_W - NORM_W) {1'b0}}};
  wire [ FLAG_BITS-1:0] group_one;  // a group holds a one
  wire [COUNT_BITS-1:0] group_count;

  genvar level;
  genvar group;
  generate
    for (group = 0; group < TREE_GROUPS; group = group + 1) begin : gen_pair
      assign group_one[group]   = tree_input[2*group+1] || tree_input[2*group];
      assign group_count[group] = !tree_input[2*group+1];
    end
    for (level = 1; level < SHIFT_W; level = level + 1) begin : gen_level
      localparam integer GROUPS = TREE_GROUPS >> level;
      localparam integer FLAG_BASE = TREE_W - (TREE_W >> level);
      localparam integer LOWER_FLAG_BASE = TREE_W - (TREE_W >> (level - 1));
      localparam integer BASE = count_base(level);
      localparam integer LOWER_BASE = count_base(level - 1);
      for (group = 0; group < GROUPS; group = group + 1) begin : gen_group
        wire upper_one = group_one[LOWER_FLAG_BASE+2*group+1];
        wire lower_one = group_one[LOWER_FLAG_BASE+2*group];
        wire [level-1:0] upper_count = group_count[LOWER_BASE+(2*group+1)*level+:level];
        wire [level-1:0] lower_count = group_count[LOWER_BASE+2*group*level+:level];

        assign group_one[FLAG_BASE+group] = upper_one || lower_one;
        assign group_count[BASE+group*(level+1)+:level+1] = upper_one ?
            {1'b0, upper_count} : {1'b1, lower_count};
      end
    end
  endgenerate

  wire [SHIFT_W-1:0] leading_zeros = group_count[COUNT_BITS-1-:SHIFT_W];
  wire               w_nonzero = group_one[FLAG_BITS-1];

  reg  [ NORM_W-1:0] w_1_reg;
  reg  [SHIFT_W-1:0] leading_zeros_1_reg;
  reg                front_1_reg;
  reg  [  ACC_W-1:0] u_1_reg;
  reg  [  ACC_W-1:0] v_1_reg;

  always @(posedge clk) begin
    if (enable) begin
      w_1_reg             <= in_w[NORM_W-1:0];
      leading_zeros_1_reg <= leading_zeros;
      front_1_reg         <= !in_w[ACC_W-1] && w_nonzero;
      u_1_reg             <= in_u;
      v_1_reg             <= in_v;
    end
  end

  // STAGE 2: NORMALIZE W
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   NORM_W-1:0] normal = w_1_reg << leading_zeros_1_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [DIVISOR_W-1:0] divisor_2_reg;
  reg  [  SHIFT_W-1:0] top_bit_2_reg;  // position of the leading one of w
  reg                  front_2_reg;
  reg  [    ACC_W-1:0] u_2_reg;
  reg  [    ACC_W-1:0] v_2_reg;

  always @(posedge clk) begin
    if (enable) begin
      divisor_2_reg <= normal[NORM_W-1-:DIVISOR_W];
      top_bit_2_reg <= TOP_BIT - leading_zeros_1_reg;
      front_2_reg   <= front_1_reg;
      u_2_reg       <= u_1_reg;
      v_2_reg       <= v_1_reg;
    end
  end

  // STAGE 3: SEED
  // The seed is held once per partial product, so that no flop drives two multipliers.
  wire [SEED_W-1:0] seed;

  atw_recip_table u_recip_table (
      .index(divisor_2_reg[DIVISOR_W-2-:INDEX_W]),
      .seed (seed)
  );

  reg [DIVISOR_W-1:0] divisor_3_reg;
  (* keep *)
  reg [SEED_W-1:0] seed_low_3_reg;
  (* keep *)
  reg [SEED_W-1:0] seed_middle_3_reg;
  (* keep *)
  reg [SEED_W-1:0] seed_high_3_reg;
  reg [SHIFT_W-1:0] top_bit_3_reg;
  reg front_3_reg;
  reg [ACC_W-1:0] u_3_reg;
  reg [ACC_W-1:0] v_3_reg;

  always @(posedge clk) begin
    if (enable) begin
      divisor_3_reg     <= divisor_2_reg;
      seed_low_3_reg    <= seed;
      seed_middle_3_reg <= seed;
      seed_high_3_reg   <= seed;
      top_bit_3_reg     <= top_bit_2_reg;
      front_3_reg       <= front_2_reg;
      u_3_reg           <= u_2_reg;
      v_3_reg           <= v_2_reg;
    end
  end

  // STAGE 4: P = D R0 AS ONE PARTIAL PRODUCT PER BYTE OF D
  reg [ PART_W-1:0] p_low_4_reg;
  reg [ PART_W-1:0] p_middle_4_reg;
  reg [ PART_W-1:0] p_high_4_reg;
  reg [ SEED_W-1:0] seed_4_reg;
  reg [SHIFT_W-1:0] top_bit_4_reg;
  reg               front_4_reg;
  reg [  ACC_W-1:0] u_4_reg;
  reg [  ACC_W-1:0] v_4_reg;

  always @(posedge clk) begin
    if (enable) begin
      p_low_4_reg    <= divisor_3_reg[BYTE_W-1:0] * seed_low_3_reg;
      p_middle_4_reg <= divisor_3_reg[2*BYTE_W-1:BYTE_W] * seed_middle_3_reg;
      p_high_4_reg   <= divisor_3_reg[DIVISOR_W-1:2*BYTE_W] * seed_high_3_reg;
      seed_4_reg     <= seed_low_3_reg;
      top_bit_4_reg  <= top_bit_3_reg;
      front_4_reg    <= front_3_reg;
      u_4_reg        <= u_3_reg;
      v_4_reg        <= v_3_reg;
    end
  end

  // STAGE 5: E2 = (2^40 - P) >>> 16
  // p lies between 1 and 2^40 - 1 for a normalized divisor, so 0 - p modulo 2^40 is exactly
  // 2^40 - p and its top 24 bits are e2. The three subtractions form one adder tree.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REMAINDER_W-1:0] remainder = {REMAINDER_W{1'b0}} - {16'd0, p_low_4_reg} -
      {8'd0, p_middle_4_reg, 8'd0} - {p_high_4_reg, 16'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ERROR_W-1:0] error_next = remainder[REMAINDER_W-1-:ERROR_W];

  reg [ERROR_W-1:0] error_5_reg;
  (* keep *)
  reg [SEED_W-1:0] seed_low_5_reg;
  (* keep *)
  reg [SEED_W-1:0] seed_middle_5_reg;
  (* keep *)
  reg [SEED_W-1:0] seed_high_5_reg;
  reg [SHIFT_W-1:0] top_bit_5_reg;
  reg front_5_reg;
  reg [ACC_W-1:0] u_5_reg;
  reg [ACC_W-1:0] v_5_reg;

  always @(posedge clk) begin
    if (enable) begin
      error_5_reg       <= error_next;
      seed_low_5_reg    <= seed_4_reg;
      seed_middle_5_reg <= seed_4_reg;
      seed_high_5_reg   <= seed_4_reg;
      top_bit_5_reg     <= top_bit_4_reg;
      front_5_reg       <= front_4_reg;
      u_5_reg           <= u_4_reg;
      v_5_reg           <= v_4_reg;
    end
  end

  // STAGE 6: R0 E2 AS ONE PARTIAL PRODUCT PER BYTE OF E2
  // Bits 7:0 of the lowest product are final bits of r0 e2 below rc and are dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ PART_W-1:0] c_low = error_5_reg[BYTE_W-1:0] * seed_low_5_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ SEED_W-1:0] c_low_6_reg;  // bits 23:8 of the low product
  reg  [ PART_W-1:0] c_middle_6_reg;
  reg  [ PART_W-1:0] c_high_6_reg;
  reg  [SHIFT_W-1:0] top_bit_6_reg;
  reg                front_6_reg;
  reg  [  ACC_W-1:0] u_6_reg;
  reg  [  ACC_W-1:0] v_6_reg;

  always @(posedge clk) begin
    if (enable) begin
      c_low_6_reg    <= c_low[PART_W-1:BYTE_W];
      c_middle_6_reg <= error_5_reg[2*BYTE_W-1:BYTE_W] * seed_middle_5_reg;
      c_high_6_reg   <= error_5_reg[ERROR_W-1:2*BYTE_W] * seed_high_5_reg;
      top_bit_6_reg  <= top_bit_5_reg;
      front_6_reg    <= front_5_reg;
      u_6_reg        <= u_5_reg;
      v_6_reg        <= v_5_reg;
    end
  end

  // STAGE 7: RC = (R0 E2) >>> 15
  // rc and the coordinates are registered per axis in gen_axis below.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HALF_W-1:0] recip_sum = {16'd0, c_low_6_reg} + {8'd0, c_middle_6_reg} +
      {c_high_6_reg, 8'd0};  // r0 e2 from bit 8
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip = recip_sum[2*HALF_W-1-:RECIP_W];

  reg [SHIFT_W-1:0] top_bit_7_reg;
  reg front_7_reg;

  always @(posedge clk) begin
    if (enable) begin
      top_bit_7_reg <= top_bit_6_reg;
      front_7_reg   <= front_6_reg;
    end
  end

  // SHIFT AND FRONT FOR STAGES 8 TO 12
  reg     [SHIFT_W-1:0] top_bit_tail_reg[8:12];
  reg                   front_tail_reg  [8:12];
  integer               stage;

  always @(posedge clk) begin
    if (enable) begin
      top_bit_tail_reg[8] <= top_bit_7_reg;
      front_tail_reg[8]   <= front_7_reg;
      for (stage = 9; stage <= 12; stage = stage + 1) begin
        top_bit_tail_reg[stage] <= top_bit_tail_reg[stage-1];
        front_tail_reg[stage]   <= front_tail_reg[stage-1];
      end
    end
  end

  // U AND V TIMES RC
  wire [ACC_W-1:0] coordinate[0:1];
  wire [COORD_Q_W-1:0] projected[0:1];

  assign coordinate[0] = u_6_reg;
  assign coordinate[1] = v_6_reg;

  genvar axis;
  generate
    for (axis = 0; axis < 2; axis = axis + 1) begin : gen_axis
      // Stage 7: one copy of rc per part of the coordinate, with a second copy of its top bits
      // for the upper bytes of parts 0 and 1, and one copy of the coordinate per slice of rc, so
      // that every operand flop drives a single multiplier.
      (* keep *)
      reg [ACC_W-1:0] coordinate_low_7_reg;  // times rc bits 7:0
      (* keep *)
      reg [ACC_W-1:0] coordinate_middle_7_reg;  // times rc bits 15:8
      (* keep *)
      reg [ACC_W-1:0] coordinate_high_7_reg;  // times rc bits 24:16
      (* keep *)
      reg [RECIP_W-1:0] recip_part_0_7_reg;
      (* keep *)
      reg [RECIP_W-1:0] recip_part_1_7_reg;
      (* keep *)
      reg [RECIP_W-1:0] recip_part_2_7_reg;
      (* keep *)
      reg [RECIP_TOP_W-1:0] recip_top_part_0_7_reg;
      (* keep *)
      reg [RECIP_TOP_W-1:0] recip_top_part_1_7_reg;

      always @(posedge clk) begin
        if (enable) begin
          coordinate_low_7_reg    <= coordinate[axis];
          coordinate_middle_7_reg <= coordinate[axis];
          coordinate_high_7_reg   <= coordinate[axis];
          recip_part_0_7_reg      <= recip;
          recip_part_1_7_reg      <= recip;
          recip_part_2_7_reg      <= recip;
          recip_top_part_0_7_reg  <= recip[RECIP_W-1:HALF_W];
          recip_top_part_1_7_reg  <= recip[RECIP_W-1:HALF_W];
        end
      end

      wire [HALF_W-1:0] part_0_low = coordinate_low_7_reg[HALF_W-1:0];
      wire [HALF_W-1:0] part_1_low = coordinate_low_7_reg[2*HALF_W-1:HALF_W];
      wire signed [HALF_W-1:0] part_2_low = coordinate_low_7_reg[ACC_W-1:2*HALF_W];
      wire [HALF_W-1:0] part_0_middle = coordinate_middle_7_reg[HALF_W-1:0];
      wire [HALF_W-1:0] part_1_middle = coordinate_middle_7_reg[2*HALF_W-1:HALF_W];
      wire signed [HALF_W-1:0] part_2_middle = coordinate_middle_7_reg[ACC_W-1:2*HALF_W];
      wire [HALF_W-1:0] part_0_high = coordinate_high_7_reg[HALF_W-1:0];
      wire [HALF_W-1:0] part_1_high = coordinate_high_7_reg[2*HALF_W-1:HALF_W];
      wire signed [HALF_W-1:0] part_2_high = coordinate_high_7_reg[ACC_W-1:2*HALF_W];
      wire [BYTE_W-1:0] recip_0_part_0 = recip_part_0_7_reg[BYTE_W-1:0];
      wire [BYTE_W-1:0] recip_1_part_0 = recip_part_0_7_reg[HALF_W-1:BYTE_W];
      wire [RECIP_TOP_W-1:0] recip_2_part_0 = recip_part_0_7_reg[RECIP_W-1:HALF_W];
      wire [BYTE_W-1:0] recip_0_part_1 = recip_part_1_7_reg[BYTE_W-1:0];
      wire [BYTE_W-1:0] recip_1_part_1 = recip_part_1_7_reg[HALF_W-1:BYTE_W];
      wire [RECIP_TOP_W-1:0] recip_2_part_1 = recip_part_1_7_reg[RECIP_W-1:HALF_W];
      wire [BYTE_W-1:0] recip_0_part_2 = recip_part_2_7_reg[BYTE_W-1:0];
      wire [BYTE_W-1:0] recip_1_part_2 = recip_part_2_7_reg[HALF_W-1:BYTE_W];
      wire [RECIP_TOP_W-1:0] recip_2_part_2 = recip_part_2_7_reg[RECIP_W-1:HALF_W];

      // Stage 8: eleven partial products
      // Parts 0 and 1 take each byte of rc and their own bytes times its top bits, part 2 takes
      // each of the three slices of rc.
      // Bits 7:0 of the lowest product sit below every other product and carry nowhere.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PART_W-1:0] pp_00 = part_0_low * recip_0_part_0;
      /* verilator lint_on UNUSEDSIGNAL */

      reg [HALF_W-1:0] pp_00_reg;  // bits 23:8
      reg [PART_W-1:0] pp_01_reg;
      reg [TOP_PART_W-1:0] pp_02_reg;
      reg [TOP_PART_W-1:0] pp_03_reg;
      reg [PART_W-1:0] pp_10_reg;
      reg [PART_W-1:0] pp_11_reg;
      reg [TOP_PART_W-1:0] pp_12_reg;
      reg [TOP_PART_W-1:0] pp_13_reg;
      reg signed [PART_W:0] pp_20_reg;
      reg signed [PART_W:0] pp_21_reg;
      reg signed [RECIP_W-1:0] pp_22_reg;

      always @(posedge clk) begin
        if (enable) begin
          pp_00_reg <= pp_00[PART_W-1:BYTE_W];
          pp_01_reg <= part_0_middle * recip_1_part_0;
          pp_02_reg <= part_0_high[BYTE_W-1:0] * recip_2_part_0;
          pp_03_reg <= part_0_high[HALF_W-1:BYTE_W] * recip_top_part_0_7_reg;
          pp_10_reg <= part_1_low * recip_0_part_1;
          pp_11_reg <= part_1_middle * recip_1_part_1;
          pp_12_reg <= part_1_high[BYTE_W-1:0] * recip_2_part_1;
          pp_13_reg <= part_1_high[HALF_W-1:BYTE_W] * recip_top_part_1_7_reg;
          pp_20_reg <= part_2_low * $signed({1'b0, recip_0_part_2});
          pp_21_reg <= part_2_middle * $signed({1'b0, recip_1_part_2});
          pp_22_reg <= part_2_high * $signed({1'b0, recip_2_part_2});
        end
      end

      // Stage 9: sums at weights 2^8, 2^16 and 2^32
      // Bits 7:0 of the sum at 2^8 are final, so only its carry moves on.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [HALF_W+BYTE_W:0] sum_8_9_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [2*HALF_W:0] sum_16_9_reg;
      reg signed [2*HALF_W+1:0] sum_32_9_reg;
      reg signed [RECIP_W-1:0] sum_48_9_reg;

      always @(posedge clk) begin
        if (enable) begin
          sum_8_9_reg <= {9'd0, pp_00_reg} + {1'b0, pp_01_reg};
          sum_16_9_reg <= {16'd0, pp_02_reg} + {8'd0, pp_03_reg, 8'd0} + {9'd0, pp_10_reg} +
              {1'b0, pp_11_reg, 8'd0};
          sum_32_9_reg <= {17'd0, pp_12_reg} + {9'd0, pp_13_reg, 8'd0} +
              {{9{pp_20_reg[PART_W]}}, pp_20_reg} + {pp_21_reg[PART_W], pp_21_reg, 8'd0};
          sum_48_9_reg <= pp_22_reg;
        end
      end

      // Stage 10: one word from bit 16 and one from bit 32
      wire [2*HALF_W+1:0] low_upper = {17'd0, sum_8_9_reg[HALF_W+BYTE_W:BYTE_W]} +
          {1'b0, sum_16_9_reg};
      wire [RECIP_W-1:0] high_upper = {{(RECIP_W - HALF_W - 2) {sum_32_9_reg[2*HALF_W+1]}},
                                       sum_32_9_reg[2*HALF_W+1:HALF_W]} + sum_48_9_reg;

      reg [2*HALF_W+1:0] low_upper_10_reg;  // product bits 49:16 without the high word
      reg [RECIP_W+HALF_W-1:0] high_10_reg;  // added at bit 32, modulo 2^41

      always @(posedge clk) begin
        if (enable) begin
          low_upper_10_reg <= low_upper;
          high_10_reg      <= {high_upper, sum_32_9_reg[HALF_W-1:0]};
        end
      end

      // Stage 11: low part of the last add
      reg [SPLIT_W:0] final_low_11_reg;
      reg [RECIP_W+HALF_W-SPLIT_W-1:0] high_top_11_reg;
      reg [HALF_W-1:0] product_low_11_reg;

      always @(posedge clk) begin
        if (enable) begin
          final_low_11_reg <= {4'd0, low_upper_10_reg[2*HALF_W+1:HALF_W]} +
              {1'b0, high_10_reg[SPLIT_W-1:0]};
          high_top_11_reg <= high_10_reg[RECIP_W+HALF_W-1:SPLIT_W];
          product_low_11_reg <= low_upper_10_reg[HALF_W-1:0];
        end
      end

      // Stage 12: high part of the last add
      wire [RECIP_W+HALF_W-SPLIT_W-1:0] final_high = high_top_11_reg +
          {{(RECIP_W + HALF_W - SPLIT_W - 1) {1'b0}}, final_low_11_reg[SPLIT_W]};

      reg signed [PRODUCT_W-1:0] product_12_reg;

      always @(posedge clk) begin
        if (enable) begin
          product_12_reg <= {final_high, final_low_11_reg[SPLIT_W-1:0], product_low_11_reg};
        end
      end

      // Stage 13: shift to 8 fraction bits and saturate
      wire signed [PRODUCT_W-1:0] shifted = product_12_reg >>> top_bit_tail_reg[12];
      wire all_zero = (shifted[PRODUCT_W-1:COORD_Q_W-1] == {(PRODUCT_W - COORD_Q_W + 1) {1'b0}});
      wire all_one = (shifted[PRODUCT_W-1:COORD_Q_W-1] == {(PRODUCT_W - COORD_Q_W + 1) {1'b1}});

      reg [COORD_Q_W-1:0] result_reg;

      always @(posedge clk) begin
        if (enable) begin
          if (!front_tail_reg[12]) begin
            result_reg <= {COORD_Q_W{1'b0}};
          end else if (all_zero || all_one) begin
            result_reg <= shifted[COORD_Q_W-1:0];
          end else if (shifted[PRODUCT_W-1]) begin
            result_reg <= COORD_MIN;
          end else begin
            result_reg <= COORD_MAX;
          end
        end
      end

      assign projected[axis] = result_reg;
    end
  endgenerate

  reg front_13_reg;

  always @(posedge clk) begin
    if (enable) begin
      front_13_reg <= front_tail_reg[12];
    end
  end

  // OUTPUTS
  assign out_valid = valid_reg[LATENCY-1];
  assign out_front = front_13_reg;
  assign out_uq    = projected[0];
  assign out_vq    = projected[1];

endmodule
