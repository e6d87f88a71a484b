// Toggle crossing that turns each display_vsync into one vsync_pulse in clk.
module atw_ldc_vsync_sync #(
    parameter SYNC_STAGES = 2
) (
    input  wire display_clk,
    input  wire display_rst_n,
    input  wire display_vsync,
    input  wire clk,
    input  wire rst_n,
    output wire vsync_pulse
);

  // DISPLAY DOMAIN
  reg running_reg;  // display side out of reset
  reg toggle_reg;

  // The running bit falls in the first reset cycle and the toggle clears only
  // in the second, so the clk side never sees the toggle move while running
  // still reads high. A vsync in the first cycle after reset is ignored for
  // the same reason.
  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      running_reg <= 1'b0;
      if (!running_reg) begin
        toggle_reg <= 1'b0;
      end
    end else begin
      running_reg <= 1'b1;
      if (running_reg && display_vsync) begin
        toggle_reg <= !toggle_reg;
      end
    end
  end

  // CLK DOMAIN
  wire toggle_sync;
  wire running_sync;
  reg  toggle_last_reg;
  reg  vsync_pulse_reg;

  wire toggled = toggle_sync != toggle_last_reg;

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_toggle_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (toggle_reg),
      .data_out(toggle_sync)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_running_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (running_reg),
      .data_out(running_sync)
  );

  // The chains restart from zero after reset. The reset bridge never lets
  // this side leave reset before the display side has cleared its toggle, so
  // a toggle seen high after reset is a vsync taken since, and it is passed on.
  always @(posedge clk) begin
    if (!rst_n) begin
      toggle_last_reg <= 1'b0;
      vsync_pulse_reg <= 1'b0;
    end else begin
      toggle_last_reg <= toggle_sync;
      vsync_pulse_reg <= running_sync && toggled;
    end
  end

  // OUTPUTS
  assign vsync_pulse = vsync_pulse_reg;

endmodule
