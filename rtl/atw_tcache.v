// Non-blocking texel cache between warp and filter.
`include "atw_defines.vh"

module atw_tcache #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter MAX_READ_BURSTS = 32,
    parameter TCACHE_KB       = 32
) (
    input wire clk,
    input wire rst_n,

    // Pairs from warp
    input  wire                      s_pair_valid,
    output wire                      s_pair_ready,
    input  wire                      s_pair_eye,
    input  wire [   `ATW_BAND_W-1:0] s_pair_band,
    input  wire [   `ATW_TILE_W-1:0] s_pair_tile_x,
    input  wire [               4:0] s_pair_px,
    input  wire [               4:0] s_pair_py,
    input  wire                      s_pair_first_of_eye,
    input  wire                      s_pair_last_of_tile,
    input  wire                      s_pair_last_of_band,
    input  wire [               3:0] s_pair_kind,
    input  wire [2*`ATW_COORD_W-1:0] s_pair_x0,
    input  wire [2*`ATW_COORD_W-1:0] s_pair_y0,
    input  wire [ 2*`ATW_FRAC_W-1:0] s_pair_fx,
    input  wire [ 2*`ATW_FRAC_W-1:0] s_pair_fy,
    input  wire [               1:0] s_pair_x_clamp,
    input  wire [               1:0] s_pair_y_clamp,

    // Fill requests toward fetch
    output wire                               m_fill_valid,
    input  wire                               m_fill_ready,
    output wire [$clog2(MAX_READ_BURSTS)-1:0] m_fill_id,
    output wire                               m_fill_eye,
    output wire [            `ATW_BAND_W-1:0] m_fill_band,
    output wire [            `ATW_LINE_W-1:0] m_fill_lx,
    output wire [            `ATW_LINE_W-1:0] m_fill_ly,

    // Fill beats from fetch
    input wire                               s_beat_valid,
    input wire [$clog2(MAX_READ_BURSTS)-1:0] s_beat_id,
    input wire [                        2:0] s_beat_index,
    input wire [         AXI_DATA_WIDTH-1:0] s_beat_data,
    input wire                               s_beat_error,
    input wire                               s_beat_last,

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

  localparam FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam SET_W = (TCACHE_KB == 16) ? 6 : ((TCACHE_KB == 32) ? 7 : 8);
  localparam QUEUE_DEPTH = 256;

  // ENTRY LAYOUT
  localparam E_FILL_ID = 0;
  localparam E_MISS = E_FILL_ID + 4 * FILL_ID_W;
  localparam E_SET = E_MISS + 4;
  localparam E_BANK_SELECT = E_SET + 4 * SET_W;
  localparam E_LANE_BANKS = E_BANK_SELECT + 16;
  localparam E_Y_CLAMP = E_LANE_BANKS + 8;
  localparam E_X_CLAMP = E_Y_CLAMP + 2;
  localparam E_Y_LOW = E_X_CLAMP + 2;
  localparam E_X_LOW = E_Y_LOW + 4;
  localparam E_FY = E_X_LOW + 4;
  localparam E_FX = E_FY + 2 * `ATW_FRAC_W;
  localparam E_KIND = E_FX + 2 * `ATW_FRAC_W;
  localparam E_LANE_VALID = E_KIND + 4;
  localparam E_LAST_OF_BAND = E_LANE_VALID + 2;
  localparam E_LAST_OF_TILE = E_LAST_OF_BAND + 1;
  localparam E_PY = E_LAST_OF_TILE + 1;
  localparam E_PX = E_PY + 5;
  localparam E_TILE_X = E_PX + 5;
  localparam E_BAND = E_TILE_X + `ATW_TILE_W;
  localparam E_EYE = E_BAND + `ATW_BAND_W;
  localparam ENTRY_W = E_EYE + 1;

  // TAG STAGE
  wire                     entry_valid;
  wire                     entry_ready;
  wire                     entry_eye;
  wire [  `ATW_BAND_W-1:0] entry_band;
  wire [  `ATW_TILE_W-1:0] entry_tile_x;
  wire [              4:0] entry_px;
  wire [              4:0] entry_py;
  wire                     entry_last_of_tile;
  wire                     entry_last_of_band;
  wire [              1:0] entry_lane_valid;
  wire [              3:0] entry_kind;
  wire [2*`ATW_FRAC_W-1:0] entry_fx;
  wire [2*`ATW_FRAC_W-1:0] entry_fy;
  wire [              3:0] entry_x_low;
  wire [              3:0] entry_y_low;
  wire [              1:0] entry_x_clamp;
  wire [              1:0] entry_y_clamp;
  wire [              7:0] entry_lane_banks;
  wire [             15:0] entry_bank_select;
  wire [      4*SET_W-1:0] entry_set;
  wire [              3:0] entry_miss;
  wire [  4*FILL_ID_W-1:0] entry_fill_id;
  wire                     free_valid;
  wire [    FILL_ID_W-1:0] free_id;

  atw_tcache_tag #(
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .TCACHE_KB      (TCACHE_KB)
  ) u_tag (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_pair_valid        (s_pair_valid),
      .s_pair_ready        (s_pair_ready),
      .s_pair_eye          (s_pair_eye),
      .s_pair_band         (s_pair_band),
      .s_pair_tile_x       (s_pair_tile_x),
      .s_pair_px           (s_pair_px),
      .s_pair_py           (s_pair_py),
      .s_pair_first_of_eye (s_pair_first_of_eye),
      .s_pair_last_of_tile (s_pair_last_of_tile),
      .s_pair_last_of_band (s_pair_last_of_band),
      .s_pair_kind         (s_pair_kind),
      .s_pair_x0           (s_pair_x0),
      .s_pair_y0           (s_pair_y0),
      .s_pair_fx           (s_pair_fx),
      .s_pair_fy           (s_pair_fy),
      .s_pair_x_clamp      (s_pair_x_clamp),
      .s_pair_y_clamp      (s_pair_y_clamp),
      .m_fill_valid        (m_fill_valid),
      .m_fill_ready        (m_fill_ready),
      .m_fill_id           (m_fill_id),
      .m_fill_eye          (m_fill_eye),
      .m_fill_band         (m_fill_band),
      .m_fill_lx           (m_fill_lx),
      .m_fill_ly           (m_fill_ly),
      .free_valid          (free_valid),
      .free_id             (free_id),
      .m_entry_valid       (entry_valid),
      .m_entry_ready       (entry_ready),
      .m_entry_eye         (entry_eye),
      .m_entry_band        (entry_band),
      .m_entry_tile_x      (entry_tile_x),
      .m_entry_px          (entry_px),
      .m_entry_py          (entry_py),
      .m_entry_last_of_tile(entry_last_of_tile),
      .m_entry_last_of_band(entry_last_of_band),
      .m_entry_lane_valid  (entry_lane_valid),
      .m_entry_kind        (entry_kind),
      .m_entry_fx          (entry_fx),
      .m_entry_fy          (entry_fy),
      .m_entry_x_low       (entry_x_low),
      .m_entry_y_low       (entry_y_low),
      .m_entry_x_clamp     (entry_x_clamp),
      .m_entry_y_clamp     (entry_y_clamp),
      .m_entry_lane_banks  (entry_lane_banks),
      .m_entry_bank_select (entry_bank_select),
      .m_entry_set         (entry_set),
      .m_entry_miss        (entry_miss),
      .m_entry_fill_id     (entry_fill_id)
  );

  // REQUEST QUEUE
  wire [ENTRY_W-1:0] entry_data = {
    entry_eye,
    entry_band,
    entry_tile_x,
    entry_px,
    entry_py,
    entry_last_of_tile,
    entry_last_of_band,
    entry_lane_valid,
    entry_kind,
    entry_fx,
    entry_fy,
    entry_x_low,
    entry_y_low,
    entry_x_clamp,
    entry_y_clamp,
    entry_lane_banks,
    entry_bank_select,
    entry_set,
    entry_miss,
    entry_fill_id
  };
  wire head_valid;
  wire head_ready;
  wire [ENTRY_W-1:0] head_data;

  atw_tcache_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(entry_valid),
      .s_ready(entry_ready),
      .s_data (entry_data),
      .m_valid(head_valid),
      .m_ready(head_ready),
      .m_data (head_data)
  );

  // DATA SIDE
  // The commit strobe is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 commit_valid;
  wire [FILL_ID_W-1:0] commit_id;
  /* verilator lint_on UNUSEDSIGNAL */

  atw_tcache_data #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .TCACHE_KB      (TCACHE_KB)
  ) u_data (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_head_valid        (head_valid),
      .s_head_ready        (head_ready),
      .s_head_eye          (head_data[E_EYE]),
      .s_head_band         (head_data[E_BAND+:`ATW_BAND_W]),
      .s_head_tile_x       (head_data[E_TILE_X+:`ATW_TILE_W]),
      .s_head_px           (head_data[E_PX+:5]),
      .s_head_py           (head_data[E_PY+:5]),
      .s_head_last_of_tile (head_data[E_LAST_OF_TILE]),
      .s_head_last_of_band (head_data[E_LAST_OF_BAND]),
      .s_head_lane_valid   (head_data[E_LANE_VALID+:2]),
      .s_head_kind         (head_data[E_KIND+:4]),
      .s_head_fx           (head_data[E_FX+:2*`ATW_FRAC_W]),
      .s_head_fy           (head_data[E_FY+:2*`ATW_FRAC_W]),
      .s_head_x_low        (head_data[E_X_LOW+:4]),
      .s_head_y_low        (head_data[E_Y_LOW+:4]),
      .s_head_x_clamp      (head_data[E_X_CLAMP+:2]),
      .s_head_y_clamp      (head_data[E_Y_CLAMP+:2]),
      .s_head_lane_banks   (head_data[E_LANE_BANKS+:8]),
      .s_head_bank_select  (head_data[E_BANK_SELECT+:16]),
      .s_head_set          (head_data[E_SET+:4*SET_W]),
      .s_head_miss         (head_data[E_MISS+:4]),
      .s_head_fill_id      (head_data[E_FILL_ID+:4*FILL_ID_W]),
      .s_beat_valid        (s_beat_valid),
      .s_beat_id           (s_beat_id),
      .s_beat_index        (s_beat_index),
      .s_beat_data         (s_beat_data),
      .s_beat_error        (s_beat_error),
      .s_beat_last         (s_beat_last),
      .commit_valid        (commit_valid),
      .commit_id           (commit_id),
      .free_valid          (free_valid),
      .free_id             (free_id),
      .m_texel_valid       (m_texel_valid),
      .m_texel_ready       (m_texel_ready),
      .m_texel_eye         (m_texel_eye),
      .m_texel_band        (m_texel_band),
      .m_texel_tile_x      (m_texel_tile_x),
      .m_texel_px          (m_texel_px),
      .m_texel_py          (m_texel_py),
      .m_texel_last_of_tile(m_texel_last_of_tile),
      .m_texel_last_of_band(m_texel_last_of_band),
      .m_texel_lane_valid  (m_texel_lane_valid),
      .m_texel_kind        (m_texel_kind),
      .m_texel_poison      (m_texel_poison),
      .m_texel_data        (m_texel_data),
      .m_texel_fx          (m_texel_fx),
      .m_texel_fy          (m_texel_fy)
  );

endmodule
