// Pose stream receiver holding the newest complete pose and its age.
`include "atw_defines.vh"

module atw_sched_pose (
    input wire clk,
    input wire rst_n,

    // Pose stream
    input  wire         s_axis_pose_tvalid,
    output wire         s_axis_pose_tready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] s_axis_pose_tdata,   // reserved bits are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         s_axis_pose_tlast,

    // Newest pose
    output wire                   pose_valid,
    output wire [`ATW_POSE_W-1:0] pose,
    output wire [           31:0] pose_timestamp,
    output wire [           31:0] pose_age,

    // Events
    output wire ev_pose_accepted,
    output wire ev_pose_dropped
);

  localparam POSE_W = `ATW_POSE_W;
  localparam AGE_W = 32;
  localparam STAMP_W = 32;

  // Quaternion (32767, 0, 0, 0) and zero translation
  localparam [POSE_W-1:0] IDENTITY_POSE = {{(POSE_W - 16) {1'b0}}, 16'h7FFF};

  localparam [1:0] RX_FIRST = 2'd0;
  localparam [1:0] RX_SECOND = 2'd1;
  localparam [1:0] RX_DISCARD = 2'd2;

  reg [1:0] rx_state_reg;
  reg [1:0] rx_state_next;
  reg [POSE_W-1:0] first_beat_reg;  // beat 0 of the packet in progress
  reg pose_valid_reg;
  reg [POSE_W-1:0] pose_reg;
  reg [STAMP_W-1:0] timestamp_reg;
  reg [AGE_W-1:0] age_reg;
  reg accepted_reg;
  reg dropped_reg;

  wire beat = s_axis_pose_tvalid;
  reg complete;
  reg drop;

  // FRAMING
  // A packet that ends early ends on its own TLAST beat, so only a missing
  // TLAST sends the receiver into discard.
  always @(*) begin
    rx_state_next = rx_state_reg;
    complete      = 1'b0;
    drop          = 1'b0;
    if (beat) begin
      case (rx_state_reg)
        RX_FIRST: begin
          if (s_axis_pose_tlast) begin
            drop = 1'b1;
          end else begin
            rx_state_next = RX_SECOND;
          end
        end
        RX_SECOND: begin
          if (s_axis_pose_tlast) begin
            complete      = 1'b1;
            rx_state_next = RX_FIRST;
          end else begin
            drop          = 1'b1;
            rx_state_next = RX_DISCARD;
          end
        end
        default: begin
          if (s_axis_pose_tlast) begin
            rx_state_next = RX_FIRST;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_state_reg   <= RX_FIRST;
      pose_valid_reg <= 1'b0;
      pose_reg       <= IDENTITY_POSE;
      timestamp_reg  <= {STAMP_W{1'b0}};
      age_reg        <= {AGE_W{1'b0}};
      accepted_reg   <= 1'b0;
      dropped_reg    <= 1'b0;
    end else begin
      rx_state_reg <= rx_state_next;
      accepted_reg <= complete;
      dropped_reg  <= drop;
      if (complete) begin
        pose_valid_reg <= 1'b1;
        pose_reg       <= first_beat_reg;
        timestamp_reg  <= s_axis_pose_tdata[STAMP_W-1:0];
        age_reg        <= {AGE_W{1'b0}};
      end else if (age_reg != {AGE_W{1'b1}}) begin
        age_reg <= age_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat && (rx_state_reg == RX_FIRST)) begin
      first_beat_reg <= s_axis_pose_tdata[POSE_W-1:0];
    end
  end

  // OUTPUTS
  // The receiver never holds a beat back, so it is ready exactly when out of
  // reset. Taking the reset itself makes it low from the first reset cycle and
  // high from the first cycle after it.
  assign s_axis_pose_tready = rst_n;
  assign pose_valid         = pose_valid_reg;
  assign pose               = pose_reg;
  assign pose_timestamp     = timestamp_reg;
  assign pose_age           = age_reg;
  assign ev_pose_accepted   = accepted_reg;
  assign ev_pose_dropped    = dropped_reg;

endmodule
