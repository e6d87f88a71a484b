// Bound checker for the lens corrector's video stream.
`include "atw_ldc_defines.vh"

module atw_ldc_top_video_chk (
    input logic display_clk,
    input logic display_rst_n,
    input logic display_pair_rst_n,
    input logic display_vsync,

    // Active configuration
    input logic [`ATW_LDC_COORD_W-1:0] cfg_out_width,
    input logic [`ATW_LDC_COORD_W-1:0] cfg_out_height,

    // Video stream
    input logic        m_axis_video_tvalid,
    input logic        m_axis_video_tready,
    input logic [23:0] m_axis_video_tdata,
    input logic        m_axis_video_tuser,
    input logic        m_axis_video_tlast
);

  // RESET
  a_tvalid_low_in_reset :
  assert property (@(posedge display_clk) !display_rst_n |-> !m_axis_video_tvalid)
  else $error("atw_ldc_top: TVALID high in display reset");

  a_no_new_beat_in_fifo_reset :
  assert property (@(posedge display_clk) !display_pair_rst_n &&
      !(m_axis_video_tvalid && !m_axis_video_tready) |=> !m_axis_video_tvalid)
  else $error("atw_ldc_top: beat raised with the FIFO's read end in reset");

  // VIDEO STREAM HANDSHAKE
  // One $stable of the whole payload, which the simulator runs several times faster than one per
  // signal.
  a_video_held :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) m_axis_video_tvalid
      && !m_axis_video_tready |=> m_axis_video_tvalid
      && $stable(
      {m_axis_video_tdata, m_axis_video_tuser, m_axis_video_tlast}
  ))
  else $error("atw_ldc_top: video beat dropped or changed before TREADY");

  // VIDEO FRAMES
  // The frame size is taken at the first pixel, when the active set is long settled. A TUSER
  // before the frame is complete is legal only while a vsync is open, one that no TUSER beat has
  // matched yet. A vsync can come before the TUSER of the frame it cuts, so the open vsyncs are
  // counted, and each TUSER beat matches one.
  localparam int VSYNC_COUNT_W = 8;

  logic                        beat;
  logic                        in_frame_reg;
  logic [   VSYNC_COUNT_W-1:0] vsyncs_open_reg;
  logic [   VSYNC_COUNT_W-1:0] vsyncs_open_next;
  logic                        vsync_matched;
  logic [`ATW_LDC_COORD_W-1:0] x_reg;
  logic [`ATW_LDC_COORD_W-1:0] y_reg;
  logic [`ATW_LDC_COORD_W-1:0] width_reg;
  logic [`ATW_LDC_COORD_W-1:0] height_reg;
  logic [`ATW_LDC_COORD_W-1:0] x;
  logic [`ATW_LDC_COORD_W-1:0] y;
  logic [`ATW_LDC_COORD_W-1:0] width;
  logic [`ATW_LDC_COORD_W-1:0] height;
  logic                        line_end;

  assign beat     = m_axis_video_tvalid && m_axis_video_tready;
  assign x        = m_axis_video_tuser ? '0 : x_reg;
  assign y        = m_axis_video_tuser ? '0 : y_reg;
  assign width    = m_axis_video_tuser ? cfg_out_width : width_reg;
  assign height   = m_axis_video_tuser ? cfg_out_height : height_reg;
  assign line_end = x == width - 1'b1;

  // OPEN VSYNCS
  // The count saturates, because vsyncs that start no frame (ENABLE low) stay open. While the
  // FIFO's read end is in reset the earlier vsyncs are lost, and only a beat already presented
  // can follow, so the count is held at one.
  assign vsync_matched = beat && m_axis_video_tuser && vsyncs_open_reg != '0;

  always_comb begin
    vsyncs_open_next = vsyncs_open_reg - VSYNC_COUNT_W'(vsync_matched);
    if (display_vsync && vsyncs_open_next != '1) begin
      vsyncs_open_next = vsyncs_open_next + 1'b1;
    end
  end

  always_ff @(posedge display_clk) begin
    if (!display_rst_n) begin
      vsyncs_open_reg <= '0;
    end else if (!display_pair_rst_n) begin
      vsyncs_open_reg <= VSYNC_COUNT_W'(1);
    end else begin
      vsyncs_open_reg <= vsyncs_open_next;
    end
  end

  // POSITION
  always_ff @(posedge display_clk) begin
    if (!display_rst_n) begin
      in_frame_reg <= 1'b0;
      x_reg        <= '0;
      y_reg        <= '0;
      width_reg    <= '0;
      height_reg   <= '0;
    end else begin
      if (beat) begin
        width_reg  <= width;
        height_reg <= height;
        if (line_end) begin
          x_reg        <= '0;
          y_reg        <= y + 1'b1;
          in_frame_reg <= (y + 1'b1 != height);
        end else begin
          x_reg        <= x + 1'b1;
          y_reg        <= y;
          in_frame_reg <= 1'b1;
        end
      end
    end
  end

  a_frame_starts_with_tuser :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) beat && !in_frame_reg
      |-> m_axis_video_tuser)
  else $error("atw_ldc_top: first pixel of a frame without TUSER");

  a_tuser_cuts_only_after_vsync :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) beat
      && m_axis_video_tuser && in_frame_reg |-> vsyncs_open_reg != '0)
  else
    $error(
        "atw_ldc_top: TUSER at pixel %0d of line %0d with no vsync to cut the frame", x_reg, y_reg
    );

  a_tlast_every_line :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) beat
      |-> m_axis_video_tlast == line_end)
  else
    $error("atw_ldc_top: TLAST %0d at pixel %0d of a %0d-pixel line", m_axis_video_tlast, x, width);

endmodule

bind atw_ldc_top atw_ldc_top_video_chk u_top_video_chk (
    .display_clk(display_clk),
    .display_rst_n(display_rst_n),
    .display_pair_rst_n(display_pair_rst_n),
    .display_vsync(display_vsync),
    .cfg_out_width(cfg_out_width),
    .cfg_out_height(cfg_out_height),
    .m_axis_video_tvalid(m_axis_video_tvalid),
    .m_axis_video_tready(m_axis_video_tready),
    .m_axis_video_tdata(m_axis_video_tdata),
    .m_axis_video_tuser(m_axis_video_tuser),
    .m_axis_video_tlast(m_axis_video_tlast)
);
