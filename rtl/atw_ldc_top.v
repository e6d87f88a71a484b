// Itaipu-ATW lens-distortion and chromatic-aberration corrector.
`include "atw_ldc_defines.vh"

module atw_ldc_top #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter AXI_ADDR_WIDTH  = 40,
    parameter MAX_READ_BURSTS = 32,
    parameter CACHE_ROWS      = 16
) (
    input wire clk,
    input wire rst_n,
    input wire display_clk,
    input wire display_rst_n,

    // APB4 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // AXI4 read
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
    input  wire [                      1:0] m_axi_rresp,
    input  wire                             m_axi_rlast,
    input  wire                             m_axi_rvalid,
    output wire                             m_axi_rready,

    // Display timing, in the display clock domain
    input wire display_vsync,

    // Video stream, in the display clock domain
    output wire        m_axis_video_tvalid,
    input  wire        m_axis_video_tready,
    output wire [23:0] m_axis_video_tdata,
    output wire        m_axis_video_tuser,
    output wire        m_axis_video_tlast,

    output wire irq
);

  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam POS3_W = `ATW_LDC_CHANNELS * `ATW_LDC_POS_W;
  localparam FRAC3_W = `ATW_LDC_CHANNELS * `ATW_LDC_FRAC_W;
  localparam QUAD3_W = `ATW_LDC_CHANNELS * `ATW_LDC_QUAD_W;
  localparam OUT_FIFO_DEPTH = 64;

  // RESETS
  wire                                 clk_pair_rst_n;
  wire                                 clk_pair_clear;
  wire                                 display_pair_rst_n;
  wire                                 display_pair_clear;
  wire                                 display_reset_active;
  wire                                 unit_rst_n;

  // ACTIVE CONFIGURATION
  wire [                   ADDR_W-1:0] cfg_src_base;
  wire [     `ATW_LDC_PITCH_W-1:0]     cfg_src_pitch;
  wire [     `ATW_LDC_COORD_W-1:0]     cfg_src_width;
  wire [     `ATW_LDC_COORD_W-1:0]     cfg_src_height;
  wire [     `ATW_LDC_COORD_W-1:0]     cfg_out_width;
  wire [     `ATW_LDC_COORD_W-1:0]     cfg_out_height;
  wire [                   ADDR_W-1:0] cfg_mesh_base;
  wire [     `ATW_LDC_PITCH_W-1:0]     cfg_mesh_pitch;
  wire [ `ATW_LDC_GRID_LOG2_W-1:0]     cfg_grid_log2;
  wire [       `ATW_LDC_RGB_W-1:0]     cfg_error_colour;

  // CONTROL
  wire                                 vsync_pulse;
  wire                                 ctrl_enable;
  wire                                 abort_request;
  wire                                 soft_reset_request;
  wire                                 set_due;
  wire                                 set_apply;
  wire                                 frame_start;
  wire                                 dir_clear;
  wire                                 flush;
  wire [                          1:0] frame_state;
  wire                                 mesh_idle;
  wire                                 cache_idle;
  wire                                 fetch_idle;
  wire                                 filter_idle;
  wire                                 out_frame_end;

  // EVENTS
  wire                                 ev_frame_done;
  wire                                 ev_frame_cut;
  wire                                 ev_abort_done;
  wire                                 ev_soft_reset;
  wire                                 ev_read_error;
  wire                                 ev_read_error_mesh;
  wire [                   ADDR_W-1:0] ev_read_error_address;
  wire                                 ev_fill_issued;
  wire                                 ev_mesh_issued;

  // SCAN
  wire                                 scan_valid;
  wire                                 scan_ready;
  wire [     `ATW_LDC_COORD_W-1:0]     scan_x;
  wire [     `ATW_LDC_COORD_W-1:0]     scan_y;
  wire                                 scan_sof;
  wire                                 scan_eol;
  wire                                 scan_eof;

  // MESH READS
  wire                                 mesh_req_valid;
  wire                                 mesh_req_ready;
  wire [  `ATW_LDC_MESH_ROW_W-1:0]     mesh_req_row;
  wire [`ATW_LDC_MESH_BURST_W-1:0]     mesh_req_burst;
  wire                                 mesh_data_valid;
  wire [           AXI_DATA_WIDTH-1:0] mesh_data;
  wire                                 mesh_data_error;
  wire                                 mesh_data_last;

  // SOURCE COORDINATES
  wire                                 coord_valid;
  wire                                 coord_ready;
  wire [                   POS3_W-1:0] coord_u;
  wire [                   POS3_W-1:0] coord_v;
  wire                                 coord_sof;
  wire                                 coord_eol;
  wire                                 coord_eof;
  wire                                 coord_poison;

  // LINE FILLS
  wire                                 fill_req_valid;
  wire                                 fill_req_ready;
  wire [                FILL_ID_W-1:0] fill_req_id;
  wire [  `ATW_LDC_LINE_ROW_W-1:0]     fill_req_row;
  wire [`ATW_LDC_LINE_COLUMN_W-1:0]    fill_req_column;
  wire                                 fill_beat_valid;
  wire [                FILL_ID_W-1:0] fill_beat_id;
  wire [      `ATW_LDC_BEAT_W-1:0]     fill_beat_index;
  wire [           AXI_DATA_WIDTH-1:0] fill_beat_data;
  wire                                 fill_done_valid;
  wire [                FILL_ID_W-1:0] fill_done_id;
  wire                                 fill_done_error;

  // TEXEL QUADS
  wire                                 texel_valid;
  wire                                 texel_ready;
  wire [                  QUAD3_W-1:0] texel_quad;
  wire [                  FRAC3_W-1:0] texel_fx;
  wire [                  FRAC3_W-1:0] texel_fy;
  wire [    `ATW_LDC_CHANNELS-1:0]     texel_channels;
  wire [    `ATW_LDC_CHANNELS-1:0]     texel_inside;
  wire                                 texel_poison;
  wire                                 texel_last;
  wire                                 texel_sof;
  wire                                 texel_eol;
  wire                                 texel_eof;

  // PIXELS
  wire                                 pixel_valid;
  wire                                 pixel_ready;
  wire [       `ATW_LDC_RGB_W-1:0]     pixel_data;
  wire                                 pixel_sof;
  wire                                 pixel_eol;
  wire                                 pixel_eof;

  // RESET BRIDGE
  atw_ldc_reset_bridge u_reset_bridge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .display_clk         (display_clk),
      .display_rst_n       (display_rst_n),
      .clk_pair_rst_n      (clk_pair_rst_n),
      .clk_pair_clear      (clk_pair_clear),
      .display_pair_rst_n  (display_pair_rst_n),
      .display_pair_clear  (display_pair_clear),
      .display_reset_active(display_reset_active)
  );

  // VSYNC CROSSING
  atw_ldc_vsync_sync u_vsync_sync (
      .display_clk  (display_clk),
      .display_rst_n(display_pair_rst_n),
      .display_clear(display_pair_clear),
      .display_vsync(display_vsync),
      .clk          (clk),
      .rst_n        (clk_pair_rst_n),
      .vsync_pulse  (vsync_pulse)
  );

  // REGISTERS
  atw_ldc_regs #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .vsync_pulse          (vsync_pulse),
      .set_apply            (set_apply),
      .frame_start          (frame_start),
      .frame_state          (frame_state),
      .ev_frame_done        (ev_frame_done),
      .ev_frame_cut         (ev_frame_cut),
      .ev_abort_done        (ev_abort_done),
      .ev_soft_reset        (ev_soft_reset),
      .ev_read_error        (ev_read_error),
      .ev_read_error_mesh   (ev_read_error_mesh),
      .ev_read_error_address(ev_read_error_address),
      .ev_fill_issued       (ev_fill_issued),
      .ev_mesh_issued       (ev_mesh_issued),
      .ctrl_enable          (ctrl_enable),
      .abort_request        (abort_request),
      .soft_reset_request   (soft_reset_request),
      .set_due              (set_due),
      .cfg_src_base         (cfg_src_base),
      .cfg_src_pitch        (cfg_src_pitch),
      .cfg_src_width        (cfg_src_width),
      .cfg_src_height       (cfg_src_height),
      .cfg_out_width        (cfg_out_width),
      .cfg_out_height       (cfg_out_height),
      .cfg_mesh_base        (cfg_mesh_base),
      .cfg_mesh_pitch       (cfg_mesh_pitch),
      .cfg_grid_log2        (cfg_grid_log2),
      .cfg_error_colour     (cfg_error_colour),
      .irq                  (irq)
  );

  // FRAME SEQUENCER
  atw_ldc_frame u_frame (
      .clk                 (clk),
      .rst_n               (rst_n),
      .vsync_pulse         (vsync_pulse),
      .display_reset_active(display_reset_active),
      .ctrl_enable         (ctrl_enable),
      .abort_request       (abort_request),
      .soft_reset_request  (soft_reset_request),
      .set_due             (set_due),
      .cfg_out_width       (cfg_out_width),
      .cfg_out_height      (cfg_out_height),
      .mesh_idle           (mesh_idle),
      .cache_idle          (cache_idle),
      .fetch_idle          (fetch_idle),
      .filter_idle         (filter_idle),
      .out_frame_end       (out_frame_end),
      .set_apply           (set_apply),
      .frame_start         (frame_start),
      .dir_clear           (dir_clear),
      .flush               (flush),
      .unit_rst_n          (unit_rst_n),
      .frame_state         (frame_state),
      .ev_frame_done       (ev_frame_done),
      .ev_frame_cut        (ev_frame_cut),
      .ev_abort_done       (ev_abort_done),
      .ev_soft_reset       (ev_soft_reset),
      .scan_valid          (scan_valid),
      .scan_ready          (scan_ready),
      .scan_x              (scan_x),
      .scan_y              (scan_y),
      .scan_sof            (scan_sof),
      .scan_eol            (scan_eol),
      .scan_eof            (scan_eof)
  );

  // MESH INTERPOLATION
  atw_ldc_mesh #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_mesh (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .cfg_out_width  (cfg_out_width),
      .cfg_out_height (cfg_out_height),
      .cfg_grid_log2  (cfg_grid_log2),
      .frame_start    (frame_start),
      .flush          (flush),
      .scan_valid     (scan_valid),
      .scan_ready     (scan_ready),
      .scan_x         (scan_x),
      .scan_y         (scan_y),
      .scan_sof       (scan_sof),
      .scan_eol       (scan_eol),
      .scan_eof       (scan_eof),
      .mesh_req_valid (mesh_req_valid),
      .mesh_req_ready (mesh_req_ready),
      .mesh_req_row   (mesh_req_row),
      .mesh_req_burst (mesh_req_burst),
      .mesh_data_valid(mesh_data_valid),
      .mesh_data      (mesh_data),
      .mesh_data_error(mesh_data_error),
      .mesh_data_last (mesh_data_last),
      .coord_valid    (coord_valid),
      .coord_ready    (coord_ready),
      .coord_u        (coord_u),
      .coord_v        (coord_v),
      .coord_sof      (coord_sof),
      .coord_eol      (coord_eol),
      .coord_eof      (coord_eof),
      .coord_poison   (coord_poison),
      .mesh_idle      (mesh_idle)
  );

  // TEXEL CACHE
  atw_ldc_cache #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .CACHE_ROWS     (CACHE_ROWS)
  ) u_cache (
      .clk            (clk),
      .rst_n          (unit_rst_n),
      .cfg_src_width  (cfg_src_width),
      .cfg_src_height (cfg_src_height),
      .dir_clear      (dir_clear),
      .flush          (flush),
      .coord_valid    (coord_valid),
      .coord_ready    (coord_ready),
      .coord_u        (coord_u),
      .coord_v        (coord_v),
      .coord_sof      (coord_sof),
      .coord_eol      (coord_eol),
      .coord_eof      (coord_eof),
      .coord_poison   (coord_poison),
      .fill_req_valid (fill_req_valid),
      .fill_req_ready (fill_req_ready),
      .fill_req_id    (fill_req_id),
      .fill_req_row   (fill_req_row),
      .fill_req_column(fill_req_column),
      .fill_beat_valid(fill_beat_valid),
      .fill_beat_id   (fill_beat_id),
      .fill_beat_index(fill_beat_index),
      .fill_beat_data (fill_beat_data),
      .fill_done_valid(fill_done_valid),
      .fill_done_id   (fill_done_id),
      .fill_done_error(fill_done_error),
      .texel_valid    (texel_valid),
      .texel_ready    (texel_ready),
      .texel_quad     (texel_quad),
      .texel_fx       (texel_fx),
      .texel_fy       (texel_fy),
      .texel_channels (texel_channels),
      .texel_inside   (texel_inside),
      .texel_poison   (texel_poison),
      .texel_last     (texel_last),
      .texel_sof      (texel_sof),
      .texel_eol      (texel_eol),
      .texel_eof      (texel_eof),
      .cache_idle     (cache_idle)
  );

  // AXI READ MASTER
  atw_ldc_fetch #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) u_fetch (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .cfg_src_base         (cfg_src_base),
      .cfg_src_pitch        (cfg_src_pitch),
      .cfg_mesh_base        (cfg_mesh_base),
      .cfg_mesh_pitch       (cfg_mesh_pitch),
      .flush                (flush),
      .mesh_req_valid       (mesh_req_valid),
      .mesh_req_ready       (mesh_req_ready),
      .mesh_req_row         (mesh_req_row),
      .mesh_req_burst       (mesh_req_burst),
      .mesh_data_valid      (mesh_data_valid),
      .mesh_data            (mesh_data),
      .mesh_data_error      (mesh_data_error),
      .mesh_data_last       (mesh_data_last),
      .fill_req_valid       (fill_req_valid),
      .fill_req_ready       (fill_req_ready),
      .fill_req_id          (fill_req_id),
      .fill_req_row         (fill_req_row),
      .fill_req_column      (fill_req_column),
      .fill_beat_valid      (fill_beat_valid),
      .fill_beat_id         (fill_beat_id),
      .fill_beat_index      (fill_beat_index),
      .fill_beat_data       (fill_beat_data),
      .fill_done_valid      (fill_done_valid),
      .fill_done_id         (fill_done_id),
      .fill_done_error      (fill_done_error),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .ev_read_error        (ev_read_error),
      .ev_read_error_mesh   (ev_read_error_mesh),
      .ev_read_error_address(ev_read_error_address),
      .ev_fill_issued       (ev_fill_issued),
      .ev_mesh_issued       (ev_mesh_issued),
      .fetch_idle           (fetch_idle)
  );

  // BILINEAR FILTER
  atw_ldc_filter u_filter (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .cfg_error_colour(cfg_error_colour),
      .flush           (flush),
      .texel_valid     (texel_valid),
      .texel_ready     (texel_ready),
      .texel_quad      (texel_quad),
      .texel_fx        (texel_fx),
      .texel_fy        (texel_fy),
      .texel_channels  (texel_channels),
      .texel_inside    (texel_inside),
      .texel_poison    (texel_poison),
      .texel_last      (texel_last),
      .texel_sof       (texel_sof),
      .texel_eol       (texel_eol),
      .texel_eof       (texel_eof),
      .pixel_valid     (pixel_valid),
      .pixel_ready     (pixel_ready),
      .pixel_data      (pixel_data),
      .pixel_sof       (pixel_sof),
      .pixel_eol       (pixel_eol),
      .pixel_eof       (pixel_eof),
      .filter_idle     (filter_idle)
  );

  // OUTPUT STREAM
  atw_ldc_out #(
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out (
      .clk                (clk),
      .fifo_rst_n         (clk_pair_rst_n),
      .fifo_clear         (clk_pair_clear),
      .flush              (flush),
      .pixel_valid        (pixel_valid),
      .pixel_ready        (pixel_ready),
      .pixel_data         (pixel_data),
      .pixel_sof          (pixel_sof),
      .pixel_eol          (pixel_eol),
      .pixel_eof          (pixel_eof),
      .out_frame_end      (out_frame_end),
      .display_clk        (display_clk),
      .display_rst_n      (display_rst_n),
      .display_fifo_rst_n (display_pair_rst_n),
      .display_fifo_clear (display_pair_clear),
      .display_vsync      (display_vsync),
      .m_axis_video_tvalid(m_axis_video_tvalid),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (m_axis_video_tdata),
      .m_axis_video_tuser (m_axis_video_tuser),
      .m_axis_video_tlast (m_axis_video_tlast)
  );

endmodule
