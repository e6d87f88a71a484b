// AXI4 read master for plane records and texel line fills.
`include "atw_defines.vh"

module atw_fetch #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter AXI_ADDR_WIDTH  = 40,
    parameter MAX_READ_BURSTS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire drain_request,

    // Configuration
    input wire [2*AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input wire [  2*`ATW_PITCH_W-1:0] cfg_src_pitch,

    // Plane records
    input  wire                      s_plane_valid,
    output wire                      s_plane_ready,
    input  wire [AXI_ADDR_WIDTH-1:0] s_plane_addr,
    input  wire [   `ATW_BAND_W-1:0] s_plane_band,
    output wire                      m_record_valid,
    input  wire                      m_record_ready,
    output wire [             127:0] m_record_data,
    output wire                      m_record_error,

    // Line fills
    input  wire                               s_fill_valid,
    output wire                               s_fill_ready,
    input  wire [$clog2(MAX_READ_BURSTS)-1:0] s_fill_id,
    input  wire                               s_fill_eye,
    input  wire [            `ATW_BAND_W-1:0] s_fill_band,
    input  wire [            `ATW_LINE_W-1:0] s_fill_lx,
    input  wire [            `ATW_LINE_W-1:0] s_fill_ly,
    output wire                               m_beat_valid,
    output wire [$clog2(MAX_READ_BURSTS)-1:0] m_beat_id,
    output wire [                        2:0] m_beat_index,
    output wire [         AXI_DATA_WIDTH-1:0] m_beat_data,
    output wire                               m_beat_error,
    output wire                               m_beat_last,

    // AXI4 read channels
    output wire [$clog2(MAX_READ_BURSTS):0] m_axi_arid,
    output wire [       AXI_ADDR_WIDTH-1:0] m_axi_araddr,
    output wire [                      7:0] m_axi_arlen,
    output wire [                      2:0] m_axi_arsize,
    output wire [                      1:0] m_axi_arburst,
    output wire [                      3:0] m_axi_arcache,
    output wire [                      2:0] m_axi_arprot,
    output wire                             m_axi_arvalid,
    input  wire                             m_axi_arready,
    input  wire [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input  wire [       AXI_DATA_WIDTH-1:0] m_axi_rdata,
    // Bit 0 only tells SLVERR from DECERR, which are handled alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                      1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,

    // Status and events
    output wire                      reads_idle,
    output wire                      ev_read_error,
    output wire [AXI_ADDR_WIDTH-1:0] ev_read_error_addr,
    output wire [   `ATW_BAND_W-1:0] ev_read_error_band
);

  // WIDTHS AND CONSTANTS
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam DATA_W = AXI_DATA_WIDTH;
  localparam BAND_W = `ATW_BAND_W;
  localparam LINE_W = `ATW_LINE_W;
  localparam PITCH_W = `ATW_PITCH_W;
  localparam FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam ID_W = FILL_ID_W + 1;
  localparam ID_COUNT = MAX_READ_BURSTS + 1;
  localparam COUNT_W = $clog2(MAX_READ_BURSTS + 1);
  localparam BEAT_INDEX_W = 3;
  localparam BURST_BITS = 512;
  localparam BEATS = BURST_BITS / DATA_W;
  localparam RECORD_W = 128;
  localparam RECORDS = BURST_BITS / RECORD_W;
  localparam RECORD_INDEX_W = 2;
  localparam PLANE_DEPTH = 2;
  localparam PLANE_ENTRY_W = BAND_W + ADDR_W;
  localparam FILL_ENTRY_W = FILL_ID_W + 1 + BAND_W + 2 * LINE_W;
  localparam ROW_W = LINE_W - 1;  // block row, ly >> 1
  localparam PITCH_HALF_W = PITCH_W / 2;
  localparam PARTIAL_W = PITCH_HALF_W + ROW_W;
  localparam OFFSET_W = 30;  // block-row product plus in-row offset, below 2^30
  localparam LOW_W = 32;
  localparam HIGH_W = (ADDR_W > LOW_W) ? ADDR_W - LOW_W : 1;
  localparam ROW_PAD_W = PARTIAL_W - ROW_W;
  localparam HALF_PAD_W = PARTIAL_W - PITCH_HALF_W;

  localparam [31:0] PLANE_ID_VALUE = MAX_READ_BURSTS;
  localparam [31:0] MAX_VALUE = MAX_READ_BURSTS;
  localparam [31:0] LAST_BEAT_VALUE = BEATS - 1;
  localparam [ID_W-1:0] PLANE_ID = PLANE_ID_VALUE[ID_W-1:0];
  localparam [COUNT_W-1:0] MAX_OUTSTANDING = MAX_VALUE[COUNT_W-1:0];
  localparam [7:0] BURST_LEN = LAST_BEAT_VALUE[7:0];
  localparam [31:0] SIZE_VALUE = $clog2(DATA_W / 8);
  localparam [31:0] LAST_RECORD_VALUE = RECORDS - 1;
  localparam [2:0] BURST_SIZE = SIZE_VALUE[2:0];
  localparam [RECORD_INDEX_W-1:0] LAST_RECORD = LAST_RECORD_VALUE[RECORD_INDEX_W-1:0];

  // INPUT BUFFERS
  wire                     plane_valid;
  wire                     plane_ready;
  wire [PLANE_ENTRY_W-1:0] plane_entry;
  wire                     fill_valid;
  wire                     fill_ready;
  wire [ FILL_ENTRY_W-1:0] fill_entry;

  atw_skid #(
      .WIDTH(PLANE_ENTRY_W)
  ) u_plane_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_plane_valid),
      .s_ready(s_plane_ready),
      .s_data ({s_plane_band, s_plane_addr}),
      .m_valid(plane_valid),
      .m_ready(plane_ready),
      .m_data (plane_entry)
  );

  atw_skid #(
      .WIDTH(FILL_ENTRY_W)
  ) u_fill_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fill_valid),
      .s_ready(s_fill_ready),
      .s_data ({s_fill_id, s_fill_eye, s_fill_band, s_fill_lx, s_fill_ly}),
      .m_valid(fill_valid),
      .m_ready(fill_ready),
      .m_data (fill_entry)
  );

  wire [   ADDR_W-1:0] plane_addr = plane_entry[ADDR_W-1:0];

  wire [   LINE_W-1:0] fill_ly = fill_entry[0+:LINE_W];
  wire [   LINE_W-1:0] fill_lx = fill_entry[LINE_W+:LINE_W];
  wire [   BAND_W-1:0] fill_band = fill_entry[2*LINE_W+:BAND_W];
  wire                 fill_eye = fill_entry[2*LINE_W+BAND_W];
  wire [FILL_ID_W-1:0] fill_id = fill_entry[2*LINE_W+BAND_W+1+:FILL_ID_W];

  // FILL ADDRESS PIPELINE
  // Every stage moves together on advance. The 9x20 block-row product is
  // split into two 9x10 partial products, and the base add is split at bit
  // 32 with the carry taken into the next stage.
  wire                 issue_fill;
  reg                  stage4_valid_reg;
  wire                 advance = !stage4_valid_reg || issue_fill;

  assign fill_ready = advance;

  wire [PITCH_W-1:0] eye_pitch = fill_eye ? cfg_src_pitch[PITCH_W+:PITCH_W] : cfg_src_pitch[0+:PITCH_W];
  wire [ADDR_W-1:0] eye_base = fill_eye ? cfg_src_base[ADDR_W+:ADDR_W] : cfg_src_base[0+:ADDR_W];
  wire [ROW_W-1:0] block_row = fill_ly[LINE_W-1:1];

  reg stage1_valid_reg;
  reg [FILL_ID_W-1:0] stage1_id_reg;
  reg [BAND_W-1:0] stage1_band_reg;
  reg [PARTIAL_W-1:0] stage1_partial_low_reg;
  reg [PARTIAL_W-1:0] stage1_partial_high_reg;
  reg [16:0] stage1_offset_reg;  // block column, quadrant row and column
  reg [ADDR_W-1:0] stage1_base_reg;

  reg stage2_valid_reg;
  reg [FILL_ID_W-1:0] stage2_id_reg;
  reg [BAND_W-1:0] stage2_band_reg;
  reg [OFFSET_W-1:0] stage2_offset_reg;
  reg [ADDR_W-1:0] stage2_base_reg;

  reg stage3_valid_reg;
  reg [FILL_ID_W-1:0] stage3_id_reg;
  reg [BAND_W-1:0] stage3_band_reg;
  // The carry is dropped at a 32-bit address width, where validation keeps
  // the eye buffer below 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LOW_W:0] stage3_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [FILL_ID_W-1:0] stage4_id_reg;
  reg [BAND_W-1:0] stage4_band_reg;
  reg [ADDR_W-1:0] stage4_addr_reg;

  wire [OFFSET_W-1:0] partial_sum =
      {{(OFFSET_W - PARTIAL_W - PITCH_HALF_W) {1'b0}}, stage1_partial_high_reg, {PITCH_HALF_W{1'b0}}}
      + {{(OFFSET_W - PARTIAL_W) {1'b0}}, stage1_partial_low_reg}
      + {{(OFFSET_W - 17) {1'b0}}, stage1_offset_reg};

  wire [LOW_W:0] low_sum = {1'b0, stage2_base_reg[LOW_W-1:0]}
      + {{(LOW_W + 1 - OFFSET_W) {1'b0}}, stage2_offset_reg};

  wire [ADDR_W-1:0] fill_addr;

  generate
    if (ADDR_W > LOW_W) begin : gen_high_address
      reg [HIGH_W-1:0] stage3_high_reg;

      always @(posedge clk) begin
        if (advance) begin
          stage3_high_reg <= stage2_base_reg[ADDR_W-1:LOW_W];
          stage4_addr_reg <= {
            stage3_high_reg + {{(HIGH_W - 1) {1'b0}}, stage3_low_reg[LOW_W]},
            stage3_low_reg[LOW_W-1:0]
          };
        end
      end
    end else begin : gen_low_address
      always @(posedge clk) begin
        if (advance) begin
          stage4_addr_reg <= stage3_low_reg[LOW_W-1:0];
        end
      end
    end
  endgenerate

  assign fill_addr = stage4_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      stage3_valid_reg <= 1'b0;
      stage4_valid_reg <= 1'b0;
    end else if (advance) begin
      stage1_valid_reg <= fill_valid;
      stage2_valid_reg <= stage1_valid_reg;
      stage3_valid_reg <= stage2_valid_reg;
      stage4_valid_reg <= stage3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      stage1_id_reg <= fill_id;
      stage1_band_reg <= fill_band;
      stage1_partial_low_reg  <= {{HALF_PAD_W{1'b0}}, eye_pitch[PITCH_HALF_W-1:0]}
          * {{ROW_PAD_W{1'b0}}, block_row};
      stage1_partial_high_reg <= {{HALF_PAD_W{1'b0}}, eye_pitch[PITCH_W-1:PITCH_HALF_W]}
          * {{ROW_PAD_W{1'b0}}, block_row};
      stage1_offset_reg <= {fill_lx[LINE_W-1:1], fill_ly[0], fill_lx[0], 6'b0};
      stage1_base_reg <= eye_base;

      stage2_id_reg <= stage1_id_reg;
      stage2_band_reg <= stage1_band_reg;
      stage2_offset_reg <= partial_sum;
      stage2_base_reg <= stage1_base_reg;

      stage3_id_reg <= stage2_id_reg;
      stage3_band_reg <= stage2_band_reg;
      stage3_low_reg <= low_sum;

      stage4_id_reg <= stage3_id_reg;
      stage4_band_reg <= stage3_band_reg;
    end
  end

  // REQUEST ARBITER
  // Plane records win. The outstanding count includes the AR being presented,
  // so a free count slot is held for every request from issue to its last beat.
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [ADDR_W-1:0] ar_addr_reg;
  reg [COUNT_W-1:0] outstanding_reg;
  wire plane_table_ready;

  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire issue_allowed = ar_free && !drain_request && (outstanding_reg < MAX_OUTSTANDING);
  wire issue_plane = issue_allowed && plane_valid && plane_table_ready;

  assign issue_fill  = issue_allowed && stage4_valid_reg && !issue_plane;
  assign plane_ready = issue_plane;

  wire issue = issue_plane || issue_fill;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_free) begin
      ar_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue_plane) begin
      ar_id_reg   <= PLANE_ID;
      ar_addr_reg <= plane_addr;
    end else if (issue_fill) begin
      ar_id_reg   <= {1'b0, stage4_id_reg};
      ar_addr_reg <= fill_addr;
    end
  end

  // OUTSTANDING PLANE BURSTS
  // The head valid and level are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             plane_head_valid;
  wire [        PLANE_ENTRY_W-1:0] plane_head;
  wire                             plane_done;
  wire [$clog2(PLANE_DEPTH+1)-1:0] plane_level;
  /* verilator lint_on UNUSEDSIGNAL */

  atw_fifo #(
      .WIDTH(PLANE_ENTRY_W),
      .DEPTH(PLANE_DEPTH)
  ) u_plane_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_plane),
      .s_ready(plane_table_ready),
      .s_data (plane_entry),
      .m_valid(plane_head_valid),
      .m_ready(plane_done),
      .m_data (plane_head),
      .level  (plane_level)
  );

  // OUTSTANDING FILL BURSTS
  reg [ADDR_W-1:0] fill_addr_reg[0:MAX_READ_BURSTS-1];
  reg [BAND_W-1:0] fill_band_reg[0:MAX_READ_BURSTS-1];

  always @(posedge clk) begin
    if (issue_fill) begin
      fill_addr_reg[stage4_id_reg] <= fill_addr;
      fill_band_reg[stage4_id_reg] <= stage4_band_reg;
    end
  end

  // READ DATA
  reg                     rready_reg;
  reg  [BEAT_INDEX_W-1:0] beat_count_reg                      [0:ID_COUNT-1];
  reg                     error_seen_reg                      [0:ID_COUNT-1];

  wire                    r_fire = m_axi_rvalid && rready_reg;
  wire                    r_plane = (m_axi_rid == PLANE_ID);
  wire                    r_error = m_axi_rresp[1];
  wire                    r_done = r_fire && m_axi_rlast;

  assign plane_done = r_done && r_plane;

  reg     [BEAT_INDEX_W-1:0] r_beat_index;
  reg                        r_error_seen;
  reg     [      ADDR_W-1:0] r_fill_addr;
  reg     [      BAND_W-1:0] r_fill_band;
  integer                    id_index;

  always @(*) begin
    r_beat_index = {BEAT_INDEX_W{1'b0}};
    r_error_seen = 1'b0;
    for (id_index = 0; id_index < ID_COUNT; id_index = id_index + 1) begin
      if (m_axi_rid == id_index[ID_W-1:0]) begin
        r_beat_index = beat_count_reg[id_index];
        r_error_seen = error_seen_reg[id_index];
      end
    end
  end

  always @(*) begin
    r_fill_addr = {ADDR_W{1'b0}};
    r_fill_band = {BAND_W{1'b0}};
    for (id_index = 0; id_index < MAX_READ_BURSTS; id_index = id_index + 1) begin
      if (m_axi_rid == id_index[ID_W-1:0]) begin
        r_fill_addr = fill_addr_reg[id_index];
        r_fill_band = fill_band_reg[id_index];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (id_index = 0; id_index < ID_COUNT; id_index = id_index + 1) begin
        beat_count_reg[id_index] <= {BEAT_INDEX_W{1'b0}};
        error_seen_reg[id_index] <= 1'b0;
      end
    end else if (r_fire) begin
      for (id_index = 0; id_index < ID_COUNT; id_index = id_index + 1) begin
        if (m_axi_rid == id_index[ID_W-1:0]) begin
          beat_count_reg[id_index] <= m_axi_rlast ? {BEAT_INDEX_W{1'b0}} : r_beat_index + 1'b1;
          error_seen_reg[id_index] <= !m_axi_rlast && (r_error_seen || r_error);
        end
      end
    end
  end

  // FILL BEATS
  reg                    beat_valid_reg;
  reg [   FILL_ID_W-1:0] beat_id_reg;
  reg [BEAT_INDEX_W-1:0] beat_index_reg;
  reg [      DATA_W-1:0] beat_data_reg;
  reg                    beat_error_reg;
  reg                    beat_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= r_fire && !r_plane;
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      beat_id_reg    <= m_axi_rid[FILL_ID_W-1:0];
      beat_index_reg <= r_beat_index;
      beat_data_reg  <= m_axi_rdata;
      beat_error_reg <= r_error;
      beat_last_reg  <= m_axi_rlast;
    end
  end

  // PLANE RECORD GATHER
  // RREADY drops from the last plane beat until the fourth record is taken,
  // because the single gather buffer then holds undelivered records.
  reg     [    BURST_BITS-1:0] gather_reg;
  reg                          record_valid_reg;
  reg     [RECORD_INDEX_W-1:0] record_index_reg;
  reg                          record_error_reg;

  wire                         record_fire = record_valid_reg && m_record_ready;
  wire                         record_done = record_fire && (record_index_reg == LAST_RECORD);
  wire                         gather_beat = r_fire && r_plane;
  integer                      beat;

  always @(posedge clk) begin
    if (gather_beat) begin
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        if (r_beat_index == beat[BEAT_INDEX_W-1:0]) begin
          gather_reg[beat*DATA_W+:DATA_W] <= m_axi_rdata;
        end
      end
    end else if (record_fire) begin
      gather_reg <= {{RECORD_W{1'b0}}, gather_reg[BURST_BITS-1:RECORD_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      record_valid_reg <= 1'b0;
      record_index_reg <= {RECORD_INDEX_W{1'b0}};
      rready_reg       <= 1'b0;
    end else begin
      if (gather_beat && m_axi_rlast) begin
        record_valid_reg <= 1'b1;
        record_index_reg <= {RECORD_INDEX_W{1'b0}};
      end else if (record_fire) begin
        record_valid_reg <= !record_done;
        record_index_reg <= record_index_reg + 1'b1;
      end
      rready_reg <= !(gather_beat && m_axi_rlast) && !(record_valid_reg && !record_done);
    end
  end

  always @(posedge clk) begin
    if (gather_beat && m_axi_rlast) begin
      record_error_reg <= r_error_seen || r_error;
    end
  end

  // ERROR EVENTS
  reg              ev_read_error_reg;
  reg [ADDR_W-1:0] ev_read_error_addr_reg;
  reg [BAND_W-1:0] ev_read_error_band_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_read_error_reg <= 1'b0;
    end else begin
      ev_read_error_reg <= r_done && (r_error_seen || r_error);
    end
  end

  always @(posedge clk) begin
    if (r_done) begin
      ev_read_error_addr_reg <= r_plane ? plane_head[ADDR_W-1:0] : r_fill_addr;
      ev_read_error_band_reg <= r_plane ? plane_head[ADDR_W+:BAND_W] : r_fill_band;
    end
  end

  // OUTSTANDING COUNT
  reg [COUNT_W-1:0] outstanding_next;
  reg               reads_idle_reg;

  always @(*) begin
    outstanding_next = outstanding_reg;
    if (issue && !r_done) begin
      outstanding_next = outstanding_reg + 1'b1;
    end else if (!issue && r_done) begin
      outstanding_next = outstanding_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {COUNT_W{1'b0}};
      reads_idle_reg  <= 1'b1;
    end else begin
      outstanding_reg <= outstanding_next;
      reads_idle_reg  <= (outstanding_next == {COUNT_W{1'b0}});
    end
  end

  // OUTPUTS
  assign m_axi_arid         = ar_id_reg;
  assign m_axi_araddr       = ar_addr_reg;
  assign m_axi_arlen        = BURST_LEN;
  assign m_axi_arsize       = BURST_SIZE;
  assign m_axi_arburst      = `ATW_AXI_BURST_INCR;
  assign m_axi_arcache      = `ATW_AXI_CACHE;
  assign m_axi_arprot       = `ATW_AXI_PROT;
  assign m_axi_arvalid      = ar_valid_reg;
  assign m_axi_rready       = rready_reg;

  assign m_record_valid     = record_valid_reg;
  assign m_record_data      = gather_reg[RECORD_W-1:0];
  assign m_record_error     = record_error_reg;

  assign m_beat_valid       = beat_valid_reg;
  assign m_beat_id          = beat_id_reg;
  assign m_beat_index       = beat_index_reg;
  assign m_beat_data        = beat_data_reg;
  assign m_beat_error       = beat_error_reg;
  assign m_beat_last        = beat_last_reg;

  assign reads_idle         = reads_idle_reg;
  assign ev_read_error      = ev_read_error_reg;
  assign ev_read_error_addr = ev_read_error_addr_reg;
  assign ev_read_error_band = ev_read_error_band_reg;

endmodule
