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

  localparam integer LATENCY = 15;
  localparam integer ACC_W = `ATW_ACC_W;
  localparam integer COORD_Q_W = 24;
  localparam integer NORM_W = ACC_W - 1;  // magnitude bits of a positive w
  localparam integer SHIFT_W = 6;
  localparam integer DIVISOR_W = 24;  // d
  localparam integer SEED_W = 16;  // r0
  localparam integer INDEX_W = 8;
  localparam integer ERROR_W = 24;  // e2
  localparam integer DEVIATION_W = 16;  // f
  localparam integer SQUARE_W = 2 * DEVIATION_W;
  localparam integer TERM_W = 6;  // (f f) >> 23
  localparam integer TERM_LSB = 23;
  localparam integer RECIP_W = 24;  // rc
  localparam integer HALF_W = 16;
  localparam integer BYTE_W = 8;
  localparam integer PART_W = SEED_W + BYTE_W;  // seed times one byte
  localparam integer LOW_SUM_W = PART_W + 1;
  localparam integer REMAINDER_W = DIVISOR_W + SEED_W;
  localparam integer PRODUCT_W = 57;  // bits 71:15 of the 48 x 24 product
  localparam integer SPLIT_W = 21;  // low part of the last add
  localparam integer HIGH_TOP_W = RECIP_W + HALF_W - SPLIT_W;
  localparam integer RANGE_W = PRODUCT_W - COORD_Q_W;  // bits that must repeat the sign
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
  // e2 stays within 2^14 of 2^23 for every d, so f = e2 - 2^23 is the low half of e2 read as
  // signed. It gets its own register because it feeds both inputs of the square.
  (* keep *)
  reg signed [DEVIATION_W-1:0] deviation_5_reg;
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
      deviation_5_reg   <= error_next[DEVIATION_W-1:0];
      seed_low_5_reg    <= seed_4_reg;
      seed_middle_5_reg <= seed_4_reg;
      seed_high_5_reg   <= seed_4_reg;
      top_bit_5_reg     <= top_bit_4_reg;
      front_5_reg       <= front_4_reg;
      u_5_reg           <= u_4_reg;
      v_5_reg           <= v_4_reg;
    end
  end

  // STAGE 6: R0 E2 AS ONE PARTIAL PRODUCT PER BYTE OF E2, AND F F
  // f f is at most 2^28, so (f f) >> 23 is bits 28:23 of the square.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SQUARE_W-1:0] square = deviation_5_reg * deviation_5_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [  PART_W-1:0] c_low_6_reg;
  reg         [  PART_W-1:0] c_middle_6_reg;
  reg         [  PART_W-1:0] c_high_6_reg;
  (* keep *)
  reg         [  TERM_W-1:0] term_low_6_reg;  // (f f) >> 23, times r0 bits 7:0
  (* keep *)
  reg         [  TERM_W-1:0] term_high_6_reg;  // the same, times r0 bits 15:8
  reg         [  SEED_W-1:0] seed_6_reg;
  reg         [ SHIFT_W-1:0] top_bit_6_reg;
  reg                        front_6_reg;
  reg         [   ACC_W-1:0] u_6_reg;
  reg         [   ACC_W-1:0] v_6_reg;

  always @(posedge clk) begin
    if (enable) begin
      c_low_6_reg     <= error_5_reg[BYTE_W-1:0] * seed_low_5_reg;
      c_middle_6_reg  <= error_5_reg[2*BYTE_W-1:BYTE_W] * seed_middle_5_reg;
      c_high_6_reg    <= error_5_reg[ERROR_W-1:2*BYTE_W] * seed_high_5_reg;
      term_low_6_reg  <= square[TERM_LSB+:TERM_W];
      term_high_6_reg <= square[TERM_LSB+:TERM_W];
      seed_6_reg      <= seed_low_5_reg;
      top_bit_6_reg   <= top_bit_5_reg;
      front_6_reg     <= front_5_reg;
      u_6_reg         <= u_5_reg;
      v_6_reg         <= v_5_reg;
    end
  end

  // STAGE 7: LOW PRODUCT PLUS R0 TIMES THE SECOND-ORDER TERM
  // r0 e3 = r0 e2 + r0 ((f f) >> 23), and the second product is below 2^22, so it joins the
  // lowest partial product of r0 e2 here. Bits 7:0 of that sum are final bits of r0 e3 below rc.
  // Each byte of r0 takes its own copy of the term, because the fan-out of a single copy made
  // this the slowest path of the stage.
  wire [BYTE_W+TERM_W-1:0] correction_low = seed_6_reg[BYTE_W-1:0] * term_low_6_reg;
  wire [BYTE_W+TERM_W-1:0] correction_high = seed_6_reg[SEED_W-1:BYTE_W] * term_high_6_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_SUM_W-1:0] low_sum = {1'b0, c_low_6_reg} + {3'd0, correction_high, 8'd0} +
      {11'd0, correction_low};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [LOW_SUM_W-BYTE_W-1:0] low_7_reg;  // bits 24:8 of the low sum
  reg [PART_W-1:0] c_middle_7_reg;
  reg [PART_W-1:0] c_high_7_reg;
  reg [SHIFT_W-1:0] top_bit_7_reg;
  reg front_7_reg;
  reg [ACC_W-1:0] u_7_reg;
  reg [ACC_W-1:0] v_7_reg;

  always @(posedge clk) begin
    if (enable) begin
      low_7_reg      <= low_sum[LOW_SUM_W-1:BYTE_W];
      c_middle_7_reg <= c_middle_6_reg;
      c_high_7_reg   <= c_high_6_reg;
      top_bit_7_reg  <= top_bit_6_reg;
      front_7_reg    <= front_6_reg;
      u_7_reg        <= u_6_reg;
      v_7_reg        <= v_6_reg;
    end
  end

  // STAGE 8: RC = (R0 E3) >>> 15
  // rc is below 2^24 for every d, so bit 39 of r0 e3 is always clear and rc fits 24 bits. rc and
  // the coordinates are registered per axis in gen_axis below.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HALF_W-1:0] recip_sum = {15'd0, low_7_reg} + {8'd0, c_middle_7_reg} +
      {c_high_7_reg, 8'd0};  // r0 e3 from bit 8
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RECIP_W-1:0] recip = recip_sum[2*HALF_W-2-:RECIP_W];

  reg [SHIFT_W-1:0] top_bit_8_reg;
  reg front_8_reg;

  always @(posedge clk) begin
    if (enable) begin
      top_bit_8_reg <= top_bit_7_reg;
      front_8_reg   <= front_7_reg;
    end
  end

  // SHIFT AND FRONT FOR STAGES 9 TO 13
  reg     [SHIFT_W-1:0] top_bit_tail_reg[9:13];
  reg                   front_tail_reg  [9:13];
  integer               stage;

  always @(posedge clk) begin
    if (enable) begin
      top_bit_tail_reg[9] <= top_bit_8_reg;
      front_tail_reg[9]   <= front_8_reg;
      for (stage = 10; stage <= 13; stage = stage + 1) begin
        top_bit_tail_reg[stage] <= top_bit_tail_reg[stage-1];
        front_tail_reg[stage]   <= front_tail_reg[stage-1];
      end
    end
  end

  // FRONT FOR STAGES 14 AND 15
  reg front_14_reg;
  reg front_15_reg;

  always @(posedge clk) begin
    if (enable) begin
      front_14_reg <= front_tail_reg[13];
      front_15_reg <= front_14_reg;
    end
  end

  // U AND V TIMES RC
  // A 16-bit part of the coordinate times one byte of rc, from one product per byte of the part,
  // each taking its own copy of the byte of rc.
  function [PART_W-1:0] part_times_byte;
    input [HALF_W-1:0] part_value;
    input [BYTE_W-1:0] low_recip;  // times bits 7:0 of the part
    input [BYTE_W-1:0] high_recip;  // times bits 15:8 of the part
    reg [HALF_W-1:0] low_product;
    reg [HALF_W-1:0] high_product;
    begin
      low_product = part_value[BYTE_W-1:0] * low_recip;
      high_product = part_value[HALF_W-1:BYTE_W] * high_recip;
      part_times_byte = {high_product, {BYTE_W{1'b0}}} + {{BYTE_W{1'b0}}, low_product};
    end
  endfunction

  // The same for the signed top part.
  function signed [PART_W:0] top_part_times_byte;
    input [HALF_W-1:0] part_value;
    input [BYTE_W-1:0] low_recip;
    input [BYTE_W-1:0] high_recip;
    reg [HALF_W-1:0] low_product;
    reg signed [HALF_W:0] high_product;
    begin
      low_product = part_value[BYTE_W-1:0] * low_recip;
      high_product = $signed(part_value[HALF_W-1:BYTE_W]) * $signed({1'b0, high_recip});
      top_part_times_byte = {high_product, {BYTE_W{1'b0}}} + {{(BYTE_W + 1) {1'b0}}, low_product};
    end
  endfunction

  wire [ACC_W-1:0] coordinate[0:1];
  wire [COORD_Q_W-1:0] projected[0:1];

  assign coordinate[0] = u_7_reg;
  assign coordinate[1] = v_7_reg;

  genvar axis;
  generate
    for (axis = 0; axis < 2; axis = axis + 1) begin : gen_axis
      // Stage 8: one copy of the coordinate per byte of rc, and one copy of rc per byte of the
      // coordinate, so that every rc flop drives eight bit columns of a single product. With one
      // copy of rc per 16-bit part, that fan-out made the slowest path of the stage.
      (* keep *)
      reg [  ACC_W-1:0] coordinate_low_8_reg;  // times rc bits 7:0
      (* keep *)
      reg [  ACC_W-1:0] coordinate_middle_8_reg;  // times rc bits 15:8
      (* keep *)
      reg [  ACC_W-1:0] coordinate_high_8_reg;  // times rc bits 23:16
      (* keep *)
      reg [RECIP_W-1:0] recip_copy_0_8_reg;  // times coordinate bits 7:0
      (* keep *)
      reg [RECIP_W-1:0] recip_copy_1_8_reg;  // times coordinate bits 15:8
      (* keep *)
      reg [RECIP_W-1:0] recip_copy_2_8_reg;
      (* keep *)
      reg [RECIP_W-1:0] recip_copy_3_8_reg;
      (* keep *)
      reg [RECIP_W-1:0] recip_copy_4_8_reg;
      (* keep *)
      reg [RECIP_W-1:0] recip_copy_5_8_reg;  // times coordinate bits 47:40

      always @(posedge clk) begin
        if (enable) begin
          coordinate_low_8_reg    <= coordinate[axis];
          coordinate_middle_8_reg <= coordinate[axis];
          coordinate_high_8_reg   <= coordinate[axis];
          recip_copy_0_8_reg      <= recip;
          recip_copy_1_8_reg      <= recip;
          recip_copy_2_8_reg      <= recip;
          recip_copy_3_8_reg      <= recip;
          recip_copy_4_8_reg      <= recip;
          recip_copy_5_8_reg      <= recip;
        end
      end

      wire [HALF_W-1:0] part_0_low = coordinate_low_8_reg[HALF_W-1:0];
      wire [HALF_W-1:0] part_1_low = coordinate_low_8_reg[2*HALF_W-1:HALF_W];
      wire [HALF_W-1:0] part_2_low = coordinate_low_8_reg[ACC_W-1:2*HALF_W];
      wire [HALF_W-1:0] part_0_middle = coordinate_middle_8_reg[HALF_W-1:0];
      wire [HALF_W-1:0] part_1_middle = coordinate_middle_8_reg[2*HALF_W-1:HALF_W];
      wire [HALF_W-1:0] part_2_middle = coordinate_middle_8_reg[ACC_W-1:2*HALF_W];
      wire [HALF_W-1:0] part_0_high = coordinate_high_8_reg[HALF_W-1:0];
      wire [HALF_W-1:0] part_1_high = coordinate_high_8_reg[2*HALF_W-1:HALF_W];
      wire [HALF_W-1:0] part_2_high = coordinate_high_8_reg[ACC_W-1:2*HALF_W];

      // Stage 9: nine partial products, one per part of the coordinate and byte of rc
      // Bits 7:0 of the lowest product sit below every other product and carry nowhere.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PART_W-1:0] pp_00 = part_times_byte(
          part_0_low, recip_copy_0_8_reg[BYTE_W-1:0], recip_copy_1_8_reg[BYTE_W-1:0]
      );
      /* verilator lint_on UNUSEDSIGNAL */

      reg [HALF_W-1:0] pp_00_reg;  // bits 23:8
      reg [PART_W-1:0] pp_01_reg;
      reg [PART_W-1:0] pp_02_reg;
      reg [PART_W-1:0] pp_10_reg;
      reg [PART_W-1:0] pp_11_reg;
      reg [PART_W-1:0] pp_12_reg;
      reg signed [PART_W:0] pp_20_reg;
      reg signed [PART_W:0] pp_21_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [PART_W:0] pp_22_reg;  // only bits 23:0 reach the product
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (enable) begin
          pp_00_reg <= pp_00[PART_W-1:BYTE_W];
          pp_01_reg <= part_times_byte(
              part_0_middle,
              recip_copy_0_8_reg[HALF_W-1:BYTE_W],
              recip_copy_1_8_reg[HALF_W-1:BYTE_W]
          );
          pp_02_reg <= part_times_byte(
              part_0_high,
              recip_copy_0_8_reg[RECIP_W-1:HALF_W],
              recip_copy_1_8_reg[RECIP_W-1:HALF_W]
          );
          pp_10_reg <= part_times_byte(
              part_1_low, recip_copy_2_8_reg[BYTE_W-1:0], recip_copy_3_8_reg[BYTE_W-1:0]
          );
          pp_11_reg <= part_times_byte(
              part_1_middle,
              recip_copy_2_8_reg[HALF_W-1:BYTE_W],
              recip_copy_3_8_reg[HALF_W-1:BYTE_W]
          );
          pp_12_reg <= part_times_byte(
              part_1_high,
              recip_copy_2_8_reg[RECIP_W-1:HALF_W],
              recip_copy_3_8_reg[RECIP_W-1:HALF_W]
          );
          pp_20_reg <= top_part_times_byte(
              part_2_low, recip_copy_4_8_reg[BYTE_W-1:0], recip_copy_5_8_reg[BYTE_W-1:0]
          );
          pp_21_reg <= top_part_times_byte(
              part_2_middle,
              recip_copy_4_8_reg[HALF_W-1:BYTE_W],
              recip_copy_5_8_reg[HALF_W-1:BYTE_W]
          );
          pp_22_reg <= top_part_times_byte(
              part_2_high,
              recip_copy_4_8_reg[RECIP_W-1:HALF_W],
              recip_copy_5_8_reg[RECIP_W-1:HALF_W]
          );
        end
      end

      // Stage 10: sums at weights 2^8, 2^16 and 2^32
      // Bits 7:0 of the sum at 2^8 are final, and only bit 7 and the carry move on.
      /* verilator lint_off UNUSEDSIGNAL */
      reg [HALF_W+BYTE_W:0] sum_8_10_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [2*HALF_W:0] sum_16_10_reg;
      reg signed [2*HALF_W+1:0] sum_32_10_reg;
      reg [RECIP_W-1:0] sum_48_10_reg;  // modulo 2^24

      always @(posedge clk) begin
        if (enable) begin
          sum_8_10_reg <= {9'd0, pp_00_reg} + {1'b0, pp_01_reg};
          sum_16_10_reg <= {9'd0, pp_02_reg} + {9'd0, pp_10_reg} + {1'b0, pp_11_reg, 8'd0};
          sum_32_10_reg <= {10'd0, pp_12_reg} + {{9{pp_20_reg[PART_W]}}, pp_20_reg} +
              {pp_21_reg[PART_W], pp_21_reg, 8'd0};
          sum_48_10_reg <= pp_22_reg[RECIP_W-1:0];
        end
      end

      // Stage 11: one word from bit 16 and one from bit 32
      wire [2*HALF_W+1:0] low_upper = {17'd0, sum_8_10_reg[HALF_W+BYTE_W:BYTE_W]} +
          {1'b0, sum_16_10_reg};
      wire [RECIP_W-1:0] high_upper = {{(RECIP_W - HALF_W - 2) {sum_32_10_reg[2*HALF_W+1]}},
                                       sum_32_10_reg[2*HALF_W+1:HALF_W]} + sum_48_10_reg;

      reg [2*HALF_W+1:0] low_upper_11_reg;  // product bits 49:16 without the high word
      reg [RECIP_W+HALF_W-1:0] high_11_reg;  // added at bit 32, modulo 2^40
      reg round_11_reg;  // product bit 15

      always @(posedge clk) begin
        if (enable) begin
          low_upper_11_reg <= low_upper;
          high_11_reg      <= {high_upper, sum_32_10_reg[HALF_W-1:0]};
          round_11_reg     <= sum_8_10_reg[BYTE_W-1];
        end
      end

      // Stage 12: low part of the last add
      reg [SPLIT_W:0] final_low_12_reg;
      reg [HIGH_TOP_W-1:0] high_top_12_reg;
      reg [HALF_W:0] product_low_12_reg;  // product bits 31:15

      always @(posedge clk) begin
        if (enable) begin
          final_low_12_reg <= {4'd0, low_upper_11_reg[2*HALF_W+1:HALF_W]} +
              {1'b0, high_11_reg[SPLIT_W-1:0]};
          high_top_12_reg <= high_11_reg[RECIP_W+HALF_W-1:SPLIT_W];
          product_low_12_reg <= {low_upper_11_reg[HALF_W-1:0], round_11_reg};
        end
      end

      // Stage 13: high part of the last add
      wire [HIGH_TOP_W-1:0] final_high = high_top_12_reg +
          {{(HIGH_TOP_W - 1) {1'b0}}, final_low_12_reg[SPLIT_W]};

      reg signed [PRODUCT_W-1:0] product_13_reg;

      always @(posedge clk) begin
        if (enable) begin
          product_13_reg <= {final_high, final_low_12_reg[SPLIT_W-1:0], product_low_12_reg};
        end
      end

      // Stage 14: shift to 9 fraction bits and test the range
      // Bit 0 of the shifted value is the half that rounds, and the rest must fit 24 bits.
      wire signed [PRODUCT_W-1:0] shifted = product_13_reg >>> top_bit_tail_reg[13];
      wire all_zero = (shifted[PRODUCT_W-1:COORD_Q_W] == {RANGE_W{1'b0}});
      wire all_one = (shifted[PRODUCT_W-1:COORD_Q_W] == {RANGE_W{1'b1}});

      reg in_range_14_reg;
      reg negative_14_reg;
      reg [COORD_Q_W:0] fine_14_reg;

      always @(posedge clk) begin
        if (enable) begin
          in_range_14_reg <= all_zero || all_one;
          negative_14_reg <= shifted[PRODUCT_W-1];
          fine_14_reg     <= shifted[COORD_Q_W:0];
        end
      end

      // Stage 15: round half up and saturate
      // Rounding up can only carry the largest positive value out of range.
      wire [COORD_Q_W:0] rounded = {fine_14_reg[COORD_Q_W], fine_14_reg[COORD_Q_W:1]} +
          {{COORD_Q_W{1'b0}}, fine_14_reg[0]};
      wire overflow = rounded[COORD_Q_W] != rounded[COORD_Q_W-1];

      reg [COORD_Q_W-1:0] result_reg;

      always @(posedge clk) begin
        if (enable) begin
          if (!front_14_reg) begin
            result_reg <= {COORD_Q_W{1'b0}};
          end else if (in_range_14_reg && !overflow) begin
            result_reg <= rounded[COORD_Q_W-1:0];
          end else if (negative_14_reg) begin
            result_reg <= COORD_MIN;
          end else begin
            result_reg <= COORD_MAX;
          end
        end
      end

      assign projected[axis] = result_reg;
    end
  endgenerate

  // OUTPUTS
  assign out_valid = valid_reg[LATENCY-1];
  assign out_front = front_15_reg;
  assign out_uq    = projected[0];
  assign out_vq    = projected[1];

endmodule
