// Itaipu-ATW late-latch tile reprojection engine.
`include "atw_defines.vh"

module atw_top #(
    parameter AXI_DATA_WIDTH  = 128,
    parameter AXI_ADDR_WIDTH  = 40,
    parameter MAX_READ_BURSTS = 32,
    parameter TCACHE_KB       = 32
) (
    input wire clk,
    input wire rst_n,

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

    // Pose stream
    input  wire         s_axis_pose_tvalid,
    output wire         s_axis_pose_tready,
    input  wire [127:0] s_axis_pose_tdata,
    input  wire         s_axis_pose_tlast,

    // Display timing, in the display clock domain
    input wire        display_clk,
    input wire        display_rst_n,
    input wire        display_vsync,
    input wire [11:0] display_line,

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

    // AXI4 write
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
    input  wire [$clog2(MAX_READ_BURSTS):0] m_axi_bid,
    input  wire [                      1:0] m_axi_bresp,
    input  wire                             m_axi_bvalid,
    output wire                             m_axi_bready,

    // Band done
    output wire       band_done_valid,
    output wire [5:0] band_done_band,
    output wire [3:0] band_done_status,

    output wire irq
);

  localparam ADDR_W = AXI_ADDR_WIDTH;
  localparam FILL_ID_W = $clog2(MAX_READ_BURSTS);
  localparam BEAT_INDEX_W = 3;

  // DISPLAY TIMING IN THE ENGINE CLOCK
  wire                       line_vsync;
  wire [               11:0] line_number;

  // ACTIVE CONFIGURATION
  wire [               11:0] cfg_out_width;
  wire [               11:0] cfg_out_height;
  wire [               11:0] cfg_active_start;
  wire [                5:0] cfg_band_lead;
  wire [               31:0] cfg_stale_limit;
  wire [2*`ATW_MATRIX_W-1:0] cfg_a;
  wire [2*`ATW_MATRIX_W-1:0] cfg_b;
  wire [       2*ADDR_W-1:0] cfg_src_base;
  wire [ 2*`ATW_COORD_W-1:0] cfg_src_width;
  wire [ 2*`ATW_COORD_W-1:0] cfg_src_height;
  wire [ 2*`ATW_PITCH_W-1:0] cfg_src_pitch;
  wire [       2*ADDR_W-1:0] cfg_plane_base;
  wire [       2*ADDR_W-1:0] cfg_out_base;
  wire [ 2*`ATW_PITCH_W-1:0] cfg_out_pitch;

  // CONTROL
  wire                       ctrl_enable;
  wire                       drain_request;
  wire                       engine_rst_n;
  wire                       set_due;
  wire                       setup_idle;
  wire                       pipeline_idle;
  wire                       frame_armed;
  wire                       reads_idle;
  wire                       writes_idle;

  // EVENTS
  wire                       ev_band_latched;
  wire [               31:0] ev_latched_timestamp;
  wire                       ev_stale;
  wire                       ev_overrun;
  wire [    `ATW_BAND_W-1:0] ev_bands_dropped;
  wire                       ev_pose_accepted;
  wire                       ev_pose_dropped;
  wire                       ev_read_error;
  wire [         ADDR_W-1:0] ev_read_error_addr;
  wire [    `ATW_BAND_W-1:0] ev_read_error_band;
  wire                       ev_write_error;
  wire [         ADDR_W-1:0] ev_write_error_addr;
  wire [    `ATW_BAND_W-1:0] ev_write_error_band;

  // TILE COMMANDS
  wire                       tile_valid;
  wire                       tile_ready;
  wire                       tile_eye;
  wire [    `ATW_BAND_W-1:0] tile_band;
  wire [    `ATW_TILE_W-1:0] tile_x;
  wire                       tile_last_of_eye;
  wire                       tile_last_of_band;
  wire [    `ATW_POSE_W-1:0] tile_pose;

  // PLANE RECORDS
  wire                       plane_valid;
  wire                       plane_ready;
  wire [         ADDR_W-1:0] plane_addr;
  wire [    `ATW_BAND_W-1:0] plane_band;
  wire                       record_valid;
  wire                       record_ready;
  wire [              127:0] record_data;
  wire                       record_error;

  // DESCRIPTORS
  wire                       desc_valid;
  wire                       desc_ready;
  wire                       desc_eye;
  wire [    `ATW_BAND_W-1:0] desc_band;
  wire [    `ATW_TILE_W-1:0] desc_tile_x;
  wire [                1:0] desc_sub_x;
  wire [                1:0] desc_sub_y;
  wire [                1:0] desc_size;
  wire                       desc_transparent;
  wire                       desc_poison;
  wire                       desc_first_of_eye;
  wire                       desc_last_of_tile;
  wire                       desc_last_of_band;
  wire [       `ATW_G_W-1:0] desc_g;

  // PIXEL PAIRS
  wire                       pair_valid;
  wire                       pair_ready;
  wire                       pair_eye;
  wire [    `ATW_BAND_W-1:0] pair_band;
  wire [    `ATW_TILE_W-1:0] pair_tile_x;
  wire [                4:0] pair_px;
  wire [                4:0] pair_py;
  wire                       pair_first_of_eye;
  wire                       pair_last_of_tile;
  wire                       pair_last_of_band;
  wire [                3:0] pair_kind;
  wire [ 2*`ATW_COORD_W-1:0] pair_x0;
  wire [ 2*`ATW_COORD_W-1:0] pair_y0;
  wire [  2*`ATW_FRAC_W-1:0] pair_fx;
  wire [  2*`ATW_FRAC_W-1:0] pair_fy;
  wire [                1:0] pair_x_clamp;
  wire [                1:0] pair_y_clamp;

  // LINE FILLS
  wire                       fill_valid;
  wire                       fill_ready;
  wire [      FILL_ID_W-1:0] fill_id;
  wire                       fill_eye;
  wire [    `ATW_BAND_W-1:0] fill_band;
  wire [    `ATW_LINE_W-1:0] fill_lx;
  wire [    `ATW_LINE_W-1:0] fill_ly;
  wire                       beat_valid;
  wire [      FILL_ID_W-1:0] beat_id;
  wire [   BEAT_INDEX_W-1:0] beat_index;
  wire [ AXI_DATA_WIDTH-1:0] beat_data;
  wire                       beat_error;
  wire                       beat_last;

  // TEXEL ENTRIES
  wire                       texel_valid;
  wire                       texel_ready;
  wire                       texel_eye;
  wire [    `ATW_BAND_W-1:0] texel_band;
  wire [    `ATW_TILE_W-1:0] texel_tile_x;
  wire [                4:0] texel_px;
  wire [                4:0] texel_py;
  wire                       texel_last_of_tile;
  wire                       texel_last_of_band;
  wire [                1:0] texel_lane_valid;
  wire [                3:0] texel_kind;
  wire [                1:0] texel_poison;
  wire [ 8*`ATW_TEXEL_W-1:0] texel_data;
  wire [  2*`ATW_FRAC_W-1:0] texel_fx;
  wire [  2*`ATW_FRAC_W-1:0] texel_fy;

  // FILTERED PIXELS
  wire                       pixel_valid;
  wire                       pixel_ready;
  wire                       pixel_eye;
  wire [    `ATW_BAND_W-1:0] pixel_band;
  wire [    `ATW_TILE_W-1:0] pixel_tile_x;
  wire [                4:0] pixel_px;
  wire [                4:0] pixel_py;
  wire                       pixel_last_of_tile;
  wire                       pixel_last_of_band;
  wire [                1:0] pixel_lane_valid;
  wire [               63:0] pixel_data;
  wire [                1:0] pixel_poison;

  // BAND RETIREMENT
  wire                       retire_valid;
  wire [    `ATW_BAND_W-1:0] retire_band;
  wire                       retire_read_error;
  wire                       retire_write_error;

  // DISPLAY CROSSING
  atw_display_sync u_display_sync (
      .display_clk  (display_clk),
      .display_rst_n(display_rst_n),
      .display_vsync(display_vsync),
      .display_line (display_line),
      .clk          (clk),
      .rst_n        (rst_n),
      .line_vsync   (line_vsync),
      .line_number  (line_number)
  );

  // REGISTERS
  atw_regs #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_apb_psel          (s_apb_psel),
      .s_apb_penable       (s_apb_penable),
      .s_apb_pwrite        (s_apb_pwrite),
      .s_apb_paddr         (s_apb_paddr),
      .s_apb_pwdata        (s_apb_pwdata),
      .s_apb_pstrb         (s_apb_pstrb),
      .s_apb_pprot         (s_apb_pprot),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .display_vsync       (line_vsync),
      .cfg_out_width       (cfg_out_width),
      .cfg_out_height      (cfg_out_height),
      .cfg_active_start    (cfg_active_start),
      .cfg_band_lead       (cfg_band_lead),
      .cfg_stale_limit     (cfg_stale_limit),
      .cfg_a               (cfg_a),
      .cfg_b               (cfg_b),
      .cfg_src_base        (cfg_src_base),
      .cfg_src_width       (cfg_src_width),
      .cfg_src_height      (cfg_src_height),
      .cfg_src_pitch       (cfg_src_pitch),
      .cfg_plane_base      (cfg_plane_base),
      .cfg_out_base        (cfg_out_base),
      .cfg_out_pitch       (cfg_out_pitch),
      .ctrl_enable         (ctrl_enable),
      .drain_request       (drain_request),
      .engine_rst_n        (engine_rst_n),
      .set_due             (set_due),
      .pipeline_idle       (pipeline_idle),
      .frame_armed         (frame_armed),
      .reads_idle          (reads_idle),
      .writes_idle         (writes_idle),
      .band_done_valid     (band_done_valid),
      .band_done_band      (band_done_band),
      .band_done_status    (band_done_status),
      .ev_band_latched     (ev_band_latched),
      .ev_latched_timestamp(ev_latched_timestamp),
      .ev_stale            (ev_stale),
      .ev_overrun          (ev_overrun),
      .ev_bands_dropped    (ev_bands_dropped),
      .ev_pose_accepted    (ev_pose_accepted),
      .ev_pose_dropped     (ev_pose_dropped),
      .ev_read_error       (ev_read_error),
      .ev_read_error_addr  (ev_read_error_addr),
      .ev_read_error_band  (ev_read_error_band),
      .ev_write_error      (ev_write_error),
      .ev_write_error_addr (ev_write_error_addr),
      .ev_write_error_band (ev_write_error_band),
      .irq                 (irq)
  );

  // SCHEDULER
  atw_sched u_sched (
      .clk                 (clk),
      .rst_n               (engine_rst_n),
      .s_axis_pose_tvalid  (s_axis_pose_tvalid),
      .s_axis_pose_tready  (s_axis_pose_tready),
      .s_axis_pose_tdata   (s_axis_pose_tdata),
      .s_axis_pose_tlast   (s_axis_pose_tlast),
      .display_vsync       (line_vsync),
      .display_line        (line_number),
      .cfg_out_width       (cfg_out_width),
      .cfg_out_height      (cfg_out_height),
      .cfg_active_start    (cfg_active_start),
      .cfg_band_lead       (cfg_band_lead),
      .cfg_stale_limit     (cfg_stale_limit),
      .ctrl_enable         (ctrl_enable),
      .drain_request       (drain_request),
      .set_due             (set_due),
      .setup_idle          (setup_idle),
      .m_tile_valid        (tile_valid),
      .m_tile_ready        (tile_ready),
      .m_tile_eye          (tile_eye),
      .m_tile_band         (tile_band),
      .m_tile_x            (tile_x),
      .m_tile_last_of_eye  (tile_last_of_eye),
      .m_tile_last_of_band (tile_last_of_band),
      .m_tile_pose         (tile_pose),
      .s_retire_valid      (retire_valid),
      .s_retire_band       (retire_band),
      .s_retire_read_error (retire_read_error),
      .s_retire_write_error(retire_write_error),
      .band_done_valid     (band_done_valid),
      .band_done_band      (band_done_band),
      .band_done_status    (band_done_status),
      .pipeline_idle       (pipeline_idle),
      .frame_armed         (frame_armed),
      .ev_band_latched     (ev_band_latched),
      .ev_latched_timestamp(ev_latched_timestamp),
      .ev_stale            (ev_stale),
      .ev_overrun          (ev_overrun),
      .ev_bands_dropped    (ev_bands_dropped),
      .ev_pose_accepted    (ev_pose_accepted),
      .ev_pose_dropped     (ev_pose_dropped)
  );

  // SETUP
  atw_setup #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH),
      .TCACHE_KB     (TCACHE_KB)
  ) u_setup (
      .clk                (clk),
      .rst_n              (engine_rst_n),
      .cfg_out_width      (cfg_out_width),
      .cfg_out_height     (cfg_out_height),
      .cfg_a              (cfg_a),
      .cfg_b              (cfg_b),
      .cfg_src_width      (cfg_src_width),
      .cfg_src_height     (cfg_src_height),
      .cfg_plane_base     (cfg_plane_base),
      .drain_request      (drain_request),
      .s_tile_valid       (tile_valid),
      .s_tile_ready       (tile_ready),
      .setup_idle         (setup_idle),
      .s_tile_eye         (tile_eye),
      .s_tile_band        (tile_band),
      .s_tile_x           (tile_x),
      .s_tile_last_of_eye (tile_last_of_eye),
      .s_tile_last_of_band(tile_last_of_band),
      .s_tile_pose        (tile_pose),
      .m_plane_valid      (plane_valid),
      .m_plane_ready      (plane_ready),
      .m_plane_addr       (plane_addr),
      .m_plane_band       (plane_band),
      .s_record_valid     (record_valid),
      .s_record_ready     (record_ready),
      .s_record_data      (record_data),
      .s_record_error     (record_error),
      .m_desc_valid       (desc_valid),
      .m_desc_ready       (desc_ready),
      .m_desc_eye         (desc_eye),
      .m_desc_band        (desc_band),
      .m_desc_tile_x      (desc_tile_x),
      .m_desc_sub_x       (desc_sub_x),
      .m_desc_sub_y       (desc_sub_y),
      .m_desc_size        (desc_size),
      .m_desc_transparent (desc_transparent),
      .m_desc_poison      (desc_poison),
      .m_desc_first_of_eye(desc_first_of_eye),
      .m_desc_last_of_tile(desc_last_of_tile),
      .m_desc_last_of_band(desc_last_of_band),
      .m_desc_g           (desc_g)
  );

  // WARP
  atw_warp u_warp (
      .clk                (clk),
      .rst_n              (engine_rst_n),
      .cfg_out_width      (cfg_out_width),
      .cfg_out_height     (cfg_out_height),
      .cfg_src_width      (cfg_src_width),
      .cfg_src_height     (cfg_src_height),
      .s_desc_valid       (desc_valid),
      .s_desc_ready       (desc_ready),
      .s_desc_eye         (desc_eye),
      .s_desc_band        (desc_band),
      .s_desc_tile_x      (desc_tile_x),
      .s_desc_sub_x       (desc_sub_x),
      .s_desc_sub_y       (desc_sub_y),
      .s_desc_size        (desc_size),
      .s_desc_transparent (desc_transparent),
      .s_desc_poison      (desc_poison),
      .s_desc_first_of_eye(desc_first_of_eye),
      .s_desc_last_of_tile(desc_last_of_tile),
      .s_desc_last_of_band(desc_last_of_band),
      .s_desc_g           (desc_g),
      .m_pair_valid       (pair_valid),
      .m_pair_ready       (pair_ready),
      .m_pair_eye         (pair_eye),
      .m_pair_band        (pair_band),
      .m_pair_tile_x      (pair_tile_x),
      .m_pair_px          (pair_px),
      .m_pair_py          (pair_py),
      .m_pair_first_of_eye(pair_first_of_eye),
      .m_pair_last_of_tile(pair_last_of_tile),
      .m_pair_last_of_band(pair_last_of_band),
      .m_pair_kind        (pair_kind),
      .m_pair_x0          (pair_x0),
      .m_pair_y0          (pair_y0),
      .m_pair_fx          (pair_fx),
      .m_pair_fy          (pair_fy),
      .m_pair_x_clamp     (pair_x_clamp),
      .m_pair_y_clamp     (pair_y_clamp)
  );

  // TEXEL CACHE
  atw_tcache #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS),
      .TCACHE_KB      (TCACHE_KB)
  ) u_tcache (
      .clk                 (clk),
      .rst_n               (engine_rst_n),
      .s_pair_valid        (pair_valid),
      .s_pair_ready        (pair_ready),
      .s_pair_eye          (pair_eye),
      .s_pair_band         (pair_band),
      .s_pair_tile_x       (pair_tile_x),
      .s_pair_px           (pair_px),
      .s_pair_py           (pair_py),
      .s_pair_first_of_eye (pair_first_of_eye),
      .s_pair_last_of_tile (pair_last_of_tile),
      .s_pair_last_of_band (pair_last_of_band),
      .s_pair_kind         (pair_kind),
      .s_pair_x0           (pair_x0),
      .s_pair_y0           (pair_y0),
      .s_pair_fx           (pair_fx),
      .s_pair_fy           (pair_fy),
      .s_pair_x_clamp      (pair_x_clamp),
      .s_pair_y_clamp      (pair_y_clamp),
      .m_fill_valid        (fill_valid),
      .m_fill_ready        (fill_ready),
      .m_fill_id           (fill_id),
      .m_fill_eye          (fill_eye),
      .m_fill_band         (fill_band),
      .m_fill_lx           (fill_lx),
      .m_fill_ly           (fill_ly),
      .s_beat_valid        (beat_valid),
      .s_beat_id           (beat_id),
      .s_beat_index        (beat_index),
      .s_beat_data         (beat_data),
      .s_beat_error        (beat_error),
      .s_beat_last         (beat_last),
      .m_texel_valid       (texel_valid),
      .m_texel_ready       (texel_ready),
      .m_texel_eye         (texel_eye),
      .m_texel_band        (texel_band),
      .m_texel_tile_x      (texel_tile_x),
      .m_texel_px          (texel_px),
      .m_texel_py          (texel_py),
      .m_texel_last_of_tile(texel_last_of_tile),
      .m_texel_last_of_band(texel_last_of_band),
      .m_texel_lane_valid  (texel_lane_valid),
      .m_texel_kind        (texel_kind),
      .m_texel_poison      (texel_poison),
      .m_texel_data        (texel_data),
      .m_texel_fx          (texel_fx),
      .m_texel_fy          (texel_fy)
  );

  // READ MASTER
  atw_fetch #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (engine_rst_n),
      .drain_request     (drain_request),
      .cfg_src_base      (cfg_src_base),
      .cfg_src_pitch     (cfg_src_pitch),
      .s_plane_valid     (plane_valid),
      .s_plane_ready     (plane_ready),
      .s_plane_addr      (plane_addr),
      .s_plane_band      (plane_band),
      .m_record_valid    (record_valid),
      .m_record_ready    (record_ready),
      .m_record_data     (record_data),
      .m_record_error    (record_error),
      .s_fill_valid      (fill_valid),
      .s_fill_ready      (fill_ready),
      .s_fill_id         (fill_id),
      .s_fill_eye        (fill_eye),
      .s_fill_band       (fill_band),
      .s_fill_lx         (fill_lx),
      .s_fill_ly         (fill_ly),
      .m_beat_valid      (beat_valid),
      .m_beat_id         (beat_id),
      .m_beat_index      (beat_index),
      .m_beat_data       (beat_data),
      .m_beat_error      (beat_error),
      .m_beat_last       (beat_last),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .reads_idle        (reads_idle),
      .ev_read_error     (ev_read_error),
      .ev_read_error_addr(ev_read_error_addr),
      .ev_read_error_band(ev_read_error_band)
  );

  // FILTER
  atw_filter u_filter (
      .clk                 (clk),
      .rst_n               (engine_rst_n),
      .s_texel_valid       (texel_valid),
      .s_texel_ready       (texel_ready),
      .s_texel_eye         (texel_eye),
      .s_texel_band        (texel_band),
      .s_texel_tile_x      (texel_tile_x),
      .s_texel_px          (texel_px),
      .s_texel_py          (texel_py),
      .s_texel_last_of_tile(texel_last_of_tile),
      .s_texel_last_of_band(texel_last_of_band),
      .s_texel_lane_valid  (texel_lane_valid),
      .s_texel_kind        (texel_kind),
      .s_texel_poison      (texel_poison),
      .s_texel_data        (texel_data),
      .s_texel_fx          (texel_fx),
      .s_texel_fy          (texel_fy),
      .m_pixel_valid       (pixel_valid),
      .m_pixel_ready       (pixel_ready),
      .m_pixel_eye         (pixel_eye),
      .m_pixel_band        (pixel_band),
      .m_pixel_tile_x      (pixel_tile_x),
      .m_pixel_px          (pixel_px),
      .m_pixel_py          (pixel_py),
      .m_pixel_last_of_tile(pixel_last_of_tile),
      .m_pixel_last_of_band(pixel_last_of_band),
      .m_pixel_lane_valid  (pixel_lane_valid),
      .m_pixel_data        (pixel_data),
      .m_pixel_poison      (pixel_poison)
  );

  // WRITE MASTER
  atw_wr #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) u_wr (
      .clk                 (clk),
      .rst_n               (engine_rst_n),
      .drain_request       (drain_request),
      .cfg_out_width       (cfg_out_width),
      .cfg_out_height      (cfg_out_height),
      .cfg_out_base        (cfg_out_base),
      .cfg_out_pitch       (cfg_out_pitch),
      .s_pixel_valid       (pixel_valid),
      .s_pixel_ready       (pixel_ready),
      .s_pixel_eye         (pixel_eye),
      .s_pixel_band        (pixel_band),
      .s_pixel_tile_x      (pixel_tile_x),
      .s_pixel_px          (pixel_px),
      .s_pixel_py          (pixel_py),
      .s_pixel_last_of_tile(pixel_last_of_tile),
      .s_pixel_last_of_band(pixel_last_of_band),
      .s_pixel_lane_valid  (pixel_lane_valid),
      .s_pixel_data        (pixel_data),
      .s_pixel_poison      (pixel_poison),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_retire_valid      (retire_valid),
      .m_retire_band       (retire_band),
      .m_retire_read_error (retire_read_error),
      .m_retire_write_error(retire_write_error),
      .writes_idle         (writes_idle),
      .ev_write_error      (ev_write_error),
      .ev_write_error_addr (ev_write_error_addr),
      .ev_write_error_band (ev_write_error_band)
  );

endmodule
