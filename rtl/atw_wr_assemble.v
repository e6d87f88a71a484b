// Packs filtered pixels into 128-bit words and fills the two tile buffers.
`include "atw_defines.vh"

module atw_wr_assemble #(
    parameter AXI_DATA_WIDTH = 128
) (
    input wire clk,
    input wire rst_n,

    // Filtered pixels
    input  wire                   s_pixel_valid,
    output wire                   s_pixel_ready,
    input  wire                   s_pixel_eye,
    input  wire [`ATW_BAND_W-1:0] s_pixel_band,
    input  wire [`ATW_TILE_W-1:0] s_pixel_tile_x,
    input  wire [            4:0] s_pixel_px,
    input  wire [            4:0] s_pixel_py,
    input  wire                   s_pixel_last_of_tile,
    input  wire                   s_pixel_last_of_band,
    input  wire [            1:0] s_pixel_lane_valid,
    input  wire [           63:0] s_pixel_data,
    input  wire [            1:0] s_pixel_poison,

    // Tile buffer writes
    output wire         buffer_write,
    output wire         buffer_write_select,
    output wire         buffer_write_bank,
    output wire [  7:0] buffer_write_address,
    output wire [127:0] buffer_write_data,

    // Complete tiles
    output wire                   m_tile_valid,
    output wire                   m_tile_buffer,
    output wire                   m_tile_eye,
    output wire [`ATW_BAND_W-1:0] m_tile_band,
    output wire [`ATW_TILE_W-1:0] m_tile_x,
    output wire                   m_tile_last_of_band,
    output wire                   m_tile_poison,

    // Buffer release from the write engine
    input wire release_valid,
    input wire release_buffer
);

  // WIDTHS
  localparam BAND_W = `ATW_BAND_W;
  localparam TILE_W = `ATW_TILE_W;
  localparam PIXEL_W = `ATW_TEXEL_W;
  localparam WORD_W = 128;
  localparam WIDE = (AXI_DATA_WIDTH > WORD_W);  // two banks, one per word parity
  localparam PIXEL_ENTRY_W = 1 + BAND_W + TILE_W + 5 + 5 + 1 + 1 + 2 + 2 * PIXEL_W + 2;

  // INPUT BUFFER
  wire                     pixel_valid;
  wire                     pixel_ready;
  wire [PIXEL_ENTRY_W-1:0] pixel_entry;

  atw_skid #(
      .WIDTH(PIXEL_ENTRY_W)
  ) u_pixel_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_pixel_valid),
      .s_ready(s_pixel_ready),
      .s_data({
        s_pixel_eye,
        s_pixel_band,
        s_pixel_tile_x,
        s_pixel_px,
        s_pixel_py,
        s_pixel_last_of_tile,
        s_pixel_last_of_band,
        s_pixel_lane_valid,
        s_pixel_data,
        s_pixel_poison
      }),
      .m_valid(pixel_valid),
      .m_ready(pixel_ready),
      .m_data(pixel_entry)
  );

  wire [        1:0] pixel_poison = pixel_entry[1:0];
  wire [PIXEL_W-1:0] pixel_left = pixel_entry[2+:PIXEL_W];
  wire [PIXEL_W-1:0] pixel_right = pixel_entry[2+PIXEL_W+:PIXEL_W];
  wire [        1:0] pixel_lane_valid = pixel_entry[2+2*PIXEL_W+:2];
  wire               pixel_last_of_band = pixel_entry[4+2*PIXEL_W];
  wire               pixel_last_of_tile = pixel_entry[5+2*PIXEL_W];
  wire [        4:0] pixel_py = pixel_entry[6+2*PIXEL_W+:5];
  wire [        4:1] pixel_px = pixel_entry[12+2*PIXEL_W+:4];  // px is even
  wire [ TILE_W-1:0] pixel_tile_x = pixel_entry[16+2*PIXEL_W+:TILE_W];
  wire [ BAND_W-1:0] pixel_band = pixel_entry[16+2*PIXEL_W+TILE_W+:BAND_W];
  wire               pixel_eye = pixel_entry[16+2*PIXEL_W+TILE_W+BAND_W];

  // BUFFER OWNERSHIP
  reg  [        1:0] busy_reg;
  reg                fill_buffer_reg;

  assign pixel_ready = !busy_reg[fill_buffer_reg];

  wire accept = pixel_valid && pixel_ready;
  wire tile_end = accept && pixel_last_of_tile;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 2'b00;
      fill_buffer_reg <= 1'b0;
    end else begin
      if (tile_end) begin
        fill_buffer_reg <= !fill_buffer_reg;
      end
      if (tile_end && !fill_buffer_reg) begin
        busy_reg[0] <= 1'b1;
      end else if (release_valid && !release_buffer) begin
        busy_reg[0] <= 1'b0;
      end
      if (tile_end && fill_buffer_reg) begin
        busy_reg[1] <= 1'b1;
      end else if (release_valid && release_buffer) begin
        busy_reg[1] <= 1'b0;
      end
    end
  end

  // WORD ASSEMBLY
  // Lane l of a transfer at px is pixel (px + l) mod 4 of its word. The word
  // is written when its fourth pixel arrives, together with the held three.
  reg  [PIXEL_W-1:0] hold_reg                                                     [0:2];
  wire               word_complete = pixel_lane_valid[1] && pixel_px[1];
  wire [PIXEL_W-1:0] third_pixel = pixel_lane_valid[0] ? pixel_left : hold_reg[2];

  always @(posedge clk) begin
    if (accept) begin
      if (pixel_lane_valid[0]) begin
        hold_reg[{pixel_px[1], 1'b0}] <= pixel_left;
      end
      if (pixel_lane_valid[1] && !pixel_px[1]) begin
        hold_reg[1] <= pixel_right;
      end
    end
  end

  reg              write_reg;
  reg              write_select_reg;
  reg              write_bank_reg;
  reg [       7:0] write_address_reg;
  reg [WORD_W-1:0] write_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= accept && word_complete;
    end
  end

  always @(posedge clk) begin
    if (accept && word_complete) begin
      write_select_reg <= fill_buffer_reg;
      write_data_reg   <= {pixel_right, third_pixel, hold_reg[1], hold_reg[0]};
      if (WIDE) begin
        write_bank_reg    <= pixel_px[2];
        write_address_reg <= {1'b0, pixel_py, pixel_px[4:3]};
      end else begin
        write_bank_reg    <= 1'b0;
        write_address_reg <= {pixel_py, pixel_px[4:2]};
      end
    end
  end

  // TILE HAND-OFF
  // The tile is passed on in the cycle its last word is written.
  reg               tile_valid_reg;
  reg               tile_buffer_reg;
  reg               tile_eye_reg;
  reg  [BAND_W-1:0] tile_band_reg;
  reg  [TILE_W-1:0] tile_x_reg;
  reg               tile_last_of_band_reg;
  reg               tile_poison_reg;
  reg               poison_seen_reg;

  wire              transfer_poison = |(pixel_poison & pixel_lane_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_valid_reg  <= 1'b0;
      poison_seen_reg <= 1'b0;
    end else begin
      tile_valid_reg <= tile_end;
      if (accept) begin
        poison_seen_reg <= !pixel_last_of_tile && (poison_seen_reg || transfer_poison);
      end
    end
  end

  always @(posedge clk) begin
    if (tile_end) begin
      tile_buffer_reg       <= fill_buffer_reg;
      tile_eye_reg          <= pixel_eye;
      tile_band_reg         <= pixel_band;
      tile_x_reg            <= pixel_tile_x;
      tile_last_of_band_reg <= pixel_last_of_band;
      tile_poison_reg       <= poison_seen_reg || transfer_poison;
    end
  end

  // OUTPUTS
  assign buffer_write         = write_reg;
  assign buffer_write_select  = write_select_reg;
  assign buffer_write_bank    = write_bank_reg;
  assign buffer_write_address = write_address_reg;
  assign buffer_write_data    = write_data_reg;

  assign m_tile_valid         = tile_valid_reg;
  assign m_tile_buffer        = tile_buffer_reg;
  assign m_tile_eye           = tile_eye_reg;
  assign m_tile_band          = tile_band_reg;
  assign m_tile_x             = tile_x_reg;
  assign m_tile_last_of_band  = tile_last_of_band_reg;
  assign m_tile_poison        = tile_poison_reg;

endmodule
