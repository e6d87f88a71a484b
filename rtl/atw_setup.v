// Tile setup: plane records, per-tile homography and the sub-tile descriptors.
`include "atw_defines.vh"

module atw_setup #(
    parameter AXI_ADDR_WIDTH = 40,
    parameter TCACHE_KB      = 32
) (
    input clk,
    input rst_n,

    // Configuration
    input [                11:0] cfg_out_width,
    input [                11:0] cfg_out_height,
    input [ 2*`ATW_MATRIX_W-1:0] cfg_a,
    input [ 2*`ATW_MATRIX_W-1:0] cfg_b,
    input [  2*`ATW_COORD_W-1:0] cfg_src_width,
    input [  2*`ATW_COORD_W-1:0] cfg_src_height,
    input [2*AXI_ADDR_WIDTH-1:0] cfg_plane_base,
    input                        drain_request,

    // Tile commands
    input                    s_tile_valid,
    output                   s_tile_ready,
    output                   setup_idle,
    input                    s_tile_eye,
    input  [`ATW_BAND_W-1:0] s_tile_band,
    input  [`ATW_TILE_W-1:0] s_tile_x,
    // verilator lint_off UNUSEDSIGNAL
    // The eye's last tile follows from the tile column, so only the checker uses it.
    input                    s_tile_last_of_eye,
    // verilator lint_on UNUSEDSIGNAL
    input                    s_tile_last_of_band,
    input  [`ATW_POSE_W-1:0] s_tile_pose,

    // Plane-record requests
    output                      m_plane_valid,
    input                       m_plane_ready,
    output [AXI_ADDR_WIDTH-1:0] m_plane_addr,
    output [   `ATW_BAND_W-1:0] m_plane_band,

    // Plane records
    input          s_record_valid,
    output         s_record_ready,
    input  [127:0] s_record_data,
    input          s_record_error,

    // Descriptors
    output                   m_desc_valid,
    input                    m_desc_ready,
    output                   m_desc_eye,
    output [`ATW_BAND_W-1:0] m_desc_band,
    output [`ATW_TILE_W-1:0] m_desc_tile_x,
    output [            1:0] m_desc_sub_x,
    output [            1:0] m_desc_sub_y,
    output [            1:0] m_desc_size,
    output                   m_desc_transparent,
    output                   m_desc_poison,
    output                   m_desc_first_of_eye,
    output                   m_desc_last_of_tile,
    output                   m_desc_last_of_band,
    output [   `ATW_G_W-1:0] m_desc_g
);

  localparam COMMAND_DEPTH = 2;
  localparam COMMAND_W = 1 + `ATW_BAND_W + `ATW_TILE_W + 1 + `ATW_POSE_W;
  localparam FLAGS_DEPTH = 4;
  localparam FLAGS_W = 2;

  // COMMAND BUFFER
  wire                   command_valid;
  wire                   command_ready;
  wire                   command_eye;
  wire [`ATW_BAND_W-1:0] command_band;
  wire [`ATW_TILE_W-1:0] command_x;
  wire                   command_last_of_band;
  wire [`ATW_POSE_W-1:0] command_pose;
  // verilator lint_off UNUSEDSIGNAL
  wire [            1:0] command_level;  // checked by the FIFO's own checker
  // verilator lint_on UNUSEDSIGNAL

  atw_fifo #(
      .WIDTH(COMMAND_W),
      .DEPTH(COMMAND_DEPTH)
  ) u_command_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_tile_valid),
      .s_ready(s_tile_ready),
      .s_data ({s_tile_eye, s_tile_band, s_tile_x, s_tile_last_of_band, s_tile_pose}),
      .m_valid(command_valid),
      .m_ready(command_ready),
      .m_data ({command_eye, command_band, command_x, command_last_of_band, command_pose}),
      .level  (command_level)
  );

  // PLANE RECORDS
  // A band's bursts are requested once its first tile command is in.
  wire        band_start = s_tile_valid && s_tile_ready && !s_tile_eye &&
      (s_tile_x == {`ATW_TILE_W{1'b0}});
  wire entry_valid;
  wire entry_ready;
  wire [47:0] entry_normal;
  wire [31:0] entry_rho;
  wire entry_error;

  atw_setup_plane #(
      .AXI_ADDR_WIDTH(AXI_ADDR_WIDTH)
  ) u_plane (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_out_width   (cfg_out_width),
      .cfg_plane_base  (cfg_plane_base),
      .drain_request   (drain_request),
      .band_start_valid(band_start),
      .band_start_band (s_tile_band),
      .m_plane_valid   (m_plane_valid),
      .m_plane_ready   (m_plane_ready),
      .m_plane_addr    (m_plane_addr),
      .m_plane_band    (m_plane_band),
      .s_record_valid  (s_record_valid),
      .s_record_ready  (s_record_ready),
      .s_record_data   (s_record_data),
      .s_record_error  (s_record_error),
      .m_entry_valid   (entry_valid),
      .m_entry_ready   (entry_ready),
      .m_entry_normal  (entry_normal),
      .m_entry_rho     (entry_rho),
      .m_entry_error   (entry_error)
  );

  // JOB REGISTER
  // A command meets the next record here. The job is held for the whole
  // arithmetic program, and its flags wait in order for the tile's matrix.
  reg                    job_valid_reg;
  reg                    job_eye_reg;
  reg  [`ATW_BAND_W-1:0] job_band_reg;
  reg  [`ATW_TILE_W-1:0] job_x_reg;
  reg  [`ATW_POSE_W-1:0] job_pose_reg;
  reg  [           47:0] job_normal_reg;
  reg  [           31:0] job_rho_reg;
  wire                   job_ready;
  wire                   flags_ready;
  wire                   job_free = !job_valid_reg || job_ready;
  wire                   pair = command_valid && entry_valid && flags_ready && job_free;

  assign command_ready = pair;
  assign entry_ready   = pair;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
    end else if (job_free) begin
      job_valid_reg <= pair;
    end
  end

  // No command is queued and no job is in the arithmetic.
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= !command_valid && !job_valid_reg;
    end
  end

  assign setup_idle = idle_reg;

  always @(posedge clk) begin
    if (pair) begin
      job_eye_reg    <= command_eye;
      job_band_reg   <= command_band;
      job_x_reg      <= command_x;
      job_pose_reg   <= command_pose;
      job_normal_reg <= entry_normal;
      job_rho_reg    <= entry_rho;
    end
  end

  // TILE FLAGS
  wire                   tile_valid;
  wire                   tile_ready;
  wire                   tile_eye;
  wire [`ATW_BAND_W-1:0] tile_band;
  wire [`ATW_TILE_W-1:0] tile_x;
  wire [   `ATW_G_W-1:0] tile_g;
  // verilator lint_off UNUSEDSIGNAL
  wire                   flags_valid;  // checked against tile_valid by the bound checker
  wire [            2:0] flags_level;  // checked by the FIFO's own checker
  // verilator lint_on UNUSEDSIGNAL
  wire                   tile_last_of_band;
  wire                   tile_poison;

  atw_fifo #(
      .WIDTH(FLAGS_W),
      .DEPTH(FLAGS_DEPTH)
  ) u_flags_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(pair),
      .s_ready(flags_ready),
      .s_data ({command_last_of_band, entry_error}),
      .m_valid(flags_valid),
      .m_ready(tile_valid && tile_ready),
      .m_data ({tile_last_of_band, tile_poison}),
      .level  (flags_level)
  );

  // ARITHMETIC
  wire [`ATW_MATRIX_W-1:0] job_a = job_eye_reg ? cfg_a[`ATW_MATRIX_W+:`ATW_MATRIX_W] :
      cfg_a[0+:`ATW_MATRIX_W];
  wire [`ATW_MATRIX_W-1:0] job_b = job_eye_reg ? cfg_b[`ATW_MATRIX_W+:`ATW_MATRIX_W] :
      cfg_b[0+:`ATW_MATRIX_W];

  atw_setup_math u_math (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_job_valid       (job_valid_reg),
      .s_job_ready       (job_ready),
      .s_job_eye         (job_eye_reg),
      .s_job_band        (job_band_reg),
      .s_job_tile_x      (job_x_reg),
      .s_job_new_band_eye(job_x_reg == {`ATW_TILE_W{1'b0}}),
      .s_job_pose        (job_pose_reg),
      .s_job_a           (job_a),
      .s_job_b           (job_b),
      .s_job_normal      (job_normal_reg),
      .s_job_rho         (job_rho_reg),
      .m_tile_valid      (tile_valid),
      .m_tile_ready      (tile_ready),
      .m_tile_g          (tile_g),
      .m_tile_eye        (tile_eye),
      .m_tile_band       (tile_band),
      .m_tile_x          (tile_x)
  );

  // GRID AND DESCRIPTORS
  atw_setup_grid #(
      .TCACHE_KB(TCACHE_KB)
  ) u_grid (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_out_width      (cfg_out_width),
      .cfg_out_height     (cfg_out_height),
      .cfg_src_width      (cfg_src_width),
      .cfg_src_height     (cfg_src_height),
      .s_tile_valid       (tile_valid),
      .s_tile_ready       (tile_ready),
      .s_tile_eye         (tile_eye),
      .s_tile_band        (tile_band),
      .s_tile_x           (tile_x),
      .s_tile_first_of_eye(tile_x == {`ATW_TILE_W{1'b0}}),
      .s_tile_last_of_band(tile_last_of_band),
      .s_tile_poison      (tile_poison),
      .s_tile_g           (tile_g),
      .m_desc_valid       (m_desc_valid),
      .m_desc_ready       (m_desc_ready),
      .m_desc_eye         (m_desc_eye),
      .m_desc_band        (m_desc_band),
      .m_desc_tile_x      (m_desc_tile_x),
      .m_desc_sub_x       (m_desc_sub_x),
      .m_desc_sub_y       (m_desc_sub_y),
      .m_desc_size        (m_desc_size),
      .m_desc_transparent (m_desc_transparent),
      .m_desc_poison      (m_desc_poison),
      .m_desc_first_of_eye(m_desc_first_of_eye),
      .m_desc_last_of_tile(m_desc_last_of_tile),
      .m_desc_last_of_band(m_desc_last_of_band),
      .m_desc_g           (m_desc_g)
  );

endmodule
