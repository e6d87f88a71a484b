// Shadow, pending, due and active configuration sets with their validation.
`include "atw_defines.vh"

module atw_regs_config #(
    parameter AXI_ADDR_WIDTH = 40
) (
    input wire clk,
    input wire rst_n,

    // Register access
    input  wire [11:2] address,
    input  wire        write_enable,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strobe,
    output wire        config_hit,
    output wire [31:0] read_data,

    // Commit
    input  wire       validate_start,
    output wire       validate_done,
    output wire       validate_pass,
    output wire [7:0] validate_rule,
    output wire       validate_eye,
    input  wire       commit_accept,
    input  wire       display_vsync,
    input  wire       pipeline_idle,
    output wire       set_pending,
    output wire       set_due,
    output wire       set_applied,

    // Active set
    output wire [                11:0] cfg_out_width,
    output wire [                11:0] cfg_out_height,
    output wire [                11:0] cfg_active_start,
    output wire [                 5:0] cfg_band_lead,
    output wire [                31:0] cfg_stale_limit,
    output wire [ 2*`ATW_MATRIX_W-1:0] cfg_a,
    output wire [ 2*`ATW_MATRIX_W-1:0] cfg_b,
    output wire [2*AXI_ADDR_WIDTH-1:0] cfg_src_base,
    output wire [  2*`ATW_COORD_W-1:0] cfg_src_width,
    output wire [  2*`ATW_COORD_W-1:0] cfg_src_height,
    output wire [  2*`ATW_PITCH_W-1:0] cfg_src_pitch,
    output wire [2*AXI_ADDR_WIDTH-1:0] cfg_plane_base,
    output wire [2*AXI_ADDR_WIDTH-1:0] cfg_out_base,
    output wire [  2*`ATW_PITCH_W-1:0] cfg_out_pitch
);

  localparam EYES = 2;
  localparam WORD_W = 32;
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam MATRIX_ENTRIES = 9;
  localparam SHARED_WORDS = 3;
  localparam INDEX_W = 6;

  // Register pages
  localparam [11:0] SHARED_BASE = `ATW_REG_OUT_SIZE;
  localparam [11:0] LEFT_BASE = `ATW_REG_EYE_LEFT;
  localparam [11:0] RIGHT_BASE = `ATW_REG_EYE_RIGHT;

  // Word selects inside the shared and eye pages
  localparam [11:0] OFFSET_TIMING = `ATW_REG_TIMING - `ATW_REG_OUT_SIZE;
  localparam [11:0] OFFSET_STALE_LIMIT = `ATW_REG_STALE_LIMIT - `ATW_REG_OUT_SIZE;
  localparam [7:0] OFFSET_A = `ATW_EYE_A;
  localparam [7:0] OFFSET_B = `ATW_EYE_B;
  localparam [7:0] OFFSET_SRC_BASE_LO = `ATW_EYE_SRC_BASE_LO;
  localparam [7:0] OFFSET_SRC_BASE_HI = `ATW_EYE_SRC_BASE_HI;
  localparam [7:0] OFFSET_SRC_SIZE = `ATW_EYE_SRC_SIZE;
  localparam [7:0] OFFSET_SRC_PITCH = `ATW_EYE_SRC_PITCH;
  localparam [7:0] OFFSET_PLANE_BASE_LO = `ATW_EYE_PLANE_BASE_LO;
  localparam [7:0] OFFSET_PLANE_BASE_HI = `ATW_EYE_PLANE_BASE_HI;
  localparam [7:0] OFFSET_OUT_BASE_LO = `ATW_EYE_OUT_BASE_LO;
  localparam [7:0] OFFSET_OUT_BASE_HI = `ATW_EYE_OUT_BASE_HI;
  localparam [7:0] OFFSET_OUT_PITCH = `ATW_EYE_OUT_PITCH;

  localparam [INDEX_W-1:0] WORD_OUT_SIZE = 6'd0;
  localparam [INDEX_W-1:0] WORD_TIMING = OFFSET_TIMING[7:2];
  localparam [INDEX_W-1:0] WORD_STALE_LIMIT = OFFSET_STALE_LIMIT[7:2];
  localparam [INDEX_W-1:0] WORD_A = OFFSET_A[7:2];
  localparam [INDEX_W-1:0] WORD_B = OFFSET_B[7:2];
  localparam [INDEX_W-1:0] WORD_SRC_BASE_LO = OFFSET_SRC_BASE_LO[7:2];
  localparam [INDEX_W-1:0] WORD_SRC_BASE_HI = OFFSET_SRC_BASE_HI[7:2];
  localparam [INDEX_W-1:0] WORD_SRC_SIZE = OFFSET_SRC_SIZE[7:2];
  localparam [INDEX_W-1:0] WORD_SRC_PITCH = OFFSET_SRC_PITCH[7:2];
  localparam [INDEX_W-1:0] WORD_PLANE_BASE_LO = OFFSET_PLANE_BASE_LO[7:2];
  localparam [INDEX_W-1:0] WORD_PLANE_BASE_HI = OFFSET_PLANE_BASE_HI[7:2];
  localparam [INDEX_W-1:0] WORD_OUT_BASE_LO = OFFSET_OUT_BASE_LO[7:2];
  localparam [INDEX_W-1:0] WORD_OUT_BASE_HI = OFFSET_OUT_BASE_HI[7:2];
  localparam [INDEX_W-1:0] WORD_OUT_PITCH = OFFSET_OUT_PITCH[7:2];

  localparam [INDEX_W-1:0] SHARED_COUNT = 6'd3;
  localparam [INDEX_W-1:0] EYE_COUNT = WORD_OUT_PITCH + 6'd1;
  localparam [INDEX_W-1:0] RIGHT_FIRST = SHARED_COUNT + EYE_COUNT;
  localparam EYE_WORDS = EYE_COUNT;
  localparam WORDS = SHARED_WORDS + EYES * EYE_WORDS;

  // Writable bits of the words with reserved fields
  localparam [WORD_W-1:0] SIZE_FIELDS = 32'h0FFF_0FFF;
  localparam [WORD_W-1:0] TIMING_FIELDS = 32'h003F_0FFF;

  localparam SET_W = 12 + 12 + 12 + 6 + 32 + 4 * `ATW_MATRIX_W + 6 * ADDR_W +
      4 * `ATW_COORD_W + 4 * `ATW_PITCH_W;

  // ADDRESS DECODE
  wire [INDEX_W-1:0] word_offset = address[7:2];
  wire right_page = (address[11:8] == RIGHT_BASE[11:8]);
  wire shared_hit = (address[11:8] == SHARED_BASE[11:8]) && (word_offset < SHARED_COUNT);
  wire eye_hit = ((address[11:8] == LEFT_BASE[11:8]) || right_page) && (word_offset < EYE_COUNT);
  wire [INDEX_W-1:0] eye_first_word = right_page ? RIGHT_FIRST : SHARED_COUNT;
  wire [INDEX_W-1:0] word_index = shared_hit ? word_offset : eye_first_word + word_offset;

  reg [WORD_W-1:0] field_mask;

  always @(*) begin
    field_mask = {WORD_W{1'b1}};
    if (shared_hit && (word_offset == WORD_OUT_SIZE)) begin
      field_mask = SIZE_FIELDS;
    end
    if (shared_hit && (word_offset == WORD_TIMING)) begin
      field_mask = TIMING_FIELDS;
    end
    if (eye_hit && (word_offset == WORD_SRC_SIZE)) begin
      field_mask = SIZE_FIELDS;
    end
  end

  wire [WORD_W-1:0] strobe_mask = {
    {8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}
  };
  wire [WORD_W-1:0] write_mask = strobe_mask & field_mask;

  // SHADOW SET
  reg [WORD_W-1:0] shadow_word_reg[0:WORDS-1];
  integer word;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        shadow_word_reg[word] <= {WORD_W{1'b0}};
      end
    end else if (write_enable && config_hit) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        if (word_index == word[INDEX_W-1:0]) begin
          shadow_word_reg[word] <= (shadow_word_reg[word] & ~write_mask) |
              (write_data & write_mask);
        end
      end
    end
  end

  // Read as a compare per word, so that no index runs past the last word
  reg [WORD_W-1:0] shadow_read;

  always @(*) begin
    shadow_read = {WORD_W{1'b0}};
    for (word = 0; word < WORDS; word = word + 1) begin
      if (word_index == word[INDEX_W-1:0]) begin
        shadow_read = shadow_word_reg[word];
      end
    end
  end

  assign config_hit = shared_hit || eye_hit;
  assign read_data  = config_hit ? shadow_read : {WORD_W{1'b0}};

  // SHADOW FIELDS
  wire [               11:0] out_width = shadow_word_reg[WORD_OUT_SIZE][11:0];
  wire [               11:0] out_height = shadow_word_reg[WORD_OUT_SIZE][27:16];
  wire [               11:0] active_start = shadow_word_reg[WORD_TIMING][11:0];
  wire [                5:0] band_lead = shadow_word_reg[WORD_TIMING][21:16];
  wire [         WORD_W-1:0] stale_limit = shadow_word_reg[WORD_STALE_LIMIT];

  wire [2*`ATW_MATRIX_W-1:0] shadow_a;
  wire [2*`ATW_MATRIX_W-1:0] shadow_b;
  wire [    EYES*WORD_W-1:0] src_size;
  wire [  EYES*2*WORD_W-1:0] src_base;
  wire [    EYES*WORD_W-1:0] src_pitch;
  wire [  EYES*2*WORD_W-1:0] plane_base;
  wire [  EYES*2*WORD_W-1:0] out_base;
  wire [    EYES*WORD_W-1:0] out_pitch;
  wire [    EYES*ADDR_W-1:0] shadow_src_base;
  wire [ 2*`ATW_COORD_W-1:0] shadow_src_width;
  wire [ 2*`ATW_COORD_W-1:0] shadow_src_height;
  wire [ 2*`ATW_PITCH_W-1:0] shadow_src_pitch;
  wire [    EYES*ADDR_W-1:0] shadow_plane_base;
  wire [    EYES*ADDR_W-1:0] shadow_out_base;
  wire [ 2*`ATW_PITCH_W-1:0] shadow_out_pitch;

  genvar eye;
  genvar entry;
  generate
    for (eye = 0; eye < EYES; eye = eye + 1) begin : gen_eye
      localparam FIRST = SHARED_WORDS + eye * EYE_WORDS;

      for (entry = 0; entry < MATRIX_ENTRIES; entry = entry + 1) begin : gen_entry
        assign shadow_a[(MATRIX_ENTRIES*eye+entry)*WORD_W+:WORD_W] =
            shadow_word_reg[FIRST+WORD_A+entry];
        assign shadow_b[(MATRIX_ENTRIES*eye+entry)*WORD_W+:WORD_W] =
            shadow_word_reg[FIRST+WORD_B+entry];
      end

      assign src_size[eye*WORD_W+:WORD_W] = shadow_word_reg[FIRST+WORD_SRC_SIZE];
      assign src_pitch[eye*WORD_W+:WORD_W] = shadow_word_reg[FIRST+WORD_SRC_PITCH];
      assign out_pitch[eye*WORD_W+:WORD_W] = shadow_word_reg[FIRST+WORD_OUT_PITCH];
      assign src_base[eye*2*WORD_W+:2*WORD_W] = {
        shadow_word_reg[FIRST+WORD_SRC_BASE_HI], shadow_word_reg[FIRST+WORD_SRC_BASE_LO]
      };
      assign plane_base[eye*2*WORD_W+:2*WORD_W] = {
        shadow_word_reg[FIRST+WORD_PLANE_BASE_HI], shadow_word_reg[FIRST+WORD_PLANE_BASE_LO]
      };
      assign out_base[eye*2*WORD_W+:2*WORD_W] = {
        shadow_word_reg[FIRST+WORD_OUT_BASE_HI], shadow_word_reg[FIRST+WORD_OUT_BASE_LO]
      };

      assign shadow_src_base[eye*ADDR_W+:ADDR_W] = src_base[eye*2*WORD_W+:ADDR_W];
      assign shadow_plane_base[eye*ADDR_W+:ADDR_W] = plane_base[eye*2*WORD_W+:ADDR_W];
      assign shadow_out_base[eye*ADDR_W+:ADDR_W] = out_base[eye*2*WORD_W+:ADDR_W];
      assign shadow_src_width[eye*`ATW_COORD_W+:`ATW_COORD_W] = src_size[eye*WORD_W+:12];
      assign shadow_src_height[eye*`ATW_COORD_W+:`ATW_COORD_W] = src_size[eye*WORD_W+16+:12];
      assign shadow_src_pitch[eye*`ATW_PITCH_W+:`ATW_PITCH_W] = src_pitch[eye*WORD_W+:20];
      assign shadow_out_pitch[eye*`ATW_PITCH_W+:`ATW_PITCH_W] = out_pitch[eye*WORD_W+:20];
    end
  endgenerate

  wire [SET_W-1:0] shadow_set = {
    out_width,
    out_height,
    active_start,
    band_lead,
    stale_limit,
    shadow_a,
    shadow_b,
    shadow_src_base,
    shadow_src_width,
    shadow_src_height,
    shadow_src_pitch,
    shadow_plane_base,
    shadow_out_base,
    shadow_out_pitch
  };

  // VALIDATION
  atw_regs_check #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (validate_start),
      .out_width   (out_width),
      .out_height  (out_height),
      .active_start(active_start),
      .band_lead   (band_lead),
      .src_size    (src_size),
      .src_base    (src_base),
      .src_pitch   (src_pitch),
      .plane_base  (plane_base),
      .out_base    (out_base),
      .out_pitch   (out_pitch),
      .done        (validate_done),
      .pass        (validate_pass),
      .rule        (validate_rule),
      .rule_eye    (validate_eye)
  );

  // PENDING, DUE AND ACTIVE SETS
  // A vsync moves the pending set as it was before this cycle, so a commit
  // accepted in the vsync cycle stays pending. The due set may be copied into
  // active in the same cycle as a vsync refills it.
  reg [SET_W-1:0] pending_set_reg;
  reg [SET_W-1:0] due_set_reg;
  reg [SET_W-1:0] active_set_reg;
  reg pending_valid_reg;
  reg due_valid_reg;

  wire apply = due_valid_reg && pipeline_idle;
  wire promote = display_vsync && pending_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
      due_valid_reg     <= 1'b0;
      pending_set_reg   <= {SET_W{1'b0}};
      due_set_reg       <= {SET_W{1'b0}};
      active_set_reg    <= {SET_W{1'b0}};
    end else begin
      if (commit_accept) begin
        pending_valid_reg <= 1'b1;
        pending_set_reg   <= shadow_set;
      end else if (display_vsync) begin
        pending_valid_reg <= 1'b0;
      end

      if (promote) begin
        due_valid_reg <= 1'b1;
        due_set_reg   <= pending_set_reg;
      end else if (apply) begin
        due_valid_reg <= 1'b0;
      end

      if (apply) begin
        active_set_reg <= due_set_reg;
      end
    end
  end

  assign set_pending = pending_valid_reg;
  assign set_due = due_valid_reg;
  assign set_applied = apply;

  // ACTIVE OUTPUTS
  assign {
    cfg_out_width,
    cfg_out_height,
    cfg_active_start,
    cfg_band_lead,
    cfg_stale_limit,
    cfg_a,
    cfg_b,
    cfg_src_base,
    cfg_src_width,
    cfg_src_height,
    cfg_src_pitch,
    cfg_plane_base,
    cfg_out_base,
    cfg_out_pitch
  } = active_set_reg;

endmodule
