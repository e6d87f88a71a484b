// Setup arithmetic from the band pose and a plane record to the tile's integer matrix.
`include "atw_defines.vh"

module atw_setup_math (
    input clk,
    input rst_n,

    // Tile jobs
    input                      s_job_valid,
    output                     s_job_ready,
    input                      s_job_eye,
    input  [  `ATW_BAND_W-1:0] s_job_band,
    input  [  `ATW_TILE_W-1:0] s_job_tile_x,
    input                      s_job_new_band_eye,
    input  [  `ATW_POSE_W-1:0] s_job_pose,
    input  [`ATW_MATRIX_W-1:0] s_job_a,
    input  [`ATW_MATRIX_W-1:0] s_job_b,
    input  [             47:0] s_job_normal,
    input  [             31:0] s_job_rho,

    // Tile matrices
    output                   m_tile_valid,
    input                    m_tile_ready,
    output [   `ATW_G_W-1:0] m_tile_g,
    output                   m_tile_eye,
    output [`ATW_BAND_W-1:0] m_tile_band,
    output [`ATW_TILE_W-1:0] m_tile_x
);

  // verilator lint_off UNUSEDPARAM
  `include "atw_setup_math.vh"
  // verilator lint_on UNUSEDPARAM

  localparam SF_W = `ATW_SF_W;
  localparam MANT_W = `ATW_SF_MANT_W;
  localparam EXP_W = `ATW_SF_EXP_W;
  localparam GI_W = `ATW_GI_W;
  localparam RAW_W = MANT_W + 1;
  localparam SLOTS = 9;
  localparam SLOT_W = 4;
  localparam ENTRY_W = 32;
  localparam HALF_W = 16;
  localparam [EXP_W-1:0] EXP_A = -12'sd16;
  localparam [EXP_W-1:0] EXP_B = -12'sd28;
  localparam [EXP_W-1:0] EXP_Q1_15 = -12'sd15;
  localparam [EXP_W-1:0] EXP_Q_DOUBLE = -12'sd14;
  localparam [EXP_W-1:0] EXP_RHO = -12'sd40;
  localparam [EXP_W-1:0] EXP_INTEGER = 12'sd0;
  localparam [EXP_W:0] GI_HEADROOM = 13'd9;
  localparam [EXP_W:0] GI_RIGHT_LIMIT = 13'd32;

  // SEQUENCER
  reg running_reg;
  reg [PC_W-1:0] pc_reg;
  reg [INSTRUCTION_W-1:0] instruction_reg;
  reg [WAIT_W-1:0] wait_reg;
  reg job_ready_reg;
  reg tile_valid_reg;

  wire [OP_W-1:0] op = instruction_reg[OP_LSB+:OP_W];
  wire [REG_W-1:0] dst = instruction_reg[DST_LSB+:REG_W];
  wire [REG_W-1:0] src_a = instruction_reg[SRC_A_LSB+:REG_W];
  wire [REG_W-1:0] src_b = instruction_reg[SRC_B_LSB+:REG_W];
  wire [WAIT_W-1:0] wait_count = instruction_reg[WAIT_W-1:0];

  // The job stays on the port until its matrix is out, so raw inputs are read
  // straight from it and the job is taken only at the end.
  wire start = !running_reg && !job_ready_reg && s_job_valid;
  wire issue = running_reg && (wait_reg == {WAIT_W{1'b0}}) && !((op == OP_EMAX) && tile_valid_reg);
  wire done = issue && (op == OP_DONE);
  wire [PC_W-1:0] fetch_address = start ? (s_job_new_band_eye ? PROGRAM_BAND : PROGRAM_TILE) : pc_reg;
  wire [INSTRUCTION_W-1:0] rom_instruction;

  atw_setup_math_rom u_rom (
      .address    (fetch_address),
      .instruction(rom_instruction)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      pc_reg          <= {PC_W{1'b0}};
      instruction_reg <= {INSTRUCTION_W{1'b0}};
      wait_reg        <= {WAIT_W{1'b0}};
      job_ready_reg   <= 1'b0;
    end else begin
      job_ready_reg <= done;
      if (start) begin
        running_reg     <= 1'b1;
        instruction_reg <= rom_instruction;
        pc_reg          <= fetch_address + 1'b1;
        wait_reg        <= {WAIT_W{1'b0}};
      end else if (issue) begin
        instruction_reg <= rom_instruction;
        pc_reg          <= pc_reg + 1'b1;
        wait_reg        <= wait_count;
        if (done) begin
          running_reg <= 1'b0;
        end
      end else if (running_reg && (wait_reg != {WAIT_W{1'b0}})) begin
        wait_reg <= wait_reg - 1'b1;
      end
    end
  end

  // REGISTER FILE
  reg     [ SF_W-1:0] registers        [0:REGISTERS-1];
  reg     [ SF_W-1:0] read_a;
  reg     [ SF_W-1:0] read_b;
  wire                mul_result_valid;
  wire    [REG_W-1:0] mul_result_tag;
  wire    [ SF_W-1:0] mul_result;
  wire                add_result_valid;
  wire    [REG_W-1:0] add_result_tag;
  wire    [ SF_W-1:0] add_result;
  integer             read_index;
  integer             write_index;

  always @(*) begin
    read_a = {SF_W{1'b0}};
    read_b = {SF_W{1'b0}};
    for (read_index = 0; read_index < REGISTERS; read_index = read_index + 1) begin
      if (src_a == read_index[REG_W-1:0]) begin
        read_a = registers[read_index];
      end
      if (src_b == read_index[REG_W-1:0]) begin
        read_b = registers[read_index];
      end
    end
  end

  always @(posedge clk) begin
    for (write_index = 0; write_index < REGISTERS; write_index = write_index + 1) begin
      if (mul_result_valid && (mul_result_tag == write_index[REG_W-1:0])) begin
        registers[write_index] <= mul_result;
      end
      if (add_result_valid && (add_result_tag == write_index[REG_W-1:0])) begin
        registers[write_index] <= add_result;
      end
    end
  end

  // RAW INPUTS
  reg [RAW_W-1:0] raw_mant;
  reg [EXP_W-1:0] raw_exp;
  integer raw_entry;

  always @(*) begin
    raw_mant = {RAW_W{1'b0}};
    raw_exp  = EXP_INTEGER;
    for (raw_entry = 0; raw_entry < 9; raw_entry = raw_entry + 1) begin
      if (src_a == RAW_A00 + raw_entry[REG_W-1:0]) begin
        raw_mant = {s_job_a[raw_entry*ENTRY_W+ENTRY_W-1], s_job_a[raw_entry*ENTRY_W+:ENTRY_W]};
        raw_exp  = EXP_A;
      end
      if (src_a == RAW_B00 + raw_entry[REG_W-1:0]) begin
        raw_mant = {s_job_b[raw_entry*ENTRY_W+ENTRY_W-1], s_job_b[raw_entry*ENTRY_W+:ENTRY_W]};
        raw_exp  = EXP_B;
      end
    end
    case (src_a)
      RAW_T0:  raw_mant = {{(RAW_W - HALF_W) {s_job_pose[79]}}, s_job_pose[79:64]};
      RAW_T1:  raw_mant = {{(RAW_W - HALF_W) {s_job_pose[95]}}, s_job_pose[95:80]};
      RAW_T2:  raw_mant = {{(RAW_W - HALF_W) {s_job_pose[111]}}, s_job_pose[111:96]};
      RAW_QW: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[15]}}, s_job_pose[15:0]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_QX: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[31]}}, s_job_pose[31:16]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_QY: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[47]}}, s_job_pose[47:32]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_QZ: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[63]}}, s_job_pose[63:48]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_QX2: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[31]}}, s_job_pose[31:16]};
        raw_exp  = EXP_Q_DOUBLE;
      end
      RAW_QY2: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[47]}}, s_job_pose[47:32]};
        raw_exp  = EXP_Q_DOUBLE;
      end
      RAW_QZ2: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_pose[63]}}, s_job_pose[63:48]};
        raw_exp  = EXP_Q_DOUBLE;
      end
      RAW_ONE: raw_mant = {{(RAW_W - 1) {1'b0}}, 1'b1};
      RAW_X0:  raw_mant = {{(RAW_W - `ATW_TILE_W - 5) {1'b0}}, s_job_tile_x, 5'd0};
      RAW_Y0:  raw_mant = {{(RAW_W - `ATW_BAND_W - 5) {1'b0}}, s_job_band, 5'd0};
      RAW_N0: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_normal[15]}}, s_job_normal[15:0]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_N1: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_normal[31]}}, s_job_normal[31:16]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_N2: begin
        raw_mant = {{(RAW_W - HALF_W) {s_job_normal[47]}}, s_job_normal[47:32]};
        raw_exp  = EXP_Q1_15;
      end
      RAW_RHO: begin
        raw_mant = {1'b0, s_job_rho};
        raw_exp  = EXP_RHO;
      end
      default: ;
    endcase
  end

  // MULTIPLIER
  wire mul_issue = issue && (op == OP_MUL);

  atw_sf_mul #(
      .TAG_WIDTH(REG_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (mul_issue),
      .op_tag      (dst),
      .op_a        (read_a),
      .op_b        (read_b),
      .result_valid(mul_result_valid),
      .result_tag  (mul_result_tag),
      .result      (mul_result)
  );

  // ADDER
  // LOAD and NEGC add their b operand to zero; NEGC takes only the sign of a.
  wire add_load = (op == OP_LOAD);
  wire add_issue = issue && (add_load || (op == OP_ADD) || (op == OP_SUB) || (op == OP_NEGC));
  wire add_a_zero = add_load || (op == OP_NEGC);
  wire add_negate = (op == OP_SUB) || ((op == OP_NEGC) && read_a[MANT_W-1]);
  wire [RAW_W-1:0] add_b_mant = add_load ? raw_mant : {read_b[MANT_W-1], read_b[MANT_W-1:0]};
  wire [EXP_W-1:0] add_b_exp = add_load ? raw_exp : read_b[SF_W-1:MANT_W];

  atw_sf_add #(
      .TAG_WIDTH(REG_W)
  ) u_add (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (add_issue),
      .op_negate   (add_negate),
      .op_tag      (dst),
      .op_a        (add_a_zero ? {SF_W{1'b0}} : read_a),
      .op_b_mant   (add_b_mant),
      .op_b_exp    (add_b_exp),
      .result_valid(add_result_valid),
      .result_tag  (add_result_tag),
      .result      (add_result)
  );

  // LARGEST EXPONENT
  // Two stages: three groups of three, then the groups. GI reads the result
  // one cycle after its own issue, so EMAX needs no wait of its own.
  function [EXP_W:0] larger;  // {present, exponent}
    input [EXP_W:0] left;
    input [EXP_W:0] right;
    begin
      if (!right[EXP_W]) begin
        larger = left;
      end else if (!left[EXP_W]) begin
        larger = right;
      end else if ($signed(left[EXP_W-1:0]) >= $signed(right[EXP_W-1:0])) begin
        larger = left;
      end else begin
        larger = right;
      end
    end
  endfunction

  reg  [  EXP_W:0] candidate                             [0:SLOTS-1];
  reg  [  EXP_W:0] group_max_reg                         [      0:2];
  reg  [  EXP_W:0] overall_max;
  reg  [EXP_W-1:0] emax_reg;
  wire             emax_issue = issue && (op == OP_EMAX);

  localparam integer GT_BASE = {26'd0, REG_GT00};
  integer candidate_index;

  always @(*) begin
    for (candidate_index = 0; candidate_index < SLOTS; candidate_index = candidate_index + 1) begin
      candidate[candidate_index] = {
        registers[GT_BASE+candidate_index][MANT_W-1:0] != {MANT_W{1'b0}},
        registers[GT_BASE+candidate_index][SF_W-1:MANT_W]
      };
    end
    overall_max = larger(larger(group_max_reg[0], group_max_reg[1]), group_max_reg[2]);
  end

  always @(posedge clk) begin
    if (emax_issue) begin
      group_max_reg[0] <= larger(larger(candidate[0], candidate[1]), candidate[2]);
      group_max_reg[1] <= larger(larger(candidate[3], candidate[4]), candidate[5]);
      group_max_reg[2] <= larger(larger(candidate[6], candidate[7]), candidate[8]);
    end
    emax_reg <= overall_max[EXP_W] ? overall_max[EXP_W-1:0] : {EXP_W{1'b0}};
  end

  // INTEGER CONVERSION
  // Stage 1 reads the entry, stage 2 picks the shift, stage 3 shifts, stage 4 rounds into the
  // output slot.
  reg [2:0] gi_valid_reg;
  reg [SLOT_W-1:0] gi_slot_reg[0:2];
  reg [MANT_W-1:0] gi_mant_reg;
  reg [EXP_W-1:0] gi_exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gi_valid_reg <= 3'd0;
    end else begin
      gi_valid_reg <= {gi_valid_reg[1:0], issue && (op == OP_GI)};
    end
  end

  always @(posedge clk) begin
    gi_slot_reg[0] <= dst[SLOT_W-1:0];
    gi_slot_reg[1] <= gi_slot_reg[0];
    gi_slot_reg[2] <= gi_slot_reg[1];
    gi_mant_reg    <= read_a[MANT_W-1:0];
    gi_exp_reg     <= read_a[SF_W-1:MANT_W];
  end

  // Shifts past 31 flush the entry, so only the low five bits of the left
  // shift matter; the right shift is the negated left shift.
  wire signed [EXP_W:0] gi_exp_wide = {gi_exp_reg[EXP_W-1], gi_exp_reg};
  wire signed [EXP_W:0] emax_wide = {emax_reg[EXP_W-1], emax_reg};
  wire signed [EXP_W:0] right_shift = emax_wide - gi_exp_wide - $signed(GI_HEADROOM);
  wire [4:0] left_shift = gi_exp_reg[4:0] - emax_reg[4:0] + GI_HEADROOM[4:0];
  wire gi_right = !right_shift[EXP_W] && (right_shift != {(EXP_W + 1) {1'b0}});

  // A rounded right shift by s is taken as a shift by s - 1, then an add of one and a shift by
  // one, which gives the same floor of (x + 2^(s-1)) / 2^s without an add ahead of the shifter.
  wire [4:0] right_shift_less_one = right_shift[4:0] - 5'd1;

  reg [MANT_W-1:0] gi_mant_stage2_reg;
  reg [4:0] gi_shift_reg;
  reg gi_right_reg;
  reg gi_zero_reg;

  always @(posedge clk) begin
    gi_mant_stage2_reg <= gi_mant_reg;
    gi_right_reg <= gi_right;
    gi_shift_reg <= gi_right ? right_shift_less_one : left_shift;
    gi_zero_reg <= (gi_mant_reg == {MANT_W{1'b0}}) || (gi_right && (right_shift >= $signed(
        GI_RIGHT_LIMIT
    )));
  end

  // The right shift sits in a signed wire of its own, because a ternary with
  // an unsigned arm would turn it into a logical shift.
  wire signed [GI_W-1:0] gi_mant_signed = {
    {(GI_W - MANT_W) {gi_mant_stage2_reg[MANT_W-1]}}, gi_mant_stage2_reg
  };
  wire signed [GI_W-1:0] gi_shifted_right = gi_mant_signed >>> gi_shift_reg;
  wire [GI_W-1:0] gi_shifted_left = gi_mant_signed << gi_shift_reg;

  reg [GI_W-1:0] gi_stage3_reg;
  reg gi_right_stage3_reg;

  always @(posedge clk) begin
    if (gi_zero_reg) begin
      gi_stage3_reg <= {GI_W{1'b0}};
    end else if (gi_right_reg) begin
      gi_stage3_reg <= gi_shifted_right;
    end else begin
      gi_stage3_reg <= gi_shifted_left;
    end
    gi_right_stage3_reg <= gi_right_reg && !gi_zero_reg;
  end

  // After a right shift the value fits 33 bits, so the rounding add stays that wide.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MANT_W+1:0] gi_incremented = {gi_stage3_reg[MANT_W], gi_stage3_reg[MANT_W:0]} +
      {{(MANT_W + 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GI_W-1:0] gi_rounded = {
    {(GI_W - MANT_W - 1) {gi_incremented[MANT_W+1]}}, gi_incremented[MANT_W+1:1]
  };
  wire [GI_W-1:0] gi_value = gi_right_stage3_reg ? gi_rounded : gi_stage3_reg;

  reg [`ATW_G_W-1:0] gi_reg;
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (gi_valid_reg[2] && (gi_slot_reg[2] == slot[SLOT_W-1:0])) begin
        gi_reg[slot*GI_W+:GI_W] <= gi_value;
      end
    end
  end

  // OUTPUT
  reg                   tile_eye_reg;
  reg [`ATW_BAND_W-1:0] tile_band_reg;
  reg [`ATW_TILE_W-1:0] tile_x_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_valid_reg <= 1'b0;
    end else if (done) begin
      tile_valid_reg <= 1'b1;
    end else if (m_tile_ready) begin
      tile_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (done) begin
      tile_eye_reg  <= s_job_eye;
      tile_band_reg <= s_job_band;
      tile_x_reg    <= s_job_tile_x;
    end
  end

  assign s_job_ready  = job_ready_reg;
  assign m_tile_valid = tile_valid_reg;
  assign m_tile_g     = gi_reg;
  assign m_tile_eye   = tile_eye_reg;
  assign m_tile_band  = tile_band_reg;
  assign m_tile_x     = tile_x_reg;

endmodule
