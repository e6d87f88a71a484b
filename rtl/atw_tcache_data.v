// Texel cache data side: fill buffer, in-order commit, data banks, poison and texel read.
`include "atw_defines.vh"

module atw_tcache_data #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter MAX_READ_BURSTS = 32,
    parameter TCACHE_KB       = 32,
    parameter FILL_ID_W       = $clog2(MAX_READ_BURSTS),                             // derived
    parameter SET_W           = (TCACHE_KB == 16) ? 6 : ((TCACHE_KB == 32) ? 7 : 8)  // derived
) (
    input wire clk,
    input wire rst_n,

    // Queue head
    input  wire                     s_head_valid,
    output wire                     s_head_ready,
    input  wire                     s_head_eye,
    input  wire [  `ATW_BAND_W-1:0] s_head_band,
    input  wire [  `ATW_TILE_W-1:0] s_head_tile_x,
    input  wire [              4:0] s_head_px,
    input  wire [              4:0] s_head_py,
    input  wire                     s_head_last_of_tile,
    input  wire                     s_head_last_of_band,
    input  wire [              1:0] s_head_lane_valid,
    input  wire [              3:0] s_head_kind,
    input  wire [2*`ATW_FRAC_W-1:0] s_head_fx,
    input  wire [2*`ATW_FRAC_W-1:0] s_head_fy,
    input  wire [              3:0] s_head_x_low,
    input  wire [              3:0] s_head_y_low,
    input  wire [              1:0] s_head_x_clamp,
    input  wire [              1:0] s_head_y_clamp,
    input  wire [              7:0] s_head_lane_banks,
    input  wire [             15:0] s_head_bank_select,
    input  wire [      4*SET_W-1:0] s_head_set,
    input  wire [              3:0] s_head_miss,
    input  wire [  4*FILL_ID_W-1:0] s_head_fill_id,

    // Fill beats from fetch
    input wire                      s_beat_valid,
    input wire [     FILL_ID_W-1:0] s_beat_id,
    input wire [               2:0] s_beat_index,
    input wire [AXI_DATA_WIDTH-1:0] s_beat_data,
    input wire                      s_beat_error,
    input wire                      s_beat_last,

    // Committed fill entries
    output wire                 commit_valid,
    output wire [FILL_ID_W-1:0] commit_id,
    output wire                 free_valid,
    output wire [FILL_ID_W-1:0] free_id,

    // Texels toward filter
    output wire                      m_texel_valid,
    input  wire                      m_texel_ready,
    output wire                      m_texel_eye,
    output wire [   `ATW_BAND_W-1:0] m_texel_band,
    output wire [   `ATW_TILE_W-1:0] m_texel_tile_x,
    output wire [               4:0] m_texel_px,
    output wire [               4:0] m_texel_py,
    output wire                      m_texel_last_of_tile,
    output wire                      m_texel_last_of_band,
    output wire [               1:0] m_texel_lane_valid,
    output wire [               3:0] m_texel_kind,
    output wire [               1:0] m_texel_poison,
    output wire [8*`ATW_TEXEL_W-1:0] m_texel_data,
    output wire [ 2*`ATW_FRAC_W-1:0] m_texel_fx,
    output wire [ 2*`ATW_FRAC_W-1:0] m_texel_fy
);

  // GEOMETRY
  localparam TAG_BANKS = 4;
  localparam DATA_BANKS = 8;
  localparam SLOT_W = SET_W + 2;
  localparam SLOTS = 1 << SLOT_W;
  localparam WORD_W = 64;
  localparam FILL_LANES = 8;
  localparam BEAT_LANES = AXI_DATA_WIDTH / WORD_W;
  localparam FILL_DEPTH = (MAX_READ_BURSTS <= 64) ? 64 : 128;
  localparam FILL_ADDRESS_W = $clog2(FILL_DEPTH);
  localparam TEXEL_W = `ATW_TEXEL_W;

  // INFO LAYOUT
  // Entry fields that ride from the head to the output unchanged.
  localparam I_LANE_BANKS = 0;
  localparam I_Y_CLAMP = I_LANE_BANKS + 8;
  localparam I_X_CLAMP = I_Y_CLAMP + 2;
  localparam I_Y_LOW = I_X_CLAMP + 2;
  localparam I_X_LOW = I_Y_LOW + 4;
  localparam I_FY = I_X_LOW + 4;
  localparam I_FX = I_FY + 2 * `ATW_FRAC_W;
  localparam I_KIND = I_FX + 2 * `ATW_FRAC_W;
  localparam I_LANE_VALID = I_KIND + 4;
  localparam I_LAST_OF_BAND = I_LANE_VALID + 2;
  localparam I_LAST_OF_TILE = I_LAST_OF_BAND + 1;
  localparam I_PY = I_LAST_OF_TILE + 1;
  localparam I_PX = I_PY + 5;
  localparam I_TILE_X = I_PX + 5;
  localparam I_BAND = I_TILE_X + `ATW_TILE_W;
  localparam I_EYE = I_BAND + `ATW_BAND_W;
  localparam INFO_W = I_EYE + 1;

  // OUTPUT LAYOUT
  localparam OUT_W = INFO_W - I_FY + 2 + 8 * TEXEL_W;
  localparam OUT_DEPTH = 6;
  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] OUT_CREDITS = OUT_DEPTH;

  wire [INFO_W-1:0] head_info = {
    s_head_eye,
    s_head_band,
    s_head_tile_x,
    s_head_px,
    s_head_py,
    s_head_last_of_tile,
    s_head_last_of_band,
    s_head_lane_valid,
    s_head_kind,
    s_head_fx,
    s_head_fy,
    s_head_x_low,
    s_head_y_low,
    s_head_x_clamp,
    s_head_y_clamp,
    s_head_lane_banks
  };

  // BEAT INPUT
  reg beat_valid_reg;
  reg [FILL_ID_W-1:0] beat_id_reg;
  reg [2:0] beat_index_reg;
  reg [AXI_DATA_WIDTH-1:0] beat_data_reg;
  reg beat_error_reg;
  reg beat_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= s_beat_valid;
    end
  end

  always @(posedge clk) begin
    if (s_beat_valid) begin
      beat_id_reg    <= s_beat_id;
      beat_index_reg <= s_beat_index;
      beat_data_reg  <= s_beat_data;
      beat_error_reg <= s_beat_error;
      beat_last_reg  <= s_beat_last;
    end
  end

  // FILL BUFFER
  // One RAM per 64-bit lane of the line, so that a beat writes only its own lanes.
  reg commit_issue;
  reg [FILL_ID_W-1:0] commit_fill_id;
  wire [FILL_LANES*WORD_W-1:0] fill_read_data;
  wire [FILL_ADDRESS_W-1:0] beat_address;
  wire [FILL_ADDRESS_W-1:0] commit_address;

  generate
    if (FILL_ADDRESS_W > FILL_ID_W) begin : gen_padded_fill_address
      assign beat_address   = {{(FILL_ADDRESS_W - FILL_ID_W) {1'b0}}, beat_id_reg};
      assign commit_address = {{(FILL_ADDRESS_W - FILL_ID_W) {1'b0}}, commit_fill_id};
    end else begin : gen_direct_fill_address
      assign beat_address   = beat_id_reg;
      assign commit_address = commit_fill_id;
    end
  endgenerate

  genvar fill_lane;
  generate
    for (fill_lane = 0; fill_lane < FILL_LANES; fill_lane = fill_lane + 1) begin : gen_fill_lane
      localparam [31:0] LANE_BEAT = fill_lane / BEAT_LANES;
      localparam LANE_OFFSET = (fill_lane % BEAT_LANES) * WORD_W;

      atw_ram_1r1w #(
          .DEPTH(FILL_DEPTH),
          .WIDTH(WORD_W)
      ) u_fill (
          .clk          (clk),
          .write_enable (beat_valid_reg && (beat_index_reg == LANE_BEAT[2:0])),
          .write_address(beat_address),
          .write_data   (beat_data_reg[LANE_OFFSET+:WORD_W]),
          .read_enable  (commit_issue),
          .read_address (commit_address),
          .read_data    (fill_read_data[fill_lane*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // FILL STATE
  reg  [MAX_READ_BURSTS-1:0] complete_reg;
  reg  [MAX_READ_BURSTS-1:0] error_reg;
  reg  [MAX_READ_BURSTS-1:0] complete_next;
  reg  [MAX_READ_BURSTS-1:0] error_next;
  reg                        op2_valid_reg;
  reg                        op2_commit_reg;
  reg  [      FILL_ID_W-1:0] op2_fill_id_reg;
  wire                       op2_commit = op2_valid_reg && op2_commit_reg;

  always @(*) begin
    complete_next = complete_reg;
    error_next    = error_reg;
    if (beat_valid_reg) begin
      error_next[beat_id_reg] = error_reg[beat_id_reg] || beat_error_reg;
      if (beat_last_reg) begin
        complete_next[beat_id_reg] = 1'b1;
      end
    end
    if (op2_commit) begin
      complete_next[op2_fill_id_reg] = 1'b0;
      error_next[op2_fill_id_reg]    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_reg <= {MAX_READ_BURSTS{1'b0}};
      error_reg    <= {MAX_READ_BURSTS{1'b0}};
    end else begin
      complete_reg <= complete_next;
      error_reg    <= error_next;
    end
  end

  // SEQUENCER
  // Each cycle issues one operation on the banks: the commit of the head's
  // next missed line once its fill is complete, or, with every line in place,
  // the head's read. Both take two cycles to reach the banks, so the banks see
  // the operations in issue order.
  reg [TAG_BANKS-1:0] done_reg;
  reg [TAG_BANKS-1:0] done_next;
  reg [CREDIT_W-1:0] credit_reg;
  wire [TAG_BANKS-1:0] pending = s_head_miss & ~done_reg;
  reg [1:0] commit_bank;
  wire texel_pop = m_texel_valid && m_texel_ready;
  wire                    read_issue = s_head_valid && (pending == {TAG_BANKS{1'b0}})
      && (credit_reg != {CREDIT_W{1'b0}});

  // Every bank's fill is looked up at once, so the completion test does not
  // wait for the priority pick.
  reg [TAG_BANKS-1:0] bank_complete;

  integer bank_index;

  always @(*) begin
    for (bank_index = 0; bank_index < TAG_BANKS; bank_index = bank_index + 1) begin
      bank_complete[bank_index] = complete_reg[s_head_fill_id[bank_index*FILL_ID_W+:FILL_ID_W]];
    end
  end

  always @(*) begin
    casez (pending)
      4'b???1: commit_bank = 2'd0;
      4'b??10: commit_bank = 2'd1;
      4'b?100: commit_bank = 2'd2;
      default: commit_bank = 2'd3;
    endcase
    commit_fill_id = s_head_fill_id[commit_bank*FILL_ID_W+:FILL_ID_W];
    commit_issue = s_head_valid && (pending != {TAG_BANKS{1'b0}}) && bank_complete[commit_bank];
    done_next = done_reg;
    if (commit_issue) begin
      done_next[commit_bank] = 1'b1;
    end
    if (read_issue) begin
      done_next = {TAG_BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg   <= {TAG_BANKS{1'b0}};
      credit_reg <= OUT_CREDITS;
    end else begin
      done_reg <= done_next;
      credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, texel_pop}
          - {{(CREDIT_W - 1) {1'b0}}, read_issue};
    end
  end

  assign s_head_ready = read_issue;
  assign commit_valid = commit_issue;
  assign commit_id    = commit_fill_id;

  // OPERATION STAGE 1
  reg                       op1_valid_reg;
  reg                       op1_commit_reg;
  reg [      FILL_ID_W-1:0] op1_fill_id_reg;
  reg [         SLOT_W-1:0] op1_slot_reg;
  reg [               15:0] op1_bank_select_reg;
  reg [TAG_BANKS*SET_W-1:0] op1_set_reg;
  reg [         INFO_W-1:0] op1_info_reg;

  always @(posedge clk) begin
    op1_fill_id_reg     <= commit_fill_id;
    op1_slot_reg        <= {commit_bank, s_head_set[commit_bank*SET_W+:SET_W]};
    op1_bank_select_reg <= s_head_bank_select;
    op1_set_reg         <= s_head_set;
    op1_info_reg        <= head_info;
  end

  // BANK ADDRESSES
  reg     [DATA_BANKS*SLOT_W-1:0] op1_bank_address;
  reg     [                  1:0] select;
  integer                         bank;

  always @(*) begin
    for (bank = 0; bank < DATA_BANKS; bank = bank + 1) begin
      select = op1_bank_select_reg[bank*2+:2];
      op1_bank_address[bank*SLOT_W+:SLOT_W] = op1_commit_reg ? op1_slot_reg
          : {select, op1_set_reg[select*SET_W+:SET_W]};
    end
  end

  // OPERATION STAGE 2
  reg [DATA_BANKS*SLOT_W-1:0] op2_bank_address_reg;
  reg [           SLOT_W-1:0] op2_slot_reg;
  reg [  TAG_BANKS*SET_W-1:0] op2_set_reg;
  reg [           INFO_W-1:0] op2_info_reg;

  always @(posedge clk) begin
    op2_commit_reg       <= op1_commit_reg;
    op2_fill_id_reg      <= op1_fill_id_reg;
    op2_slot_reg         <= op1_slot_reg;
    op2_bank_address_reg <= op1_bank_address;
    op2_set_reg          <= op1_set_reg;
    op2_info_reg         <= op1_info_reg;
  end

  // DATA BANKS
  // Bank (x[1:0], y[0]) holds texel (x, y) of the line in its low half and
  // (x, y + 2) in its high half. A line texel (tx, ty) sits at byte 16 ty + 4 tx.
  wire [DATA_BANKS*WORD_W-1:0] bank_read_data;

  genvar data_bank;
  generate
    for (data_bank = 0; data_bank < DATA_BANKS; data_bank = data_bank + 1) begin : gen_data_bank
      localparam BANK_X = data_bank % 4;
      localparam BANK_Y = data_bank / 4;
      localparam LOW_LANE = 2 * BANK_Y + BANK_X / 2;
      localparam HIGH_LANE = LOW_LANE + 4;
      localparam HALF = (BANK_X % 2) * TEXEL_W;

      atw_ram_sp #(
          .DEPTH(SLOTS),
          .WIDTH(WORD_W)
      ) u_bank (
          .clk(clk),
          .enable(op2_valid_reg),
          .write(op2_commit_reg),
          .address(op2_bank_address_reg[data_bank*SLOT_W+:SLOT_W]),
          .write_data({
            fill_read_data[HIGH_LANE*WORD_W+HALF+:TEXEL_W],
            fill_read_data[LOW_LANE*WORD_W+HALF+:TEXEL_W]
          }),
          .read_data(bank_read_data[data_bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // POISON
  // A commit writes its slot's bit in stage 2 and a read samples the bits in
  // stage 2, so a read sees every commit issued before it.
  reg [    SLOTS-1:0] poison_reg;
  reg [    SLOTS-1:0] poison_next;
  reg [TAG_BANKS-1:0] op2_poison;
  reg [TAG_BANKS-1:0] op3_poison_reg;
  reg [TAG_BANKS-1:0] op4_poison_reg;

  always @(*) begin
    poison_next = poison_reg;
    if (op2_commit) begin
      poison_next[op2_slot_reg] = error_reg[op2_fill_id_reg];
    end
    for (bank = 0; bank < TAG_BANKS; bank = bank + 1) begin
      op2_poison[bank] = poison_reg[{bank[1:0], op2_set_reg[bank*SET_W+:SET_W]}];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= {SLOTS{1'b0}};
    end else begin
      poison_reg <= poison_next;
    end
  end

  assign free_valid = op2_commit;
  assign free_id    = op2_fill_id_reg;

  // OPERATION STAGES 3 AND 4
  reg              op3_valid_reg;
  reg              op4_valid_reg;
  reg [INFO_W-1:0] op3_info_reg;
  reg [INFO_W-1:0] op4_info_reg;

  always @(posedge clk) begin
    op3_poison_reg <= op2_poison;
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
  // Texel t of a lane is (t[0] ? x1 : x0, t[1] ? y1 : y0), and only the low two
  // bits of each coordinate are needed to find its bank and half.
  reg     [8*TEXEL_W-1:0] texel_data;
  reg     [          1:0] texel_poison;
  reg     [          1:0] x0_low;
  reg     [          1:0] y0_low;
  reg     [          1:0] x_low;
  reg     [          1:0] y_low;
  reg     [          2:0] texel_bank;
  integer                 lane;
  integer                 texel;

  always @(*) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      x0_low = op4_info_reg[I_X_LOW+lane*2+:2];
      y0_low = op4_info_reg[I_Y_LOW+lane*2+:2];
      for (texel = 0; texel < 4; texel = texel + 1) begin
        x_low = x0_low;
        y_low = y0_low;
        if ((texel % 2 == 1) && !op4_info_reg[I_X_CLAMP+lane]) begin
          x_low = x0_low + 2'd1;
        end
        if ((texel / 2 == 1) && !op4_info_reg[I_Y_CLAMP+lane]) begin
          y_low = y0_low + 2'd1;
        end
        texel_bank = {y_low[0], x_low};
        texel_data[(lane*4+texel)*TEXEL_W+:TEXEL_W] =
            bank_read_data[texel_bank*WORD_W+y_low[1]*TEXEL_W+:TEXEL_W];
      end
      texel_poison[lane] = |(op4_info_reg[I_LANE_BANKS+lane*4+:4] & op4_poison_reg);
    end
  end

  // OUTPUT
  // Reads are issued against output-buffer credits, so the buffer accepts
  // every texel entry that leaves stage 4. The head entry sits in a register of
  // its own and the rest wait in a FIFO behind it, so the filter's multipliers
  // start from flops rather than from the FIFO's read mux. An entry reaches the
  // head in the same cycle as it would in a single FIFO of the full depth.
  localparam BEHIND_DEPTH = OUT_DEPTH - 1;

  wire [OUT_W-1:0] out_entry = {op4_info_reg[INFO_W-1:I_FY], texel_poison, texel_data};
  reg out_valid_reg;
  reg out_valid_next;
  reg [OUT_W-1:0] out_data_reg;
  reg [OUT_W-1:0] out_data_next;
  wire out_free = !out_valid_reg || texel_pop;
  wire behind_valid;
  wire [OUT_W-1:0] behind_data;
  wire behind_ready_unused;
  wire behind_push = op4_valid_reg && (behind_valid || !out_free);
  wire [$clog2(BEHIND_DEPTH+1)-1:0] behind_level_unused;

  atw_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(BEHIND_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(behind_push),
      .s_ready(behind_ready_unused),
      .s_data(out_entry),
      .m_valid(behind_valid),
      .m_ready(out_free),
      .m_data(behind_data),
      .level(behind_level_unused)
  );

  // HEAD REGISTER
  always @(*) begin
    out_valid_next = out_valid_reg;
    out_data_next  = out_data_reg;
    if (out_free) begin
      out_valid_next = behind_valid || op4_valid_reg;
      out_data_next  = behind_valid ? behind_data : out_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    out_data_reg <= out_data_next;
  end

  assign m_texel_valid = out_valid_reg;
  assign {
    m_texel_eye,
    m_texel_band,
    m_texel_tile_x,
    m_texel_px,
    m_texel_py,
    m_texel_last_of_tile,
    m_texel_last_of_band,
    m_texel_lane_valid,
    m_texel_kind,
    m_texel_fx,
    m_texel_fy,
    m_texel_poison,
    m_texel_data
  } = out_data_reg;

endmodule
