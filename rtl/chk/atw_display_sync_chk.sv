// Bound checker for the display timing handshake in both clock domains.
module atw_display_sync_chk #(
    parameter int SYNC_STAGES = 2
) (
    input logic        display_clk,
    input logic        display_rst_n,
    input logic        display_vsync,
    input logic        clk,
    input logic        rst_n,
    input logic        req_reg,
    input logic        ack_sync,
    input logic        start,
    input logic        pending_reg,
    input logic        pending_vsync_reg,
    input logic        hold_vsync_reg,
    input logic [11:0] hold_line_reg,
    input logic        req_sync,
    input logic        ack_reg,
    input logic        accept,
    input logic        line_vsync,
    input logic [11:0] line_number
);

  localparam int unsigned MIN_RESET_CYCLES = SYNC_STAGES + 3;

  logic [12:0] hold_data;

  assign hold_data = {hold_vsync_reg, hold_line_reg};

  // DISPLAY SIDE HANDSHAKE
  a_display_idle_after_reset :
  assert property (@(posedge display_clk) !display_rst_n |=> !req_reg && !pending_reg)
  else $error("atw_display_sync: request or pending event after display reset");

  a_request_held_until_ack :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) req_reg && !ack_sync |=>
      req_reg)
  else $error("atw_display_sync: request dropped before the acknowledge");

  a_request_dropped_on_ack :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) req_reg && ack_sync |=>
      !req_reg)
  else $error("atw_display_sync: request kept after the acknowledge");

  a_no_request_before_ack_drops :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) !req_reg && ack_sync |=>
      !req_reg)
  else $error("atw_display_sync: request raised while the acknowledge is still up");

  a_hold_stable_in_handshake :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) (req_reg || ack_sync) |=>
      $stable(
      hold_data
  ))
  else $error("atw_display_sync: holding register changed during the handshake");

  a_vsync_kept_pending :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) display_vsync && !start |=>
      pending_reg && pending_vsync_reg)
  else $error("atw_display_sync: vsync behind a busy handshake was dropped");

  a_vsync_sent :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) start && (display_vsync ||
      pending_vsync_reg) |=> hold_vsync_reg)
  else $error("atw_display_sync: vsync event sent without its vsync bit");

  // ENGINE SIDE HANDSHAKE
  a_engine_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !ack_reg && !line_vsync && line_number == '0)
  else $error("atw_display_sync: engine outputs not cleared by reset");

  a_ack_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack_reg && req_sync |=> ack_reg)
  else $error("atw_display_sync: acknowledge dropped while the request is up");

  a_vsync_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) line_vsync |=> !line_vsync)
  else $error("atw_display_sync: line_vsync longer than one cycle");

  a_outputs_change_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> !line_vsync && $stable(
      line_number
  ))
  else $error("atw_display_sync: output changed without an accepted request");

  // CROSSING
  // The holding register is sampled on clk edges here, which stands in for the
  // one-period limit on its path into the engine side. A change in the clk
  // cycle before or after a capture would be a torn read on silicon.
  a_hold_settled_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> $stable(hold_data))
  else $error("atw_display_sync: holding register changed in the cycle before capture");

  a_hold_stable_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> $stable(hold_data))
  else $error("atw_display_sync: holding register changed in the cycle of capture");

  // RESET LENGTH
  // A reset of one domain alone must span MIN_RESET_CYCLES edges of the other
  // clock, so that the other side sees the handshake drop before it restarts.
  int unsigned display_reset_clk_edges;
  int unsigned engine_reset_display_edges;

  always_ff @(posedge clk) begin
    if (display_rst_n) begin
      display_reset_clk_edges <= 0;
    end else if (display_reset_clk_edges < MIN_RESET_CYCLES) begin
      display_reset_clk_edges <= display_reset_clk_edges + 1;
    end
  end

  always_ff @(posedge display_clk) begin
    if (rst_n) begin
      engine_reset_display_edges <= 0;
    end else if (engine_reset_display_edges < MIN_RESET_CYCLES) begin
      engine_reset_display_edges <= engine_reset_display_edges + 1;
    end
  end

  a_display_reset_long_enough :
  assert property (@(posedge clk) $rose(
      display_rst_n
  ) && rst_n |-> display_reset_clk_edges >= MIN_RESET_CYCLES)
  else
    $error(
        "atw_display_sync: display_rst_n alone was shorter than %0d clk cycles", MIN_RESET_CYCLES
    );

  a_engine_reset_long_enough :
  assert property (@(posedge display_clk) $rose(
      rst_n
  ) && display_rst_n |-> engine_reset_display_edges >= MIN_RESET_CYCLES)
  else
    $error(
        "atw_display_sync: rst_n alone was shorter than %0d display_clk cycles", MIN_RESET_CYCLES
    );

endmodule

bind atw_display_sync atw_display_sync_chk #(
    .SYNC_STAGES(SYNC_STAGES)
) u_atw_display_sync_chk (
    .display_clk      (display_clk),
    .display_rst_n    (display_rst_n),
    .display_vsync    (display_vsync),
    .clk              (clk),
    .rst_n            (rst_n),
    .req_reg          (req_reg),
    .ack_sync         (ack_sync),
    .start            (start),
    .pending_reg      (pending_reg),
    .pending_vsync_reg(pending_vsync_reg),
    .hold_vsync_reg   (hold_vsync_reg),
    .hold_line_reg    (hold_line_reg),
    .req_sync         (req_sync),
    .ack_reg          (ack_reg),
    .accept           (accept),
    .line_vsync       (line_vsync),
    .line_number      (line_number)
);
