// Lens corrector cache data side: fill buffer, in-order commit, channel planes, poison and texel read.
`include "atw_ldc_defines.vh"

module atw_ldc_cache_data #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter MAX_READ_BURSTS = 32,
    parameter CACHE_ROWS      = 16,
    parameter FILL_ID_W       = $clog2(MAX_READ_BURSTS),    // derived
    parameter RING            = 1 << FILL_ID_W,             // derived
    parameter INDEX_W         = $clog2(CACHE_ROWS) - 1 + 6  // derived
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Queue head
    input  wire                                         s_head_valid,
    output wire                                         s_head_ready,
    input  wire [                `ATW_LDC_CHANNELS-1:0] s_head_channels,
    input  wire                                         s_head_last,
    input  wire                                         s_head_sof,
    input  wire                                         s_head_eol,
    input  wire                                         s_head_eof,
    input  wire                                         s_head_poison,
    input  wire [                `ATW_LDC_CHANNELS-1:0] s_head_inside,
    input  wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] s_head_fx,
    input  wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] s_head_fy,
    input  wire [              `ATW_LDC_CHANNELS*4-1:0] s_head_x0_offset,
    input  wire [              `ATW_LDC_CHANNELS*4-1:0] s_head_x1_offset,
    input  wire [                `ATW_LDC_CHANNELS-1:0] s_head_row_bit,
    input  wire [                `ATW_LDC_CHANNELS-1:0] s_head_column_bit,
    input  wire [                `ATW_LDC_CHANNELS-1:0] s_head_x_span,
    input  wire [                `ATW_LDC_CHANNELS-1:0] s_head_y_span,
    input  wire [              `ATW_LDC_CHANNELS*4-1:0] s_head_used,
    input  wire [      `ATW_LDC_CHANNELS*4*INDEX_W-1:0] s_head_index,
    input  wire [              `ATW_LDC_CHANNELS*4-1:0] s_head_miss,
    input  wire [    `ATW_LDC_CHANNELS*4*FILL_ID_W-1:0] s_head_fill_id,

    // Fill beats from fetch
    input wire                       fill_beat_valid,
    input wire [      FILL_ID_W-1:0] fill_beat_id,
    input wire [`ATW_LDC_BEAT_W-1:0] fill_beat_index,
    input wire [ AXI_DATA_WIDTH-1:0] fill_beat_data,

    // Fill entry state
    input  wire [     RING-1:0] done,
    input  wire [     RING-1:0] error,
    output wire                 commit_valid,
    output wire [FILL_ID_W-1:0] commit_id,

    // Texels toward filter
    output wire                                         texel_valid,
    input  wire                                         texel_ready,
    output wire [`ATW_LDC_CHANNELS*`ATW_LDC_QUAD_W-1:0] texel_quad,
    output wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fx,
    output wire [`ATW_LDC_CHANNELS*`ATW_LDC_FRAC_W-1:0] texel_fy,
    output wire [                `ATW_LDC_CHANNELS-1:0] texel_channels,
    output wire [                `ATW_LDC_CHANNELS-1:0] texel_inside,
    output wire                                         texel_poison,
    output wire                                         texel_last,
    output wire                                         texel_sof,
    output wire                                         texel_eol,
    output wire                                         texel_eof,

    output wire empty
);

  localparam CHANNELS = `ATW_LDC_CHANNELS;
  localparam FRAC_W = `ATW_LDC_FRAC_W;
  localparam QUAD_W = `ATW_LDC_QUAD_W;
  localparam BANKS = 4;
  localparam POSITIONS = CHANNELS * BANKS;
  localparam ENTRIES = 1 << INDEX_W;
  localparam TEXEL_W = 8;
  localparam WORD_W = 16 * TEXEL_W;
  localparam LANE_W = 64;
  localparam FILL_LANES = 8;
  localparam BEAT_LANES = AXI_DATA_WIDTH / LANE_W;

  // INFO LAYOUT
  // Entry fields that ride from the head to the output.
  localparam I_Y_SPAN = 0;
  localparam I_X_SPAN = I_Y_SPAN + CHANNELS;
  localparam I_COLUMN_BIT = I_X_SPAN + CHANNELS;
  localparam I_ROW_BIT = I_COLUMN_BIT + CHANNELS;
  localparam I_X1_OFFSET = I_ROW_BIT + CHANNELS;
  localparam I_X0_OFFSET = I_X1_OFFSET + CHANNELS * 4;
  localparam I_FY = I_X0_OFFSET + CHANNELS * 4;
  localparam I_FX = I_FY + CHANNELS * FRAC_W;
  localparam I_INSIDE = I_FX + CHANNELS * FRAC_W;
  localparam I_EOF = I_INSIDE + CHANNELS;
  localparam I_EOL = I_EOF + 1;
  localparam I_SOF = I_EOL + 1;
  localparam I_LAST = I_SOF + 1;
  localparam I_CHANNELS = I_LAST + 1;
  localparam INFO_W = I_CHANNELS + CHANNELS;

  // OUTPUT LAYOUT
  localparam OUT_W = INFO_W - I_FY + 1 + CHANNELS * QUAD_W;
  localparam OUT_DEPTH = 6;
  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] OUT_CREDITS = OUT_DEPTH;

  wire [INFO_W-1:0] head_info = {
    s_head_channels,
    s_head_last,
    s_head_sof,
    s_head_eol,
    s_head_eof,
    s_head_inside,
    s_head_fx,
    s_head_fy,
    s_head_x0_offset,
    s_head_x1_offset,
    s_head_row_bit,
    s_head_column_bit,
    s_head_x_span,
    s_head_y_span
  };

  // BEAT INPUT
  reg beat_valid_reg;
  reg [FILL_ID_W-1:0] beat_id_reg;
  reg [`ATW_LDC_BEAT_W-1:0] beat_index_reg;
  reg [AXI_DATA_WIDTH-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= fill_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (fill_beat_valid) begin
      beat_id_reg    <= fill_beat_id;
      beat_index_reg <= fill_beat_index;
      beat_data_reg  <= fill_beat_data;
    end
  end

  // FILL BUFFER
  // One RAM per 64-bit lane of the line, so that a beat writes only its own lanes.
  reg                          commit_issue;
  reg  [        FILL_ID_W-1:0] commit_fill_id;
  wire [FILL_LANES*LANE_W-1:0] fill_read_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FILL_LANES*LANE_W-1:0] fill_alpha_unused = fill_read_data;  // alpha is not stored
  /* verilator lint_on UNUSEDSIGNAL */

  genvar fill_lane;
  generate
    for (fill_lane = 0; fill_lane < FILL_LANES; fill_lane = fill_lane + 1) begin : gen_fill_lane
      localparam [31:0] LANE_BEAT = fill_lane / BEAT_LANES;
      localparam LANE_OFFSET = (fill_lane % BEAT_LANES) * LANE_W;

      atw_ram_1r1w #(
          .DEPTH(RING),
          .WIDTH(LANE_W)
      ) u_fill (
          .clk          (clk),
          .write_enable (beat_valid_reg && (beat_index_reg == LANE_BEAT[`ATW_LDC_BEAT_W-1:0])),
          .write_address(beat_id_reg),
          .write_data   (beat_data_reg[LANE_OFFSET+:LANE_W]),
          .read_enable  (commit_issue),
          .read_address (commit_fill_id),
          .read_data    (fill_read_data[fill_lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // SEQUENCER
  // Each cycle issues one operation on the banks: the commit of the head's next missed line
  // once its fill is done, or, with every line in place, the head's read. Both reach the banks
  // two cycles later, so the banks see them in issue order. Under flush the head is popped
  // without either.
  reg [POSITIONS-1:0] committed_reg;
  reg [POSITIONS-1:0] committed_next;
  reg [CREDIT_W-1:0] credit_reg;
  wire [POSITIONS-1:0] pending = s_head_miss & ~committed_reg;
  wire [POSITIONS-1:0] pending_first = pending & (~pending + 1'b1);
  wire texel_pop;
  wire                  read_issue = !flush && s_head_valid && (pending == {POSITIONS{1'b0}})
      && (credit_reg != {CREDIT_W{1'b0}});

  // Every line's fill is looked up at once, so the completion test does not wait for the pick.
  reg [POSITIONS-1:0] line_done;
  reg [1:0] commit_bank;
  reg [INDEX_W-1:0] commit_index;
  integer position;

  always @(*) begin
    commit_bank    = 2'd0;
    commit_fill_id = {FILL_ID_W{1'b0}};
    commit_index   = {INDEX_W{1'b0}};
    for (position = 0; position < POSITIONS; position = position + 1) begin
      line_done[position] = done[s_head_fill_id[position*FILL_ID_W+:FILL_ID_W]];
      if (pending_first[position]) begin
        commit_bank    = position[1:0];
        commit_fill_id = s_head_fill_id[position*FILL_ID_W+:FILL_ID_W];
        commit_index   = s_head_index[position*INDEX_W+:INDEX_W];
      end
    end
    commit_issue   = !flush && s_head_valid && ((pending_first & line_done) != {POSITIONS{1'b0}});
    committed_next = committed_reg;
    if (commit_issue) begin
      committed_next = committed_reg | pending_first;
    end
    if (read_issue || flush) begin
      committed_next = {POSITIONS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      committed_reg <= {POSITIONS{1'b0}};
      credit_reg    <= OUT_CREDITS;
    end else begin
      committed_reg <= committed_next;
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, texel_pop}
          - {{(CREDIT_W - 1) {1'b0}}, read_issue};
    end
  end

  assign s_head_ready = read_issue || flush;

  // OPERATION STAGE 1
  reg                         op1_valid_reg;
  reg                         op1_commit_reg;
  reg [        FILL_ID_W-1:0] op1_fill_id_reg;
  reg [                  1:0] op1_commit_bank_reg;
  reg [          INDEX_W-1:0] op1_commit_index_reg;
  reg [POSITIONS*INDEX_W-1:0] op1_index_reg;
  reg [        POSITIONS-1:0] op1_used_reg;
  reg [         CHANNELS-1:0] op1_read_reg;
  reg                         op1_poison_reg;
  reg [           INFO_W-1:0] op1_info_reg;

  always @(posedge clk) begin
    op1_fill_id_reg      <= commit_fill_id;
    op1_commit_bank_reg  <= commit_bank;
    op1_commit_index_reg <= commit_index;
    op1_index_reg        <= s_head_index;
    op1_used_reg         <= s_head_used;
    op1_read_reg         <= s_head_channels & s_head_inside;
    op1_poison_reg       <= s_head_poison;
    op1_info_reg         <= head_info;
  end

  // BANK ADDRESSES
  reg [POSITIONS*INDEX_W-1:0] op1_bank_address;
  reg [        POSITIONS-1:0] op1_bank_enable;

  always @(*) begin
    for (position = 0; position < POSITIONS; position = position + 1) begin
      if (op1_commit_reg) begin
        op1_bank_address[position*INDEX_W+:INDEX_W] = op1_commit_index_reg;
        op1_bank_enable[position] = op1_commit_bank_reg == position[1:0];
      end else begin
        op1_bank_address[position*INDEX_W+:INDEX_W] = op1_index_reg[position*INDEX_W+:INDEX_W];
        op1_bank_enable[position] = op1_read_reg[position/BANKS];
      end
    end
  end

  // OPERATION STAGE 2
  reg                          op2_valid_reg;
  reg                          op2_commit_reg;
  reg  [        FILL_ID_W-1:0] op2_fill_id_reg;
  reg  [                  1:0] op2_commit_bank_reg;
  reg  [          INDEX_W-1:0] op2_commit_index_reg;
  reg  [POSITIONS*INDEX_W-1:0] op2_bank_address_reg;
  wire [        POSITIONS-1:0] op2_bank_select;
  wire [        POSITIONS-1:0] op2_bank_write;
  reg  [        POSITIONS-1:0] op2_used_reg;
  reg                          op2_poison_reg;
  reg  [           INFO_W-1:0] op2_info_reg;
  wire                         op2_commit = op2_valid_reg && op2_commit_reg;

  always @(posedge clk) begin
    op2_commit_reg       <= op1_commit_reg;
    op2_fill_id_reg      <= op1_fill_id_reg;
    op2_commit_bank_reg  <= op1_commit_bank_reg;
    op2_commit_index_reg <= op1_commit_index_reg;
    op2_bank_address_reg <= op1_bank_address;
    op2_used_reg         <= op1_used_reg;
    op2_poison_reg       <= op1_poison_reg;
    op2_info_reg         <= op1_info_reg;
  end

  // BANK CONTROL
  // Every bank takes its own copy of the write flag and of its select, which already holds the
  // valid. A single write flag loaded the write pin of every macro (48 at CACHE_ROWS 32) and
  // missed the clock there. Keep stops synthesis from merging the copies back into one.
  genvar copy;
  generate
    for (copy = 0; copy < POSITIONS; copy = copy + 1) begin : gen_bank_control
      (* keep *)
      reg select_reg;
      (* keep *)
      reg write_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          select_reg <= 1'b0;
        end else begin
          select_reg <= op1_valid_reg && op1_bank_enable[copy];
        end
      end

      always @(posedge clk) begin
        write_reg <= op1_commit_reg;
      end

      assign op2_bank_select[copy] = select_reg;
      assign op2_bank_write[copy]  = write_reg;
    end
  endgenerate

  // CHANNEL PLANES
  // Bank word k of a plane is texel k of the line, which is byte 4 k + channel of the fill.
  wire [POSITIONS*WORD_W-1:0] bank_read_data;

  genvar plane;
  genvar bank;
  genvar texel;
  generate
    for (plane = 0; plane < CHANNELS; plane = plane + 1) begin : gen_plane
      wire [WORD_W-1:0] plane_word;

      for (texel = 0; texel < 16; texel = texel + 1) begin : gen_texel
        assign plane_word[texel*TEXEL_W+:TEXEL_W] =
            fill_read_data[(4*texel+plane)*TEXEL_W+:TEXEL_W];
      end

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_bank
        localparam POSITION = plane * BANKS + bank;

        atw_ram_sp #(
            .DEPTH(ENTRIES),
            .WIDTH(WORD_W)
        ) u_bank (
            .clk       (clk),
            .enable    (op2_bank_select[POSITION]),
            .write     (op2_bank_write[POSITION]),
            .address   (op2_bank_address_reg[POSITION*INDEX_W+:INDEX_W]),
            .write_data(plane_word),
            .read_data (bank_read_data[POSITION*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // POISON
  // A commit writes its slot's bit in stage 2 and a read samples the bits in stage 2, so a read
  // sees every commit issued before it.
  reg [POSITIONS-1:0] op2_line_poison;
  reg                 op3_poison_reg;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : gen_poison
      reg [ENTRIES-1:0] poison_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          poison_reg <= {ENTRIES{1'b0}};
        end else if (op2_commit && (op2_commit_bank_reg == bank)) begin
          poison_reg[op2_commit_index_reg] <= error[op2_fill_id_reg];
        end
      end

      for (plane = 0; plane < CHANNELS; plane = plane + 1) begin : gen_read
        always @(*) begin
          op2_line_poison[plane*BANKS+bank] =
              poison_reg[op2_bank_address_reg[(plane*BANKS+bank)*INDEX_W+:INDEX_W]];
        end
      end
    end
  endgenerate

  assign commit_valid = op2_commit;
  assign commit_id    = op2_fill_id_reg;

  // OPERATION STAGES 3 AND 4
  reg              op3_valid_reg;
  reg              op4_valid_reg;
  reg              op4_poison_reg;
  reg [INFO_W-1:0] op3_info_reg;
  reg [INFO_W-1:0] op4_info_reg;

  always @(posedge clk) begin
    op3_poison_reg <= op2_poison_reg || ((op2_line_poison & op2_used_reg) != {POSITIONS{1'b0}});
    op4_poison_reg <= op3_poison_reg;
    op3_info_reg   <= op2_info_reg;
    op4_info_reg   <= op3_info_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      op1_valid_reg  <= 1'b0;
      op1_commit_reg <= 1'b0;
      op2_valid_reg  <= 1'b0;
      op3_valid_reg  <= 1'b0;
      op4_valid_reg  <= 1'b0;
    end else begin
      op1_valid_reg  <= commit_issue || read_issue;
      op1_commit_reg <= commit_issue;
      op2_valid_reg  <= op1_valid_reg;
      op3_valid_reg  <= op2_valid_reg && !op2_commit_reg;
      op4_valid_reg  <= op3_valid_reg;
    end
  end

  // TEXEL SELECT
  // Texel t of a quad is (t[0] ? x1 : x0, t[1] ? y1 : y0). A span flips the bank bit and the
  // x offset picks the byte of the word.
  reg     [CHANNELS*QUAD_W-1:0] texel_quad_data;
  reg     [                1:0] texel_bank;
  reg     [                3:0] texel_position;
  reg     [                3:0] texel_offset;
  reg     [         WORD_W-1:0] texel_word;
  integer                       channel;
  integer                       corner;

  always @(*) begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      for (corner = 0; corner < 4; corner = corner + 1) begin
        texel_bank[1] = op4_info_reg[I_ROW_BIT+channel]
            ^ (corner[1] && op4_info_reg[I_Y_SPAN+channel]);
        texel_bank[0] = op4_info_reg[I_COLUMN_BIT+channel]
            ^ (corner[0] && op4_info_reg[I_X_SPAN+channel]);
        texel_offset = corner[0] ? op4_info_reg[I_X1_OFFSET+channel*4+:4]
            : op4_info_reg[I_X0_OFFSET+channel*4+:4];
        texel_position = {channel[1:0], texel_bank};
        texel_word = bank_read_data[texel_position*WORD_W+:WORD_W];
        texel_quad_data[channel*QUAD_W+corner*TEXEL_W+:TEXEL_W] =
            texel_word[texel_offset*TEXEL_W+:TEXEL_W];
      end
    end
  end

  // OUTPUT
  // Reads are issued against output-buffer credits, so the buffer takes every entry that
  // leaves stage 4. Under flush the buffer is emptied without presenting anything.
  wire [OUT_W-1:0] out_entry = {op4_info_reg[INFO_W-1:I_FY], op4_poison_reg, texel_quad_data};
  wire out_valid;
  wire out_ready_unused;
  wire [OUT_W-1:0] out_data;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_level_unused;

  atw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(op4_valid_reg),
      .s_ready(out_ready_unused),
      .s_data (out_entry),
      .m_valid(out_valid),
      .m_ready(texel_ready || flush),
      .m_data (out_data),
      .level  (out_level_unused)
  );

  assign texel_pop = out_valid && (texel_ready || flush);
  assign texel_valid = out_valid && !flush;
  assign {
    texel_channels,
    texel_last,
    texel_sof,
    texel_eol,
    texel_eof,
    texel_inside,
    texel_fx,
    texel_fy,
    texel_poison,
    texel_quad
  } = out_data;

  assign empty = !beat_valid_reg && !op1_valid_reg && !op2_valid_reg && !op3_valid_reg
      && !op4_valid_reg && !out_valid;

endmodule
