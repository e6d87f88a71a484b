// Bound checker for the frame sequencer's scan, drains and control pulses.
module atw_ldc_frame_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        vsync_pulse,
    input logic        display_reset_active,
    input logic        ctrl_enable,
    input logic        set_due,
    input logic [11:0] cfg_out_width,
    input logic [11:0] cfg_out_height,
    input logic        mesh_idle,
    input logic        cache_idle,
    input logic        fetch_idle,
    input logic        filter_idle,
    input logic        set_apply,
    input logic        frame_start,
    input logic        dir_clear,
    input logic        flush,
    input logic        unit_rst_n,
    input logic [ 1:0] frame_state,
    input logic        ev_frame_done,
    input logic        ev_frame_cut,
    input logic        ev_abort_done,
    input logic        ev_soft_reset,
    input logic        scan_valid,
    input logic        scan_ready,
    input logic [11:0] scan_x,
    input logic [11:0] scan_y,
    input logic        scan_sof,
    input logic        scan_eol,
    input logic        scan_eof
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUNNING = 2'd1;
  localparam logic [1:0] STATE_DRAINING = 2'd2;
  localparam logic [1:0] STATE_SOFT_RESET = 2'd3;

  logic        all_idle;
  logic        scan_taken;
  logic [26:0] scan_beat;

  assign all_idle   = mesh_idle && cache_idle && fetch_idle && filter_idle;
  assign scan_taken = scan_valid && scan_ready;
  assign scan_beat  = {scan_sof, scan_eol, scan_eof, scan_x, scan_y};

  // PREVIOUS CYCLE
  // Only the hold flag is reset, because the other copies must still hold what was sampled in
  // the last cycle of reset.
  logic rst_n_reg;
  logic flush_reg;
  logic scan_wait_reg;
  logic [26:0] scan_beat_reg;
  logic drain_idle_reg;  // every unit idle under flush
  logic apply_allowed_reg;
  logic start_allowed_reg;
  logic running_reg;

  always_ff @(posedge clk) begin
    rst_n_reg         <= rst_n;
    flush_reg         <= flush;
    scan_beat_reg     <= scan_beat;
    drain_idle_reg    <= all_idle && flush;
    apply_allowed_reg <= set_due && all_idle && !flush;
    start_allowed_reg <= ctrl_enable && !display_reset_active;
    running_reg       <= frame_state == STATE_RUNNING;
    if (!rst_n) begin
      scan_wait_reg <= 1'b0;
    end else begin
      scan_wait_reg <= scan_valid && !scan_ready && !flush;
    end
  end

  // RASTER ORDER
  logic [11:0] expected_x;
  logic [11:0] expected_y;
  logic        scan_open;  // frame started and its eof not yet scanned

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_x <= '0;
      expected_y <= '0;
      scan_open  <= 1'b0;
    end else if (frame_start) begin
      expected_x <= '0;
      expected_y <= '0;
      scan_open  <= 1'b1;
    end else if (scan_taken) begin
      if (scan_x + 12'd1 == cfg_out_width) begin
        expected_x <= '0;
        expected_y <= expected_y + 12'd1;
      end else begin
        expected_x <= expected_x + 12'd1;
      end
      if (scan_eof) begin
        scan_open <= 1'b0;
      end
    end
  end

  a_scan_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) scan_taken |-> scan_open &&
      scan_x == expected_x && scan_y == expected_y)
  else
    $error(
        "atw_ldc_frame: scanned (%0d, %0d), expected (%0d, %0d)",
        scan_x,
        scan_y,
        expected_x,
        expected_y
    );

  a_scan_in_size :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> scan_x < cfg_out_width &&
      scan_y < cfg_out_height)
  else $error("atw_ldc_frame: scan (%0d, %0d) outside the output size", scan_x, scan_y);

  a_scan_flags :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |->
      scan_sof == (scan_x == 0 && scan_y == 0) &&
      scan_eol == (scan_x + 12'd1 == cfg_out_width) &&
      scan_eof == (scan_x + 12'd1 == cfg_out_width && scan_y + 12'd1 == cfg_out_height))
  else $error("atw_ldc_frame: wrong sof, eol or eof at (%0d, %0d)", scan_x, scan_y);

  a_scan_held :
  assert property (@(posedge clk) disable iff (!rst_n) scan_wait_reg |->
      flush || (scan_valid && scan_beat == scan_beat_reg))
  else $error("atw_ldc_frame: scan pixel dropped or changed before scan_ready");

  a_scan_stops_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !scan_valid)
  else $error("atw_ldc_frame: scan valid under flush");

  a_scan_after_start_only :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> scan_open)
  else $error("atw_ldc_frame: scan valid outside a frame");

  // DRAIN
  // Idle counts only from the second cycle after flush rose, once every unit
  // has had a cycle to react to it.
  int unsigned flush_age;
  logic        idle_seen;
  logic        drained_reg;  // idle rule met one cycle ago

  always_ff @(posedge clk) begin
    drained_reg <= idle_seen || (flush_age >= 2 && all_idle);
    if (!rst_n || !flush) begin
      flush_age <= 0;
      idle_seen <= 1'b0;
    end else begin
      if (flush_age < 2) begin
        flush_age <= flush_age + 1;
      end
      if (flush_age >= 2 && all_idle) begin
        idle_seen <= 1'b1;
      end
    end
  end

  a_flush_until_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_reg && flush_reg && !flush |->
      drained_reg)
  else $error("atw_ldc_frame: flush dropped before every unit was idle");

  a_state_while_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush == (frame_state == STATE_DRAINING ||
      frame_state == STATE_SOFT_RESET))
  else $error("atw_ldc_frame: frame_state %0d does not match flush", frame_state);

  a_done_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ev_abort_done |-> !flush && flush_reg)
  else $error("atw_ldc_frame: ev_abort_done outside the end of a drain");

  a_soft_reset_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ev_soft_reset == !unit_rst_n)
  else $error("atw_ldc_frame: ev_soft_reset not in the unit reset cycle");

  a_soft_reset_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ev_soft_reset |-> frame_state ==
      STATE_SOFT_RESET && drain_idle_reg)
  else $error("atw_ldc_frame: soft reset before the drain finished");

  a_unit_reset_with_port :
  assert property (@(posedge clk) !rst_n |-> !unit_rst_n)
  else $error("atw_ldc_frame: unit_rst_n high while rst_n is low");

  // CONFIGURATION AND START
  a_apply_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) set_apply |-> apply_allowed_reg)
  else $error("atw_ldc_frame: set_apply without a due set or with a unit busy");

  a_apply_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) set_apply |-> !flush && !scan_valid &&
      frame_state == STATE_IDLE)
  else $error("atw_ldc_frame: set_apply during a frame or a drain");

  a_start_not_flushing :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !flush && !scan_valid &&
      frame_state == STATE_RUNNING)
  else $error("atw_ldc_frame: frame_start while flushing or scanning");

  a_start_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) set_apply |=> !set_apply)
  else $error("atw_ldc_frame: set_apply longer than one cycle");

  a_start_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> start_allowed_reg)
  else $error("atw_ldc_frame: frame started while disabled or in display reset");

  // After a display reset only a vsync pulse that comes later may start a frame, even if an
  // earlier vsync is still waiting for a drain.
  logic display_reset_since_vsync;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      display_reset_since_vsync <= 1'b0;
    end else if (display_reset_active) begin
      display_reset_since_vsync <= 1'b1;
    end else if (vsync_pulse) begin
      display_reset_since_vsync <= 1'b0;
    end
  end

  a_start_after_display_reset :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !display_reset_since_vsync)
  else $error("atw_ldc_frame: frame started after a display reset with no vsync since");

  a_dir_clear_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) dir_clear == frame_start)
  else $error("atw_ldc_frame: dir_clear apart from frame_start");

  a_start_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> !frame_start)
  else $error("atw_ldc_frame: frame_start longer than one cycle");

  // A set applied after rst_n is needed before the first frame.
  logic applied_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_seen <= 1'b0;
    end else if (set_apply) begin
      applied_seen <= 1'b1;
    end
  end

  a_start_needs_a_set :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> applied_seen)
  else $error("atw_ldc_frame: frame started before any set was applied");

  // EVENTS
  a_cut_starts_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ev_frame_cut |-> flush && frame_state ==
      STATE_DRAINING && running_reg)
  else $error("atw_ldc_frame: ev_frame_cut without a running frame");

  a_done_from_running :
  assert property (@(posedge clk) disable iff (!rst_n) ev_frame_done |-> running_reg)
  else $error("atw_ldc_frame: ev_frame_done without a running frame");

  // COVERAGE
  c_cut_by_vsync :
  cover property (@(posedge clk) disable iff (!rst_n) ev_frame_cut && !display_reset_active);

  c_cut_by_display_reset :
  cover property (@(posedge clk) disable iff (!rst_n) ev_frame_cut && display_reset_active);

  c_vsync_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) vsync_pulse && flush);

  c_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) ev_soft_reset);

endmodule

bind atw_ldc_frame atw_ldc_frame_chk u_atw_ldc_frame_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .vsync_pulse         (vsync_pulse),
    .display_reset_active(display_reset_active),
    .ctrl_enable         (ctrl_enable),
    .set_due             (set_due),
    .cfg_out_width       (cfg_out_width),
    .cfg_out_height      (cfg_out_height),
    .mesh_idle           (mesh_idle),
    .cache_idle          (cache_idle),
    .fetch_idle          (fetch_idle),
    .filter_idle         (filter_idle),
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
