// Bound checker for the vsync toggle crossing in both clock domains.
module atw_ldc_vsync_sync_chk #(
    parameter int SYNC_STAGES = 2
) (
    input logic display_clk,
    input logic display_rst_n,
    input logic display_clear,
    input logic display_vsync,
    input logic clk,
    input logic rst_n,
    input logic vsync_pulse,
    input logic toggle_reg
);

  localparam int MAX_LATENCY = SYNC_STAGES + 1;  // clk samples after the first that saw the toggle
  localparam int AGE_LIMIT = MAX_LATENCY + 2;

  // DISPLAY SIDE
  // Copies of the last display_clk sample
  logic display_rst_n_reg;
  logic toggle_prev_reg;
  logic vsync_prev_reg;

  always_ff @(posedge display_clk) begin
    display_rst_n_reg <= display_rst_n;
    toggle_prev_reg   <= toggle_reg;
    vsync_prev_reg    <= display_vsync;
  end

  a_toggle_on_vsync_only :
  assert property (@(posedge display_clk) disable iff (!display_rst_n) display_rst_n_reg &&
      toggle_reg != toggle_prev_reg |-> vsync_prev_reg)
  else $error("atw_ldc_vsync_sync: toggle moved without a vsync");

  a_toggle_kept_in_reset :
  assert property (@(posedge display_clk) !display_rst_n && !display_clear |=> $stable(toggle_reg))
  else $error("atw_ldc_vsync_sync: toggle moved in reset before the clear");

  a_toggle_cleared :
  assert property (@(posedge display_clk) !display_rst_n && display_clear |=> !toggle_reg)
  else $error("atw_ldc_vsync_sync: toggle not cleared in reset");

  // TOGGLE CLEARS
  // The toggle may fall in reset only when the first clk edge after the fall finds the clk side
  // in reset, whose chain then drops what it held, or the clk side would take the fall for a
  // vsync. Each domain numbers its edges. A fall is found one display edge late from the last
  // copy and remembered by the number of its edge, and a fall at the last display edge is found
  // from the copy alone.
  /* verilator lint_off PROCASSINIT */
  int unsigned display_edges_reg = 0;
  int unsigned display_edges_seen_reg = 0;  // display edges before the last clk edge
  int unsigned toggle_clear_edge_reg = 0;
  /* verilator lint_on PROCASSINIT */
  logic toggle_clear_last;  // at the last display edge

  assign toggle_clear_last = !display_rst_n_reg && toggle_reg != toggle_prev_reg;

  always_ff @(posedge display_clk) begin
    display_edges_reg <= display_edges_reg + 1;
    if (toggle_clear_last) begin
      toggle_clear_edge_reg <= display_edges_reg;
    end
  end

  always_ff @(posedge clk) begin
    display_edges_seen_reg <= display_edges_reg;
  end

  a_toggle_clear_unseen :
  assert property (@(posedge clk) rst_n |-> toggle_clear_edge_reg <= display_edges_seen_reg &&
      !(toggle_clear_last && display_edges_reg > display_edges_seen_reg))
  else $error("atw_ldc_vsync_sync: clk side out of reset at the first edge after a toggle clear");

  // CLK SIDE
  a_no_pulse_after_reset :
  assert property (@(posedge clk) !rst_n |=> !vsync_pulse)
  else $error("atw_ldc_vsync_sync: vsync_pulse right after reset");

  a_pulse_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) vsync_pulse |=> !vsync_pulse)
  else $error("atw_ldc_vsync_sync: vsync_pulse longer than one cycle");

  // VSYNC TAKEN SINCE RESET
  // A toggle move out of reset, which only a vsync makes. The move of the last display edge
  // counts at once, because a clk edge may fall before the next display edge.
  logic toggle_moved;
  logic vsync_taken_reg;
  logic vsync_taken;

  assign toggle_moved = toggle_reg != toggle_prev_reg && display_rst_n_reg;
  assign vsync_taken  = vsync_taken_reg || toggle_moved;

  always_ff @(posedge display_clk) begin
    if (!display_rst_n) begin
      vsync_taken_reg <= 1'b0;
    end else if (toggle_moved) begin
      vsync_taken_reg <= 1'b1;
    end
  end

  // CROSSING EVENTS
  // The display flops are sampled on clk edges here. A crossing event is a
  // toggle change seen out of reset. The clk side's last toggle reads 0 in
  // reset, so a toggle already high at the release is an event too. Every
  // pulse must follow an event within the latency, at most one pulse per
  // event, and every event must give its pulse.
  logic toggle_seen_reg;
  logic clk_rst_n_reg;
  logic event_now;
  int unsigned event_age;
  int unsigned pulses_since_event;

  assign event_now = toggle_reg != toggle_seen_reg;

  always_ff @(posedge clk) begin
    toggle_seen_reg <= rst_n ? toggle_reg : 1'b0;
    clk_rst_n_reg   <= rst_n;
    if (!rst_n) begin
      event_age          <= AGE_LIMIT;
      pulses_since_event <= 0;
    end else if (event_now) begin
      event_age          <= 0;
      pulses_since_event <= 0;
    end else begin
      if (event_age < AGE_LIMIT) begin
        event_age <= event_age + 1;
      end
      if (vsync_pulse) begin
        pulses_since_event <= pulses_since_event + 1;
      end
    end
  end

  // Both ends reset together, so a toggle high when the clk side leaves reset
  // comes from a vsync that the display side took after its own reset.
  a_toggle_clear_at_release :
  assert property (@(posedge clk) rst_n && !clk_rst_n_reg |-> !toggle_reg || vsync_taken)
  else $error("atw_ldc_vsync_sync: stale toggle when the clk side left reset");

  a_pulse_follows_event :
  assert property (@(posedge clk) disable iff (!rst_n) vsync_pulse |-> event_age <= MAX_LATENCY)
  else $error("atw_ldc_vsync_sync: vsync_pulse without a display vsync");

  a_one_pulse_per_event :
  assert property (@(posedge clk) disable iff (!rst_n) vsync_pulse |-> pulses_since_event == 0)
  else $error("atw_ldc_vsync_sync: two pulses for one display vsync");

  a_event_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) event_age == MAX_LATENCY + 1 |->
      pulses_since_event == 1)
  else $error("atw_ldc_vsync_sync: display vsync lost");

  // COVERAGE
  c_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) vsync_pulse);

  c_vsync_while_clk_in_reset :
  cover property (@(posedge display_clk) disable iff (!display_rst_n) display_vsync && !rst_n);

endmodule

bind atw_ldc_vsync_sync atw_ldc_vsync_sync_chk #(
    .SYNC_STAGES(SYNC_STAGES)
) u_atw_ldc_vsync_sync_chk (
    .display_clk  (display_clk),
    .display_rst_n(display_rst_n),
    .display_clear(display_clear),
    .display_vsync(display_vsync),
    .clk          (clk),
    .rst_n        (rst_n),
    .vsync_pulse  (vsync_pulse),
    .toggle_reg   (toggle_reg)
);
