// Write unit: tile assembly, two tile buffers and the AXI4 write master.
`include "atw_defines.vh"

module atw_wr #(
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
    input  wire [$clog2(MAX_READ_BURSTS):0] m_axi_bid,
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

  // BUFFER GEOMETRY
  // At 256 bits each buffer has two banks, even and odd words, so that one
  // read gives a whole beat.
  localparam WORD_W = 128;
  localparam BANKS = (AXI_DATA_WIDTH > WORD_W) ? 2 : 1;
  localparam READ_W = BANKS * WORD_W;
  localparam BUFFER_DEPTH = 256;

  // INTERNAL SIGNALS
  wire                   buffer_write;
  wire                   buffer_write_select;
  wire                   buffer_write_bank;
  wire [            7:0] buffer_write_address;
  wire [     WORD_W-1:0] buffer_write_data;
  wire                   buffer_read;
  wire                   buffer_read_select;
  wire [            7:0] buffer_read_address;
  wire [     READ_W-1:0] buffer_read_data_0;
  wire [     READ_W-1:0] buffer_read_data_1;
  wire                   tile_valid;
  wire                   tile_buffer;
  wire                   tile_eye;
  wire [`ATW_BAND_W-1:0] tile_band;
  wire [`ATW_TILE_W-1:0] tile_x;
  wire                   tile_last_of_band;
  wire                   tile_poison;
  wire                   release_valid;
  wire                   release_buffer;

  // ASSEMBLY
  atw_wr_assemble #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_assemble (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_pixel_valid       (s_pixel_valid),
      .s_pixel_ready       (s_pixel_ready),
      .s_pixel_eye         (s_pixel_eye),
      .s_pixel_band        (s_pixel_band),
      .s_pixel_tile_x      (s_pixel_tile_x),
      .s_pixel_px          (s_pixel_px),
      .s_pixel_py          (s_pixel_py),
      .s_pixel_last_of_tile(s_pixel_last_of_tile),
      .s_pixel_last_of_band(s_pixel_last_of_band),
      .s_pixel_lane_valid  (s_pixel_lane_valid),
      .s_pixel_data        (s_pixel_data),
      .s_pixel_poison      (s_pixel_poison),
      .buffer_write        (buffer_write),
      .buffer_write_select (buffer_write_select),
      .buffer_write_bank   (buffer_write_bank),
      .buffer_write_address(buffer_write_address),
      .buffer_write_data   (buffer_write_data),
      .m_tile_valid        (tile_valid),
      .m_tile_buffer       (tile_buffer),
      .m_tile_eye          (tile_eye),
      .m_tile_band         (tile_band),
      .m_tile_x            (tile_x),
      .m_tile_last_of_band (tile_last_of_band),
      .m_tile_poison       (tile_poison),
      .release_valid       (release_valid),
      .release_buffer      (release_buffer)
  );

  // TILE BUFFERS
  // Assembly writes only a buffer it owns and the write engine reads only a
  // buffer handed to it, so the two never meet on one port.
  wire [2*READ_W-1:0] read_data_all;

  genvar buffer_index;
  genvar bank_index;
  generate
    for (buffer_index = 0; buffer_index < 2; buffer_index = buffer_index + 1) begin : gen_buffer
      for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : gen_bank
        wire write_here = buffer_write && (buffer_write_select == buffer_index)
            && (buffer_write_bank == bank_index);
        wire read_here = buffer_read && (buffer_read_select == buffer_index);

        atw_ram_sp #(
            .DEPTH(BUFFER_DEPTH),
            .WIDTH(WORD_W)
        ) u_ram (
            .clk       (clk),
            .enable    (write_here || read_here),
            .write     (write_here),
            .address   (write_here ? buffer_write_address : buffer_read_address),
            .write_data(buffer_write_data),
            .read_data (read_data_all[buffer_index*READ_W+bank_index*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  assign buffer_read_data_0 = read_data_all[0+:READ_W];
  assign buffer_read_data_1 = read_data_all[READ_W+:READ_W];

  // WRITE ENGINE
  atw_wr_axi #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) u_axi (
      .clk                 (clk),
      .rst_n               (rst_n),
      .drain_request       (drain_request),
      .cfg_out_width       (cfg_out_width),
      .cfg_out_height      (cfg_out_height),
      .cfg_out_base        (cfg_out_base),
      .cfg_out_pitch       (cfg_out_pitch),
      .s_tile_valid        (tile_valid),
      .s_tile_buffer       (tile_buffer),
      .s_tile_eye          (tile_eye),
      .s_tile_band         (tile_band),
      .s_tile_x            (tile_x),
      .s_tile_last_of_band (tile_last_of_band),
      .s_tile_poison       (tile_poison),
      .release_valid       (release_valid),
      .release_buffer      (release_buffer),
      .buffer_read         (buffer_read),
      .buffer_read_select  (buffer_read_select),
      .buffer_read_address (buffer_read_address),
      .buffer_read_data_0  (buffer_read_data_0),
      .buffer_read_data_1  (buffer_read_data_1),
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
      .m_retire_valid      (m_retire_valid),
      .m_retire_band       (m_retire_band),
      .m_retire_read_error (m_retire_read_error),
      .m_retire_write_error(m_retire_write_error),
      .writes_idle         (writes_idle),
      .ev_write_error      (ev_write_error),
      .ev_write_error_addr (ev_write_error_addr),
      .ev_write_error_band (ev_write_error_band)
  );

endmodule
