// Band scheduler: frame arming, pose latch, tile commands and band retirement.
`include "atw_defines.vh"

module atw_sched (
    input wire clk,
    input wire rst_n,

    // Pose stream
    input  wire         s_axis_pose_tvalid,
    output wire         s_axis_pose_tready,
    input  wire [127:0] s_axis_pose_tdata,
    input  wire         s_axis_pose_tlast,

    // Display timing
    input wire        display_vsync,
    input wire [11:0] display_line,

    // Active configuration
    input wire [11:0] cfg_out_width,
    input wire [11:0] cfg_out_height,
    input wire [11:0] cfg_active_start,
    input wire [ 5:0] cfg_band_lead,
    input wire [31:0] cfg_stale_limit,

    // Control
    input wire ctrl_enable,
    input wire drain_request,
    input wire set_due,
    input wire setup_idle,

    // Tile commands
    output wire                   m_tile_valid,
    input  wire                   m_tile_ready,
    output wire                   m_tile_eye,
    output wire [`ATW_BAND_W-1:0] m_tile_band,
    output wire [`ATW_TILE_W-1:0] m_tile_x,
    output wire                   m_tile_last_of_eye,
    output wire                   m_tile_last_of_band,
    output wire [`ATW_POSE_W-1:0] m_tile_pose,

    // Band retirement
    input wire                   s_retire_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Checked against the in-flight head by the bound checker only
    input wire [`ATW_BAND_W-1:0] s_retire_band,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   s_retire_read_error,
    input wire                   s_retire_write_error,

    // Band done
    output wire                   band_done_valid,
    output wire [`ATW_BAND_W-1:0] band_done_band,
    output wire [            3:0] band_done_status,

    // Status and events
    output wire                   pipeline_idle,
    output wire                   frame_armed,
    output wire                   ev_band_latched,
    output wire [           31:0] ev_latched_timestamp,
    output wire                   ev_stale,
    output wire                   ev_overrun,
    output wire [`ATW_BAND_W-1:0] ev_bands_dropped,
    output wire                   ev_pose_accepted,
    output wire                   ev_pose_dropped
);

  localparam BAND_W = `ATW_BAND_W;
  localparam TILE_W = `ATW_TILE_W;
  localparam POSE_W = `ATW_POSE_W;
  localparam COUNT_W = 8;  // tiles per row and bands per frame, up to 128
  localparam DEADLINE_W = 14;
  localparam EPOCH_W = 8;
  localparam STAMP_W = 32;
  localparam INFLIGHT_DEPTH = 4;
  localparam INFLIGHT_W = BAND_W + 1 + EPOCH_W + DEADLINE_W;
  localparam LEVEL_W = $clog2(INFLIGHT_DEPTH + 1);

  // POSE RECEIVER
  wire pose_valid;
  wire [POSE_W-1:0] pose;
  wire [STAMP_W-1:0] pose_timestamp;
  wire [31:0] pose_age;

  atw_sched_pose u_pose (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_pose_tvalid(s_axis_pose_tvalid),
      .s_axis_pose_tready(s_axis_pose_tready),
      .s_axis_pose_tdata (s_axis_pose_tdata),
      .s_axis_pose_tlast (s_axis_pose_tlast),
      .pose_valid        (pose_valid),
      .pose              (pose),
      .pose_timestamp    (pose_timestamp),
      .pose_age          (pose_age),
      .ev_pose_accepted  (ev_pose_accepted),
      .ev_pose_dropped   (ev_pose_dropped)
  );

  // FRAME GEOMETRY
  wire [COUNT_W-1:0] tiles_x = {1'b0, cfg_out_width[11:5]} + {7'd0, |cfg_out_width[4:0]};
  wire [COUNT_W-1:0] bands = {1'b0, cfg_out_height[11:5]} + {7'd0, |cfg_out_height[4:0]};

  // STATE
  reg [EPOCH_W-1:0] epoch_reg;
  reg armed_reg;
  reg [COUNT_W-1:0] next_band_reg;
  reg issuing_reg;
  reg tile_taken_reg;  // a tile command was accepted in the previous cycle
  reg issue_eye_reg;
  reg [COUNT_W-1:0] issue_x_reg;
  reg tile_valid_reg;
  reg tile_eye_reg;
  reg [BAND_W-1:0] tile_band_reg;
  reg [TILE_W-1:0] tile_x_reg;
  reg tile_last_of_eye_reg;
  reg tile_last_of_band_reg;
  reg [POSE_W-1:0] band_pose_reg;
  reg pipeline_idle_reg;
  reg band_latched_reg;
  reg [STAMP_W-1:0] latched_timestamp_reg;
  reg stale_reg;
  reg overrun_reg;
  reg [BAND_W-1:0] bands_dropped_reg;
  reg done_valid_reg;
  reg [BAND_W-1:0] done_band_reg;
  reg [3:0] done_status_reg;

  // IN-FLIGHT BANDS
  wire inflight_ready;
  wire inflight_valid;
  wire [INFLIGHT_W-1:0] inflight_head;
  wire [LEVEL_W-1:0] inflight_level;
  wire retire = s_retire_valid && inflight_valid;
  wire latch;

  // BAND START
  // The start line max(0, ACTIVE_START + 32 b - BAND_LEAD) is compared as
  // line + BAND_LEAD >= deadline, which needs no signed arithmetic.
  wire [DEADLINE_W-1:0] deadline = {2'b00, cfg_active_start} + {1'b0, next_band_reg, 5'd0};
  wire [DEADLINE_W-1:0] lead_line = {2'b00, display_line} + {8'd0, cfg_band_lead};
  wire line_reached = (lead_line >= deadline);
  wire stale = !pose_valid || (pose_age > cfg_stale_limit);

  // A band latches only once setup holds no earlier tile, so the pose is taken
  // when setup can begin the band. setup_idle lags a tile handshake by a
  // cycle, so the cycle after one is skipped.
  wire setup_free = setup_idle && !tile_valid_reg && !tile_taken_reg;
  wire start_allowed = armed_reg && (next_band_reg < bands) && (tiles_x != {COUNT_W{1'b0}}) &&
      line_reached && ctrl_enable && !drain_request && !set_due && !display_vsync &&
      inflight_ready && !issuing_reg && setup_free;
  wire out_free = !tile_valid_reg || m_tile_ready;

  // The start condition already asks for an empty output register.
  assign latch = start_allowed;

  wire [INFLIGHT_W-1:0] inflight_entry = {next_band_reg[BAND_W-1:0], stale, epoch_reg, deadline};

  atw_fifo #(
      .WIDTH(INFLIGHT_W),
      .DEPTH(INFLIGHT_DEPTH)
  ) u_inflight (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(latch),
      .s_ready(inflight_ready),
      .s_data (inflight_entry),
      .m_valid(inflight_valid),
      .m_ready(s_retire_valid),
      .m_data (inflight_head),
      .level  (inflight_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_taken_reg <= 1'b0;
    end else begin
      tile_taken_reg <= tile_valid_reg && m_tile_ready;
    end
  end

  // FRAME ARMING
  wire disarm = !ctrl_enable || drain_request;
  wire overrun = armed_reg && (next_band_reg < bands);

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg         <= {EPOCH_W{1'b0}};
      armed_reg         <= 1'b0;
      next_band_reg     <= {COUNT_W{1'b0}};
      overrun_reg       <= 1'b0;
      bands_dropped_reg <= {BAND_W{1'b0}};
    end else begin
      overrun_reg <= 1'b0;
      if (display_vsync) begin
        epoch_reg     <= epoch_reg + 1'b1;
        armed_reg     <= !disarm;
        next_band_reg <= {COUNT_W{1'b0}};
        if (overrun) begin
          overrun_reg       <= 1'b1;
          bands_dropped_reg <= bands[BAND_W-1:0] - next_band_reg[BAND_W-1:0];
        end
      end else begin
        if (disarm) begin
          armed_reg <= 1'b0;
        end
        if (latch) begin
          next_band_reg <= next_band_reg + 1'b1;
        end
      end
    end
  end

  // TILE COMMANDS
  // The band's first tile is loaded into the output register in its latch
  // cycle, together with the pose that every tile of the band carries.
  wire [COUNT_W-1:0] issue_x_plus_one = issue_x_reg + 1'b1;
  wire issue_last_of_eye = (issue_x_plus_one == tiles_x);
  wire first_last_of_eye = (tiles_x == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg           <= 1'b0;
      issue_eye_reg         <= 1'b0;
      issue_x_reg           <= {COUNT_W{1'b0}};
      tile_valid_reg        <= 1'b0;
      tile_eye_reg          <= 1'b0;
      tile_band_reg         <= {BAND_W{1'b0}};
      tile_x_reg            <= {TILE_W{1'b0}};
      tile_last_of_eye_reg  <= 1'b0;
      tile_last_of_band_reg <= 1'b0;
    end else if (out_free) begin
      if (issuing_reg) begin
        tile_valid_reg        <= 1'b1;
        tile_eye_reg          <= issue_eye_reg;
        tile_x_reg            <= issue_x_reg[TILE_W-1:0];
        tile_last_of_eye_reg  <= issue_last_of_eye;
        tile_last_of_band_reg <= issue_last_of_eye && issue_eye_reg;
        if (!issue_last_of_eye) begin
          issue_x_reg <= issue_x_plus_one;
        end else if (!issue_eye_reg) begin
          issue_eye_reg <= 1'b1;
          issue_x_reg   <= {COUNT_W{1'b0}};
        end else begin
          issuing_reg <= 1'b0;
        end
      end else if (latch) begin
        tile_valid_reg <= 1'b1;
        tile_eye_reg <= 1'b0;
        tile_band_reg <= next_band_reg[BAND_W-1:0];
        tile_x_reg <= {TILE_W{1'b0}};
        tile_last_of_eye_reg <= first_last_of_eye;
        tile_last_of_band_reg <= 1'b0;
        issuing_reg <= 1'b1;
        issue_eye_reg <= first_last_of_eye;
        issue_x_reg <= first_last_of_eye ? {COUNT_W{1'b0}} : {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end else begin
        tile_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      band_pose_reg <= {POSE_W{1'b0}};
    end else if (latch) begin
      band_pose_reg <= pose;
    end
  end

  // LATCH EVENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      band_latched_reg      <= 1'b0;
      latched_timestamp_reg <= {STAMP_W{1'b0}};
      stale_reg             <= 1'b0;
    end else begin
      band_latched_reg <= latch;
      stale_reg        <= latch && stale;
      if (latch) begin
        latched_timestamp_reg <= pose_timestamp;
      end
    end
  end

  // RETIREMENT
  // A band is late once its deadline line is reached in its own frame, or
  // from the vsync that ends that frame.
  wire [BAND_W-1:0] head_band = inflight_head[INFLIGHT_W-1-:BAND_W];
  wire head_stale = inflight_head[EPOCH_W+DEADLINE_W];
  wire [EPOCH_W-1:0] head_epoch = inflight_head[DEADLINE_W+:EPOCH_W];
  wire [DEADLINE_W-1:0] head_deadline = inflight_head[DEADLINE_W-1:0];
  wire late = display_vsync || (head_epoch != epoch_reg) ||
      ({2'b00, display_line} >= head_deadline);

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg  <= 1'b0;
      done_band_reg   <= {BAND_W{1'b0}};
      done_status_reg <= 4'd0;
    end else begin
      done_valid_reg <= retire;
      if (retire) begin
        done_band_reg <= head_band;
        done_status_reg[`ATW_STATUS_STALE] <= head_stale;
        done_status_reg[`ATW_STATUS_LATE] <= late;
        done_status_reg[`ATW_STATUS_READ_ERROR] <= s_retire_read_error;
        done_status_reg[`ATW_STATUS_WRITE_ERROR] <= s_retire_write_error;
      end
    end
  end

  // PIPELINE IDLE
  // Taken from the in-flight count after this cycle, so that a set waiting
  // for an idle pipeline sees every band started up to now.
  wire inflight_empty_next = ((inflight_level == {LEVEL_W{1'b0}}) && !latch) ||
      ((inflight_level == {{(LEVEL_W - 1) {1'b0}}, 1'b1}) && retire && !latch);

  always @(posedge clk) begin
    if (!rst_n) begin
      pipeline_idle_reg <= 1'b1;
    end else begin
      pipeline_idle_reg <= inflight_empty_next;
    end
  end

  // OUTPUTS
  assign m_tile_valid         = tile_valid_reg;
  assign m_tile_eye           = tile_eye_reg;
  assign m_tile_band          = tile_band_reg;
  assign m_tile_x             = tile_x_reg;
  assign m_tile_last_of_eye   = tile_last_of_eye_reg;
  assign m_tile_last_of_band  = tile_last_of_band_reg;
  assign m_tile_pose          = band_pose_reg;
  assign band_done_valid      = done_valid_reg;
  assign band_done_band       = done_band_reg;
  assign band_done_status     = done_status_reg;
  assign pipeline_idle        = pipeline_idle_reg;
  assign frame_armed          = armed_reg;
  assign ev_band_latched      = band_latched_reg;
  assign ev_latched_timestamp = latched_timestamp_reg;
  assign ev_stale             = stale_reg;
  assign ev_overrun           = overrun_reg;
  assign ev_bands_dropped     = bands_dropped_reg;

endmodule
