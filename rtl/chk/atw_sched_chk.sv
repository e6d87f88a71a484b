// Bound checker for the pose port, band starts, tile order and retirement of atw_sched.
module atw_sched_chk #(
    parameter int BAND_W = 6,
    parameter int TILE_W = 6,
    parameter int POSE_W = 112,
    parameter int DEADLINE_W = 14
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_pose_tvalid,
    input logic                  s_axis_pose_tready,
    input logic [         127:0] s_axis_pose_tdata,
    input logic                  s_axis_pose_tlast,
    input logic                  display_vsync,
    input logic [          11:0] display_line,
    input logic [          11:0] cfg_out_width,
    input logic [           5:0] cfg_band_lead,
    input logic                  ctrl_enable,
    input logic                  drain_request,
    input logic                  set_due,
    input logic                  m_tile_valid,
    input logic                  m_tile_ready,
    input logic                  m_tile_eye,
    input logic [    BAND_W-1:0] m_tile_band,
    input logic [    TILE_W-1:0] m_tile_x,
    input logic                  m_tile_last_of_eye,
    input logic                  m_tile_last_of_band,
    input logic [    POSE_W-1:0] m_tile_pose,
    input logic                  s_retire_valid,
    input logic [    BAND_W-1:0] s_retire_band,
    input logic                  band_done_valid,
    input logic                  pipeline_idle,
    input logic                  frame_armed,
    input logic                  ev_overrun,
    input logic [    BAND_W-1:0] ev_bands_dropped,
    input logic                  ev_pose_accepted,
    input logic                  ev_pose_dropped,
    input logic                  latch,
    input logic [DEADLINE_W-1:0] deadline,
    input logic [    POSE_W-1:0] pose,
    input logic                  inflight_valid,
    input logic                  inflight_ready,
    input logic [    BAND_W-1:0] head_band,
    input logic [           2:0] inflight_level
);

  localparam int BAND_LINES = 32;

  logic tile_fire;
  assign tile_fire = m_tile_valid && m_tile_ready;

  // EXPECTED TILE ORDER
  // The next tile of a band is (expected_eye, expected_x). A band begins with
  // a latch and its first tile, eye 0 and tile 0.
  logic expecting_first;
  logic expected_eye;
  logic [TILE_W-1:0] expected_x;
  logic [BAND_W-1:0] expected_band;
  logic [POSE_W-1:0] latched_pose;
  logic [7:0] tiles_x;
  int latches_pending;  // bands latched whose first tile has not been accepted

  assign tiles_x = 8'(cfg_out_width[11:5]) + 8'(|cfg_out_width[4:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expecting_first <= 1'b1;
      expected_eye    <= 1'b0;
      expected_x      <= '0;
      expected_band   <= '0;
      latched_pose    <= '0;
      latches_pending <= 0;
    end else begin
      if (latch) begin
        latched_pose <= pose;
      end
      latches_pending <= latches_pending + int'(latch) - int'(tile_fire && expecting_first);
      if (tile_fire) begin
        if (m_tile_last_of_band) begin
          expecting_first <= 1'b1;
          expected_eye    <= 1'b0;
          expected_x      <= '0;
        end else if (m_tile_last_of_eye) begin
          expecting_first <= 1'b0;
          expected_eye    <= 1'b1;
          expected_x      <= '0;
          expected_band   <= m_tile_band;
        end else begin
          expecting_first <= 1'b0;
          expected_eye    <= m_tile_eye;
          expected_x      <= m_tile_x + 1'b1;
          expected_band   <= m_tile_band;
        end
      end
    end
  end

  // RESET
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_pose_tready)
  else $error("atw_sched: pose TREADY high in reset");

  a_tile_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_tile_valid && !band_done_valid)
  else $error("atw_sched: tile or done valid after reset");

  a_tready_high_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> s_axis_pose_tready)
  else $error("atw_sched: pose TREADY low out of reset");

  // HANDSHAKES
  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_tile_valid && !m_tile_ready |=>
      m_tile_valid && $stable(
      {m_tile_eye, m_tile_band, m_tile_x, m_tile_last_of_eye, m_tile_last_of_band, m_tile_pose}
  ))
  else $error("atw_sched: tile command dropped or changed before ready");

  a_pose_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_pose_tvalid && !s_axis_pose_tready
      |=> s_axis_pose_tvalid && $stable(
      {s_axis_pose_tdata, s_axis_pose_tlast}
  ))
  else $error("atw_sched: pose source changed a held beat");

  a_pose_events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_pose_accepted && ev_pose_dropped))
  else $error("atw_sched: pose both accepted and dropped");

  // BAND START
  a_start_conditions :
  assert property (@(posedge clk) disable iff (!rst_n) latch |-> frame_armed && !set_due &&
      !display_vsync && ctrl_enable && !drain_request)
  else $error("atw_sched: band started while not allowed");

  a_start_within_band_time :
  assert property (@(posedge clk) disable iff (!rst_n) latch |->
      (DEADLINE_W'(display_line) + DEADLINE_W'(BAND_LINES)) >= deadline)
  else $error("atw_sched: band started more than one band-time before line %0d", deadline);

  a_start_line_reached :
  assert property (@(posedge clk) disable iff (!rst_n) latch |->
      (DEADLINE_W'(display_line) + DEADLINE_W'(cfg_band_lead)) >= deadline)
  else $error("atw_sched: band started before its start line");

  a_start_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) latch |-> inflight_ready)
  else $error("atw_sched: band started with the in-flight queue full");

  a_one_band_issuing :
  assert property (@(posedge clk) disable iff (!rst_n) latches_pending <= 1)
  else $error("atw_sched: band latched before the previous band's first tile");

  // TILE ORDER
  a_first_tile_after_latch :
  assert property (@(posedge clk) disable iff (!rst_n) tile_fire && expecting_first |->
      latches_pending == 1 && !m_tile_eye && m_tile_x == '0)
  else $error("atw_sched: band began without a latch or not at eye 0 tile 0");

  a_tile_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) tile_fire && !expecting_first |->
      m_tile_eye == expected_eye && m_tile_x == expected_x && m_tile_band == expected_band)
  else $error("atw_sched: tile out of order");

  a_last_of_eye :
  assert property (@(posedge clk) disable iff (!rst_n) tile_fire |->
      m_tile_last_of_eye == (8'(m_tile_x) + 8'd1 == tiles_x))
  else $error("atw_sched: last_of_eye does not mark tile TX-1");

  a_last_of_band :
  assert property (@(posedge clk) disable iff (!rst_n) tile_fire |->
      m_tile_last_of_band == (m_tile_last_of_eye && m_tile_eye))
  else $error("atw_sched: last_of_band not on the right eye's last tile");

  a_one_pose_per_band :
  assert property (@(posedge clk) disable iff (!rst_n) tile_fire && !expecting_first |->
      m_tile_pose == latched_pose)
  else $error("atw_sched: tile pose differs from the band's latched pose");

  a_first_tile_pose :
  assert property (@(posedge clk) disable iff (!rst_n) latch |=> m_tile_pose == $past(pose))
  else $error("atw_sched: first tile does not carry the latched pose");

  // RETIREMENT
  a_retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) s_retire_valid |-> inflight_valid)
  else $error("atw_sched: retire with no band in flight");

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_retire_valid |-> s_retire_band == head_band)
  else $error("atw_sched: retired band %0d, expected %0d", s_retire_band, head_band);

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_idle == (inflight_level == 3'd0))
  else $error("atw_sched: pipeline_idle differs from the in-flight count");

  a_overrun_counts :
  assert property (@(posedge clk) disable iff (!rst_n) ev_overrun |-> ev_bands_dropped != '0)
  else $error("atw_sched: overrun with no band dropped");

  a_overrun_after_vsync :
  assert property (@(posedge clk) disable iff (!rst_n) ev_overrun |-> $past(display_vsync))
  else $error("atw_sched: overrun outside a vsync");

endmodule

bind atw_sched atw_sched_chk #(
    .BAND_W    (BAND_W),
    .TILE_W    (TILE_W),
    .POSE_W    (POSE_W),
    .DEADLINE_W(DEADLINE_W)
) u_atw_sched_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_pose_tvalid (s_axis_pose_tvalid),
    .s_axis_pose_tready (s_axis_pose_tready),
    .s_axis_pose_tdata  (s_axis_pose_tdata),
    .s_axis_pose_tlast  (s_axis_pose_tlast),
    .display_vsync      (display_vsync),
    .display_line       (display_line),
    .cfg_out_width      (cfg_out_width),
    .cfg_band_lead      (cfg_band_lead),
    .ctrl_enable        (ctrl_enable),
    .drain_request      (drain_request),
    .set_due            (set_due),
    .m_tile_valid       (m_tile_valid),
    .m_tile_ready       (m_tile_ready),
    .m_tile_eye         (m_tile_eye),
    .m_tile_band        (m_tile_band),
    .m_tile_x           (m_tile_x),
    .m_tile_last_of_eye (m_tile_last_of_eye),
    .m_tile_last_of_band(m_tile_last_of_band),
    .m_tile_pose        (m_tile_pose),
    .s_retire_valid     (s_retire_valid),
    .s_retire_band      (s_retire_band),
    .band_done_valid    (band_done_valid),
    .pipeline_idle      (pipeline_idle),
    .frame_armed        (frame_armed),
    .ev_overrun         (ev_overrun),
    .ev_bands_dropped   (ev_bands_dropped),
    .ev_pose_accepted   (ev_pose_accepted),
    .ev_pose_dropped    (ev_pose_dropped),
    .latch              (latch),
    .deadline           (deadline),
    .pose               (pose),
    .inflight_valid     (inflight_valid),
    .inflight_ready     (inflight_ready),
    .head_band          (head_band),
    .inflight_level     (inflight_level)
);
