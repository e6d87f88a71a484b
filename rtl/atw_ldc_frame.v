// Frame sequencer: configuration switch, frame start, raster scan, cuts and drains.
`include "atw_ldc_defines.vh"

module atw_ldc_frame (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        vsync_pulse,
    input  wire                        display_reset_active,
    input  wire                        ctrl_enable,
    input  wire                        abort_request,
    input  wire                        soft_reset_request,
    input  wire                        set_due,
    input  wire [`ATW_LDC_COORD_W-1:0] cfg_out_width,
    input  wire [`ATW_LDC_COORD_W-1:0] cfg_out_height,
    input  wire                        mesh_idle,
    input  wire                        cache_idle,
    input  wire                        fetch_idle,
    input  wire                        filter_idle,
    input  wire                        out_frame_end,
    output wire                        set_apply,
    output wire                        frame_start,
    output wire                        dir_clear,
    output wire                        flush,
    output wire                        unit_rst_n,
    output wire [                 1:0] frame_state,
    output wire                        ev_frame_done,
    output wire                        ev_frame_cut,
    output wire                        ev_abort_done,
    output wire                        ev_soft_reset,
    output wire                        scan_valid,
    input  wire                        scan_ready,
    output wire [`ATW_LDC_COORD_W-1:0] scan_x,
    output wire [`ATW_LDC_COORD_W-1:0] scan_y,
    output wire                        scan_sof,
    output wire                        scan_eol,
    output wire                        scan_eof
);

  localparam COORD_W = `ATW_LDC_COORD_W;
  localparam [COORD_W-1:0] COORD_ONE = {{(COORD_W - 1) {1'b0}}, 1'b1};

  // SEQUENCER STATES
  localparam SEQ_W = 3;
  localparam [SEQ_W-1:0] SEQ_IDLE = 3'd0;
  localparam [SEQ_W-1:0] SEQ_APPLY = 3'd1;  // set_apply shown, frame start decided
  localparam [SEQ_W-1:0] SEQ_RUN = 3'd2;  // a frame in flight
  localparam [SEQ_W-1:0] SEQ_DRAIN = 3'd3;  // flush until every unit is idle
  localparam [SEQ_W-1:0] SEQ_RESET = 3'd4;  // units held in soft reset

  localparam [1:0] DRAIN_SETTLE = 2'd2;  // cycles of flush before idle counts

  // CONTROL STATE
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] seq_next;
  reg [1:0] frame_state_reg;
  reg [1:0] frame_state_next;
  reg vsync_seen_reg;  // a vsync waits for the sequencer
  reg vsync_seen_next;
  reg abort_seen_reg;
  reg abort_seen_next;
  reg soft_seen_reg;
  reg soft_seen_next;
  reg applied_reg;  // a set was applied since rst_n
  reg start_hold_reg;  // display side reset since the last vsync pulse
  reg [1:0] drain_age_reg;
  reg [1:0] drain_age_next;
  reg flush_reg;
  reg flush_next;
  reg soft_reset_n_reg;
  reg soft_reset_n_next;

  // PULSES
  reg set_apply_reg;
  reg set_apply_next;
  reg frame_start_reg;
  reg frame_start_next;
  reg ev_frame_done_reg;
  reg ev_frame_cut_reg;
  reg ev_frame_cut_next;
  reg ev_abort_done_reg;
  reg ev_abort_done_next;
  reg ev_soft_reset_reg;

  // SCAN STATE
  reg scan_valid_reg;
  reg scan_valid_next;
  reg [COORD_W-1:0] scan_x_reg;
  reg [COORD_W-1:0] scan_x_next;
  reg [COORD_W-1:0] scan_y_reg;
  reg [COORD_W-1:0] scan_y_next;
  reg scan_sof_reg;
  reg scan_sof_next;
  reg scan_eol_reg;
  reg scan_eol_next;
  reg scan_eof_reg;
  reg scan_eof_next;
  reg [COORD_W-1:0] last_x_reg;
  reg [COORD_W-1:0] last_y_reg;

  // The output unit writes or drops a pixel in the cycle it takes it, so it has no idle flag.
  wire all_idle = mesh_idle && cache_idle && fetch_idle && filter_idle;
  wire drain_request = abort_request || soft_reset_request;
  wire soft_pending = soft_seen_reg || soft_reset_request;
  wire abort_pending = abort_seen_reg || abort_request;
  wire vsync_pending = vsync_seen_reg || vsync_pulse;
  wire drain_done = (drain_age_reg == DRAIN_SETTLE) && all_idle;
  wire start_held = display_reset_active || start_hold_reg;
  wire start_allowed = ctrl_enable && (applied_reg || set_apply_reg) && !start_held;
  wire scan_taken = scan_valid_reg && scan_ready;

  // SEQUENCER
  // A frame is launched from the registered vsync, one cycle after the pulse,
  // because the registers move the pending set to due at the pulse itself.
  // A second vsync while the launch is under way is absorbed by it, rather
  // than cutting the new frame in its first cycle. A vsync kept pending across
  // a display reset applies its set but starts nothing. The hold lasts until the
  // next vsync pulse, since a drain can end after display_reset_active has fallen.
  always @(*) begin
    seq_next           = seq_reg;
    vsync_seen_next    = vsync_pending;
    abort_seen_next    = abort_pending;
    soft_seen_next     = soft_pending;
    drain_age_next     = drain_age_reg;
    flush_next         = flush_reg;
    soft_reset_n_next  = 1'b1;
    set_apply_next     = 1'b0;
    frame_start_next   = 1'b0;
    ev_frame_cut_next  = 1'b0;
    ev_abort_done_next = 1'b0;

    case (seq_reg)
      SEQ_IDLE: begin
        if (drain_request) begin
          seq_next = SEQ_DRAIN;
        end else if (vsync_seen_reg && all_idle) begin
          seq_next        = SEQ_APPLY;
          set_apply_next  = set_due;
          vsync_seen_next = 1'b0;
        end
      end

      SEQ_APPLY: begin
        vsync_seen_next = 1'b0;
        if (drain_request) begin
          seq_next = SEQ_DRAIN;
        end else if (start_allowed) begin
          seq_next         = SEQ_RUN;
          frame_start_next = 1'b1;
        end else begin
          seq_next = SEQ_IDLE;
        end
      end

      SEQ_RUN: begin
        if (drain_request) begin
          seq_next = SEQ_DRAIN;
        end else if (out_frame_end) begin
          seq_next = SEQ_IDLE;
        end else if (vsync_pending || display_reset_active) begin
          seq_next          = SEQ_DRAIN;
          ev_frame_cut_next = 1'b1;
        end
      end

      SEQ_DRAIN: begin
        if (drain_done) begin
          if (soft_pending) begin
            seq_next          = SEQ_RESET;
            soft_reset_n_next = 1'b0;
          end else begin
            seq_next           = SEQ_IDLE;
            ev_abort_done_next = abort_pending;
            abort_seen_next    = 1'b0;
          end
        end
      end

      SEQ_RESET: begin
        soft_seen_next = soft_reset_request;
        if (drain_request) begin
          seq_next = SEQ_DRAIN;
        end else begin
          seq_next           = SEQ_IDLE;
          ev_abort_done_next = abort_pending;
          abort_seen_next    = 1'b0;
        end
      end

      default: begin
        seq_next = SEQ_IDLE;
      end
    endcase

    if (seq_next == SEQ_DRAIN && seq_reg != SEQ_DRAIN) begin
      drain_age_next = 2'd0;
    end else if (drain_age_reg != DRAIN_SETTLE) begin
      drain_age_next = drain_age_reg + 1'b1;
    end

    flush_next = (seq_next == SEQ_DRAIN) || (seq_next == SEQ_RESET);

    case (seq_next)
      SEQ_RUN: frame_state_next = `ATW_LDC_STATE_RUNNING;
      SEQ_DRAIN:
      frame_state_next = soft_seen_next ? `ATW_LDC_STATE_SOFT_RESET : `ATW_LDC_STATE_DRAINING;
      SEQ_RESET: frame_state_next = `ATW_LDC_STATE_SOFT_RESET;
      default: frame_state_next = `ATW_LDC_STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg           <= SEQ_IDLE;
      frame_state_reg   <= `ATW_LDC_STATE_IDLE;
      vsync_seen_reg    <= 1'b0;
      abort_seen_reg    <= 1'b0;
      soft_seen_reg     <= 1'b0;
      applied_reg       <= 1'b0;
      start_hold_reg    <= 1'b0;
      drain_age_reg     <= 2'd0;
      flush_reg         <= 1'b0;
      soft_reset_n_reg  <= 1'b1;
      set_apply_reg     <= 1'b0;
      frame_start_reg   <= 1'b0;
      ev_frame_done_reg <= 1'b0;
      ev_frame_cut_reg  <= 1'b0;
      ev_abort_done_reg <= 1'b0;
      ev_soft_reset_reg <= 1'b0;
    end else begin
      seq_reg           <= seq_next;
      frame_state_reg   <= frame_state_next;
      vsync_seen_reg    <= vsync_seen_next;
      abort_seen_reg    <= abort_seen_next;
      soft_seen_reg     <= soft_seen_next;
      applied_reg       <= applied_reg || set_apply_reg;
      start_hold_reg    <= display_reset_active || (start_hold_reg && !vsync_pulse);
      drain_age_reg     <= drain_age_next;
      flush_reg         <= flush_next;
      soft_reset_n_reg  <= soft_reset_n_next;
      set_apply_reg     <= set_apply_next;
      frame_start_reg   <= frame_start_next;
      ev_frame_done_reg <= (seq_reg == SEQ_RUN) && out_frame_end;
      ev_frame_cut_reg  <= ev_frame_cut_next;
      ev_abort_done_reg <= ev_abort_done_next;
      ev_soft_reset_reg <= !soft_reset_n_next;
    end
  end

  // RASTER SCAN
  // The scan opens in the cycle after frame_start, once the new active set is
  // in place, and closes in the same cycle as any exit from the run.
  always @(*) begin
    scan_valid_next = scan_valid_reg;
    scan_x_next     = scan_x_reg;
    scan_y_next     = scan_y_reg;
    scan_sof_next   = scan_sof_reg;
    scan_eol_next   = scan_eol_reg;
    scan_eof_next   = scan_eof_reg;

    if (frame_start_reg) begin
      scan_valid_next = 1'b1;
      scan_x_next     = {COORD_W{1'b0}};
      scan_y_next     = {COORD_W{1'b0}};
      scan_sof_next   = 1'b1;
      scan_eol_next   = (cfg_out_width == COORD_ONE);
      scan_eof_next   = (cfg_out_width == COORD_ONE) && (cfg_out_height == COORD_ONE);
    end else if (scan_taken) begin
      scan_sof_next = 1'b0;
      if (scan_eof_reg) begin
        scan_valid_next = 1'b0;
      end else if (scan_eol_reg) begin
        scan_x_next   = {COORD_W{1'b0}};
        scan_y_next   = scan_y_reg + 1'b1;
        scan_eol_next = (last_x_reg == {COORD_W{1'b0}});
        scan_eof_next = scan_eol_next && (scan_y_next == last_y_reg);
      end else begin
        scan_x_next   = scan_x_reg + 1'b1;
        scan_eol_next = (scan_x_next == last_x_reg);
        scan_eof_next = scan_eol_next && (scan_y_reg == last_y_reg);
      end
    end

    if (seq_next != SEQ_RUN) begin
      scan_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_valid_reg <= 1'b0;
      scan_x_reg     <= {COORD_W{1'b0}};
      scan_y_reg     <= {COORD_W{1'b0}};
      scan_sof_reg   <= 1'b0;
      scan_eol_reg   <= 1'b0;
      scan_eof_reg   <= 1'b0;
      last_x_reg     <= {COORD_W{1'b0}};
      last_y_reg     <= {COORD_W{1'b0}};
    end else begin
      scan_valid_reg <= scan_valid_next;
      scan_x_reg     <= scan_x_next;
      scan_y_reg     <= scan_y_next;
      scan_sof_reg   <= scan_sof_next;
      scan_eol_reg   <= scan_eol_next;
      scan_eof_reg   <= scan_eof_next;
      if (frame_start_reg) begin
        last_x_reg <= cfg_out_width - 1'b1;
        last_y_reg <= cfg_out_height - 1'b1;
      end
    end
  end

  // OUTPUTS
  assign set_apply     = set_apply_reg;
  assign frame_start   = frame_start_reg;
  assign dir_clear     = frame_start_reg;
  assign flush         = flush_reg;
  assign unit_rst_n    = rst_n && soft_reset_n_reg;
  assign frame_state   = frame_state_reg;
  assign ev_frame_done = ev_frame_done_reg;
  assign ev_frame_cut  = ev_frame_cut_reg;
  assign ev_abort_done = ev_abort_done_reg;
  assign ev_soft_reset = ev_soft_reset_reg;
  assign scan_valid    = scan_valid_reg;
  assign scan_x        = scan_x_reg;
  assign scan_y        = scan_y_reg;
  assign scan_sof      = scan_sof_reg;
  assign scan_eol      = scan_eol_reg;
  assign scan_eof      = scan_eof_reg;

endmodule
