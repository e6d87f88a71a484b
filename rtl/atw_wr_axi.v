// Writes complete tiles row by row over AXI4 and retires bands in order.
`include "atw_defines.vh"

module atw_wr_axi #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter AXI_ADDR_WIDTH  = 40,
    parameter MAX_READ_BURSTS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire drain_request,

    // Configuration
    input wire [                11:0] cfg_out_width,
    input wire [                11:0] cfg_out_height,
    input wire [2*AXI_ADDR_WIDTH-1:0] cfg_out_base,
    input wire [  2*`ATW_PITCH_W-1:0] cfg_out_pitch,

    // Complete tiles
    input wire                   s_tile_valid,
    input wire                   s_tile_buffer,
    input wire                   s_tile_eye,
    input wire [`ATW_BAND_W-1:0] s_tile_band,
    input wire [`ATW_TILE_W-1:0] s_tile_x,
    input wire                   s_tile_last_of_band,
    input wire                   s_tile_poison,

    // Buffer release and reads
    output wire                                            release_valid,
    output wire                                            release_buffer,
    output wire                                            buffer_read,
    output wire                                            buffer_read_select,
    output wire [                                     7:0] buffer_read_address,
    input  wire [((AXI_DATA_WIDTH > 128) ? 256 : 128)-1:0] buffer_read_data_0,
    input  wire [((AXI_DATA_WIDTH > 128) ? 256 : 128)-1:0] buffer_read_data_1,

    // AXI4 write channels
    output wire [$clog2(MAX_READ_BURSTS):0] m_axi_awid,
    output wire [       AXI_ADDR_WIDTH-1:0] m_axi_awaddr,
    output wire [                      7:0] m_axi_awlen,
    output wire [                      2:0] m_axi_awsize,
    output wire [                      1:0] m_axi_awburst,
    output wire [                      3:0] m_axi_awcache,
    output wire [                      2:0] m_axi_awprot,
    output wire                             m_axi_awvalid,
    input  wire                             m_axi_awready,
    output wire [       AXI_DATA_WIDTH-1:0] m_axi_wdata,
    output wire [     AXI_DATA_WIDTH/8-1:0] m_axi_wstrb,
    output wire                             m_axi_wlast,
    output wire                             m_axi_wvalid,
    input  wire                             m_axi_wready,
    // Every write uses ID 0, so BID carries nothing.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [$clog2(MAX_READ_BURSTS):0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                      1:0] m_axi_bresp,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,

    // Band retirement
    output wire                   m_retire_valid,
    output wire [`ATW_BAND_W-1:0] m_retire_band,
    output wire                   m_retire_read_error,
    output wire                   m_retire_write_error,

    // Status and events
    output wire                      writes_idle,
    output wire                      ev_write_error,
    output wire [AXI_ADDR_WIDTH-1:0] ev_write_error_addr,
    output wire [   `ATW_BAND_W-1:0] ev_write_error_band
);

  // WIDTHS AND LIMITS
  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam DATA_W = AXI_DATA_WIDTH;
  localparam BAND_W = `ATW_BAND_W;
  localparam TILE_W = `ATW_TILE_W;
  localparam PITCH_W = `ATW_PITCH_W;
  localparam ID_W = $clog2(MAX_READ_BURSTS) + 1;
  localparam WIDE = (DATA_W > 128);
  localparam NARROW = (DATA_W < 128);
  localparam READ_W = WIDE ? 256 : 128;
  localparam PIXEL_SHIFT = $clog2(DATA_W / 32);  // pixels per beat, log2
  localparam BEAT_W = 5;  // beat index within a row burst
  localparam ROW_W = 5;
  localparam LOW_W = 32;
  localparam HIGH_W = (ADDR_W > LOW_W) ? ADDR_W - LOW_W : 1;

  localparam TILE_DEPTH = 2;
  localparam AW_DEPTH = 4;
  localparam AW_LEVEL_W = $clog2(AW_DEPTH + 1);
  localparam COMMAND_DEPTH = 4;
  localparam DATA_DEPTH = 6;
  localparam DATA_LEVEL_W = $clog2(DATA_DEPTH + 1);
  localparam SLOT_W = 2;

  localparam TILE_ENTRY_W = 1 + 1 + BAND_W + TILE_W + 1 + 1;
  localparam AW_ENTRY_W = SLOT_W + BAND_W + 8 + ADDR_W;
  localparam COMMAND_W = 1 + ROW_W + BEAT_W + 1;
  localparam DATA_ENTRY_W = 1 + 1 + 1 + DATA_W;

  localparam [31:0] SIZE_VALUE = $clog2(DATA_W / 8);
  localparam [2:0] BURST_SIZE = SIZE_VALUE[2:0];
  localparam [ID_W-1:0] WRITE_ID = {ID_W{1'b0}};

  // QUEUE STATUS
  // Ready flags and levels that only the bound checker reads.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               tile_queue_ready;
  wire [   $clog2(TILE_DEPTH+1)-1:0] tile_level;
  wire                               aw_queue_ready;
  wire [$clog2(COMMAND_DEPTH+1)-1:0] command_level;
  wire                               data_queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // GENERATOR STATES
  localparam [1:0] GEN_IDLE = 2'd0;
  localparam [1:0] GEN_OFFSET = 2'd1;
  localparam [1:0] GEN_ROWS = 2'd2;
  localparam [1:0] GEN_PRODUCT = 2'd3;

  // TILE QUEUE
  // At most two tiles are complete at once, one per buffer, so the queue
  // never refuses a tile.
  wire                    tile_valid;
  wire                    tile_take;
  wire [TILE_ENTRY_W-1:0] tile_entry;

  atw_fifo #(
      .WIDTH(TILE_ENTRY_W),
      .DEPTH(TILE_DEPTH)
  ) u_tile_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_tile_valid),
      .s_ready(tile_queue_ready),
      .s_data({
        s_tile_poison, s_tile_last_of_band, s_tile_x, s_tile_band, s_tile_eye, s_tile_buffer
      }),
      .m_valid(tile_valid),
      .m_ready(tile_take),
      .m_data(tile_entry),
      .level(tile_level)
  );

  wire entry_buffer = tile_entry[0];
  wire entry_eye = tile_entry[1];
  wire [BAND_W-1:0] entry_band = tile_entry[2+:BAND_W];
  wire [TILE_W-1:0] entry_x = tile_entry[2+BAND_W+:TILE_W];
  wire entry_last_of_band = tile_entry[2+BAND_W+TILE_W];
  wire entry_poison = tile_entry[3+BAND_W+TILE_W];

  // TILE GENERATOR
  reg [1:0] gen_state_reg;
  reg gen_buffer_reg;
  reg [BAND_W-1:0] gen_band_reg;
  reg [TILE_W-1:0] gen_x_reg;
  reg gen_last_of_band_reg;
  reg [SLOT_W-1:0] gen_slot_reg;
  reg [PITCH_W-1:0] gen_pitch_reg;
  reg [ADDR_W-1:0] gen_base_reg;
  reg [PITCH_W+2:0] gen_product_low_reg;  // pitch times the band's low three bits
  reg [PITCH_W+2:0] gen_product_high_reg;  // pitch times the band's high three bits
  reg [11:0] gen_rows_left_reg;  // output lines from the tile's top
  reg [11:0] gen_columns_left_reg;  // output pixels from the tile's left
  reg [ROW_W-1:0] gen_row_reg;
  reg [ROW_W-1:0] gen_last_row_reg;
  reg [BEAT_W-1:0] gen_last_beat_reg;
  reg [LOW_W-1:0] gen_offset_reg;  // from OUT_BASE, below 2^31

  reg address1_valid_reg;
  reg address2_valid_reg;
  wire [AW_LEVEL_W-1:0] aw_level;
  wire command_ready;

  wire band_ready;
  wire [SLOT_W-1:0] tile_slot;
  wire burst_credit;
  wire tile_load = (gen_state_reg == GEN_IDLE) && tile_valid && band_ready;
  wire [AW_LEVEL_W:0] aw_in_flight = {{AW_LEVEL_W{1'b0}}, address1_valid_reg}
      + {{AW_LEVEL_W{1'b0}}, address2_valid_reg} + {1'b0, aw_level};
  wire emit = (gen_state_reg == GEN_ROWS) && !drain_request && command_ready
      && (aw_in_flight < AW_DEPTH) && burst_credit;
  wire emit_last = emit && (gen_row_reg == gen_last_row_reg);

  assign tile_take = tile_load;

  wire [PITCH_W-1:0] eye_pitch = entry_eye ? cfg_out_pitch[PITCH_W+:PITCH_W] : cfg_out_pitch[0+:PITCH_W];
  wire [ADDR_W-1:0] eye_base = entry_eye ? cfg_out_base[ADDR_W+:ADDR_W] : cfg_out_base[0+:ADDR_W];

  // Row count and burst length are clipped to the frame.
  wire [ROW_W-1:0] last_row_value = (gen_rows_left_reg >= 12'd32) ? 5'd31 : gen_rows_left_reg[4:0] - 5'd1;
  wire [4:0] last_pixel_value = (gen_columns_left_reg >= 12'd32) ? 5'd31 : gen_columns_left_reg[4:0] - 5'd1;
  wire [BEAT_W-1:0] last_beat_value = last_pixel_value >> PIXEL_SHIFT;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_state_reg <= GEN_IDLE;
    end else begin
      case (gen_state_reg)
        GEN_IDLE:    if (tile_load) gen_state_reg <= GEN_PRODUCT;
        GEN_PRODUCT: gen_state_reg <= GEN_OFFSET;
        GEN_OFFSET:  gen_state_reg <= GEN_ROWS;
        GEN_ROWS:    if (emit_last) gen_state_reg <= GEN_IDLE;
        default:     gen_state_reg <= GEN_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (tile_load) begin
      gen_buffer_reg       <= entry_buffer;
      gen_band_reg         <= entry_band;
      gen_x_reg            <= entry_x;
      gen_last_of_band_reg <= entry_last_of_band;
      gen_slot_reg         <= tile_slot;
      gen_pitch_reg        <= eye_pitch;
      gen_base_reg         <= eye_base;
      gen_rows_left_reg    <= cfg_out_height - {1'b0, entry_band, 5'b0};
      gen_columns_left_reg <= cfg_out_width - {1'b0, entry_x, 5'b0};
    end

    // The band's row offset is multiplied from the registered band and pitch as two
    // 3-bit partial products in a cycle of their own, and summed with the column offset.
    if (gen_state_reg == GEN_PRODUCT) begin
      gen_product_low_reg  <= {3'b000, gen_pitch_reg} * {{PITCH_W{1'b0}}, gen_band_reg[2:0]};
      gen_product_high_reg <= {3'b000, gen_pitch_reg} * {{PITCH_W{1'b0}}, gen_band_reg[5:3]};
    end

    if (gen_state_reg == GEN_OFFSET) begin
      gen_offset_reg    <= {{(LOW_W - PITCH_W - 8) {1'b0}}, gen_product_low_reg, 5'b0}
          + {{(LOW_W - PITCH_W - 11) {1'b0}}, gen_product_high_reg, 8'b0}
          + {{(LOW_W - TILE_W - 7) {1'b0}}, gen_x_reg, 7'b0};
      gen_row_reg <= {ROW_W{1'b0}};
      gen_last_row_reg <= last_row_value;
      gen_last_beat_reg <= last_beat_value;
    end else if (emit) begin
      gen_offset_reg <= gen_offset_reg + {{(LOW_W - PITCH_W) {1'b0}}, gen_pitch_reg};
      gen_row_reg    <= gen_row_reg + 1'b1;
    end
  end

  // ADDRESS PIPELINE
  // The base add is split at bit 32 with the carry taken into the next stage.
  // The carry is dropped at a 32-bit address width, where validation keeps
  // the output image below 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [   LOW_W:0] address1_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [       7:0] address1_len_reg;
  reg [SLOT_W-1:0] address1_slot_reg;
  reg [BAND_W-1:0] address1_band_reg;
  reg [ADDR_W-1:0] address2_addr_reg;
  reg [       7:0] address2_len_reg;
  reg [SLOT_W-1:0] address2_slot_reg;
  reg [BAND_W-1:0] address2_band_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      address1_valid_reg <= 1'b0;
      address2_valid_reg <= 1'b0;
    end else begin
      address1_valid_reg <= emit;
      address2_valid_reg <= address1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      address1_low_reg  <= {1'b0, gen_base_reg[LOW_W-1:0]} + {1'b0, gen_offset_reg};
      address1_len_reg  <= {{(8 - BEAT_W) {1'b0}}, gen_last_beat_reg};
      address1_slot_reg <= gen_slot_reg;
      address1_band_reg <= gen_band_reg;
    end
    address2_len_reg  <= address1_len_reg;
    address2_slot_reg <= address1_slot_reg;
    address2_band_reg <= address1_band_reg;
  end

  generate
    if (ADDR_W > LOW_W) begin : gen_high_address
      reg [HIGH_W-1:0] address1_high_reg;

      always @(posedge clk) begin
        if (emit) begin
          address1_high_reg <= gen_base_reg[ADDR_W-1:LOW_W];
        end
        address2_addr_reg <= {
          address1_high_reg + {{(HIGH_W - 1) {1'b0}}, address1_low_reg[LOW_W]},
          address1_low_reg[LOW_W-1:0]
        };
      end
    end else begin : gen_low_address
      always @(posedge clk) begin
        address2_addr_reg <= address1_low_reg[LOW_W-1:0];
      end
    end
  endgenerate

  // AW QUEUE AND CHANNEL
  wire                  aw_queue_valid;
  wire                  aw_queue_take;
  wire [AW_ENTRY_W-1:0] aw_queue_entry;

  atw_fifo #(
      .WIDTH(AW_ENTRY_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(address2_valid_reg),
      .s_ready(aw_queue_ready),
      .s_data ({address2_slot_reg, address2_band_reg, address2_len_reg, address2_addr_reg}),
      .m_valid(aw_queue_valid),
      .m_ready(aw_queue_take),
      .m_data (aw_queue_entry),
      .level  (aw_level)
  );

  // Under drain a presented AW stays until accepted and nothing new is shown.
  reg               aw_valid_reg;
  reg  [ADDR_W-1:0] aw_addr_reg;
  reg  [       7:0] aw_len_reg;
  reg  [SLOT_W-1:0] aw_slot_reg;
  reg  [BAND_W-1:0] aw_band_reg;

  wire              aw_free = !aw_valid_reg || m_axi_awready;
  wire              aw_fire = aw_valid_reg && m_axi_awready;
  wire              aw_valid_next = aw_free ? (aw_queue_valid && !drain_request) : 1'b1;

  assign aw_queue_take = aw_free && aw_queue_valid && !drain_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else begin
      aw_valid_reg <= aw_valid_next;
    end
  end

  always @(posedge clk) begin
    if (aw_queue_take) begin
      aw_addr_reg <= aw_queue_entry[ADDR_W-1:0];
      aw_len_reg  <= aw_queue_entry[ADDR_W+:8];
      aw_band_reg <= aw_queue_entry[ADDR_W+8+:BAND_W];
      aw_slot_reg <= aw_queue_entry[ADDR_W+8+BAND_W+:SLOT_W];
    end
  end

  // W COMMANDS
  // A row's command is queued when the row is generated, which bounds how far
  // AW runs ahead of W. Reads for a row start only after its AW is accepted.
  wire                 command_valid;
  wire                 command_take;
  wire [COMMAND_W-1:0] command_entry;

  atw_fifo #(
      .WIDTH(COMMAND_W),
      .DEPTH(COMMAND_DEPTH)
  ) u_command_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit),
      .s_ready(command_ready),
      .s_data ({emit_last, gen_last_beat_reg, gen_row_reg, gen_buffer_reg}),
      .m_valid(command_valid),
      .m_ready(command_take),
      .m_data (command_entry),
      .level  (command_level)
  );

  // BUFFER READS
  // The read data queue is never overrun because a read is issued only while
  // the reads in flight and the queued beats together leave an entry free.
  reg read_active_reg;
  reg read_buffer_reg;
  reg [ROW_W-1:0] read_row_reg;
  reg [BEAT_W-1:0] read_beat_reg;
  reg [BEAT_W-1:0] read_last_beat_reg;
  reg read_tile_end_reg;
  reg [3:0] aw_ahead_reg;  // AWs accepted whose reads have not started

  reg request_valid_reg;
  reg request_buffer_reg;
  reg [7:0] request_address_reg;
  reg request_half_reg;
  reg request_last_reg;
  reg request_tile_end_reg;
  reg pipe1_valid_reg;
  reg pipe1_buffer_reg;
  reg pipe1_half_reg;
  reg pipe1_last_reg;
  reg pipe1_tile_end_reg;
  reg pipe2_valid_reg;
  reg pipe2_buffer_reg;
  // Only the 64-bit build reads half a word per beat.
  /* verilator lint_off UNUSEDSIGNAL */
  reg pipe2_half_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg pipe2_last_reg;
  reg pipe2_tile_end_reg;

  wire [DATA_LEVEL_W-1:0] data_level;
  wire [DATA_LEVEL_W:0] reads_in_flight = {{DATA_LEVEL_W{1'b0}}, request_valid_reg}
      + {{DATA_LEVEL_W{1'b0}}, pipe1_valid_reg} + {{DATA_LEVEL_W{1'b0}}, pipe2_valid_reg}
      + {1'b0, data_level};
  wire read_issue = read_active_reg && (reads_in_flight < DATA_DEPTH);
  wire read_row_end = read_issue && (read_beat_reg == read_last_beat_reg);

  assign command_take = command_valid && (aw_ahead_reg != 4'd0) && (!read_active_reg || read_row_end);

  wire              command_buffer = command_entry[0];
  wire [ ROW_W-1:0] command_row = command_entry[1+:ROW_W];
  wire [BEAT_W-1:0] command_last_beat = command_entry[1+ROW_W+:BEAT_W];
  wire              command_tile_end = command_entry[1+ROW_W+BEAT_W];

  reg  [       7:0] read_address;
  reg               read_half;

  always @(*) begin
    if (WIDE) begin
      read_address = {1'b0, read_row_reg, read_beat_reg[1:0]};
      read_half    = 1'b0;
    end else if (NARROW) begin
      read_address = {read_row_reg, read_beat_reg[3:1]};
      read_half    = read_beat_reg[0];
    end else begin
      read_address = {read_row_reg, read_beat_reg[2:0]};
      read_half    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_active_reg <= 1'b0;
      aw_ahead_reg    <= 4'd0;
    end else begin
      if (command_take) begin
        read_active_reg <= 1'b1;
      end else if (read_row_end) begin
        read_active_reg <= 1'b0;
      end
      if (aw_fire && !command_take) begin
        aw_ahead_reg <= aw_ahead_reg + 1'b1;
      end else if (!aw_fire && command_take) begin
        aw_ahead_reg <= aw_ahead_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (command_take) begin
      read_buffer_reg    <= command_buffer;
      read_row_reg       <= command_row;
      read_beat_reg      <= {BEAT_W{1'b0}};
      read_last_beat_reg <= command_last_beat;
      read_tile_end_reg  <= command_tile_end;
    end else if (read_issue) begin
      read_beat_reg <= read_beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      pipe1_valid_reg   <= 1'b0;
      pipe2_valid_reg   <= 1'b0;
    end else begin
      request_valid_reg <= read_issue;
      pipe1_valid_reg   <= request_valid_reg;
      pipe2_valid_reg   <= pipe1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      request_buffer_reg   <= read_buffer_reg;
      request_address_reg  <= read_address;
      request_half_reg     <= read_half;
      request_last_reg     <= read_row_end;
      request_tile_end_reg <= read_row_end && read_tile_end_reg;
    end
    pipe1_buffer_reg   <= request_buffer_reg;
    pipe1_half_reg     <= request_half_reg;
    pipe1_last_reg     <= request_last_reg;
    pipe1_tile_end_reg <= request_tile_end_reg;
    pipe2_buffer_reg   <= pipe1_buffer_reg;
    pipe2_half_reg     <= pipe1_half_reg;
    pipe2_last_reg     <= pipe1_last_reg;
    pipe2_tile_end_reg <= pipe1_tile_end_reg;
  end

  // BEAT SELECT
  wire [READ_W-1:0] read_word = pipe2_buffer_reg ? buffer_read_data_1 : buffer_read_data_0;
  wire [DATA_W-1:0] read_beat;

  generate
    if (NARROW) begin : gen_half_beat
      assign read_beat = pipe2_half_reg ? read_word[READ_W-1:DATA_W] : read_word[DATA_W-1:0];
    end else begin : gen_full_beat
      assign read_beat = read_word;
    end
  endgenerate

  // W CHANNEL
  wire                    data_valid;
  wire [DATA_ENTRY_W-1:0] data_entry;
  wire                    w_fire = data_valid && m_axi_wready;

  atw_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pipe2_valid_reg),
      .s_ready(data_queue_ready),
      .s_data ({pipe2_tile_end_reg, pipe2_buffer_reg, pipe2_last_reg, read_beat}),
      .m_valid(data_valid),
      .m_ready(m_axi_wready),
      .m_data (data_entry),
      .level  (data_level)
  );

  // The buffer is handed back when its last beat is accepted on W.
  reg release_valid_reg;
  reg release_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= 1'b0;
    end else begin
      release_valid_reg <= w_fire && data_entry[DATA_W+2];
    end
  end

  always @(posedge clk) begin
    if (w_fire) begin
      release_buffer_reg <= data_entry[DATA_W+1];
    end
  end

  // BAND RETIREMENT
  atw_wr_retire #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_retire (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tile_load           (tile_load),
      .tile_band           (entry_band),
      .tile_poison         (entry_poison),
      .tile_last_of_band   (entry_last_of_band),
      .band_ready          (band_ready),
      .tile_slot           (tile_slot),
      .emit                (emit),
      .emit_band_end       (emit_last && gen_last_of_band_reg),
      .emit_slot           (gen_slot_reg),
      .burst_credit        (burst_credit),
      .aw_fire             (aw_fire),
      .aw_valid_next       (aw_valid_next),
      .aw_slot             (aw_slot_reg),
      .aw_band             (aw_band_reg),
      .aw_addr             (aw_addr_reg),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_retire_valid      (m_retire_valid),
      .m_retire_band       (m_retire_band),
      .m_retire_read_error (m_retire_read_error),
      .m_retire_write_error(m_retire_write_error),
      .writes_idle         (writes_idle),
      .ev_write_error      (ev_write_error),
      .ev_write_error_addr (ev_write_error_addr),
      .ev_write_error_band (ev_write_error_band)
  );

  // OUTPUTS
  assign release_valid       = release_valid_reg;
  assign release_buffer      = release_buffer_reg;
  assign buffer_read         = request_valid_reg;
  assign buffer_read_select  = request_buffer_reg;
  assign buffer_read_address = request_address_reg;

  assign m_axi_awid          = WRITE_ID;
  assign m_axi_awaddr        = aw_addr_reg;
  assign m_axi_awlen         = aw_len_reg;
  assign m_axi_awsize        = BURST_SIZE;
  assign m_axi_awburst       = `ATW_AXI_BURST_INCR;
  assign m_axi_awcache       = `ATW_AXI_CACHE;
  assign m_axi_awprot        = `ATW_AXI_PROT;
  assign m_axi_awvalid       = aw_valid_reg;
  assign m_axi_wdata         = data_entry[DATA_W-1:0];
  assign m_axi_wstrb         = {(DATA_W / 8) {1'b1}};
  assign m_axi_wlast         = data_valid && data_entry[DATA_W];
  assign m_axi_wvalid        = data_valid;



endmodule
