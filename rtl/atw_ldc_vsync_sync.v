// Toggle crossing that turns each display_vsync into one vsync_pulse in clk.
module atw_ldc_vsync_sync #(
    parameter SYNC_STAGES = 2
) (
    input  wire display_clk,
    input  wire display_rst_n,
    input  wire display_clear,
    input  wire display_vsync,
    input  wire clk,
    input  wire rst_n,
    output wire vsync_pulse
);

  // DISPLAY DOMAIN
  reg toggle_reg;

  // In reset the toggle keeps its value and takes no vsync. It clears under display_clear, which
  // comes only while the clk side's synchronizer is held in reset, so the fall is never taken
  // for a vsync.
  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      if (display_clear) begin
        toggle_reg <= 1'b0;
      end
    end else if (display_vsync) begin
      toggle_reg <= !toggle_reg;
    end
  end

  // CLK DOMAIN
  wire toggle_sync;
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

  // The chain restarts from zero after reset. The display side clears its toggle before either
  // end leaves reset, so a toggle seen high afterwards is a vsync taken since, and it is passed on.
  always @(posedge clk) begin
    if (!rst_n) begin
      toggle_last_reg <= 1'b0;
      vsync_pulse_reg <= 1'b0;
    end else begin
      toggle_last_reg <= toggle_sync;
      vsync_pulse_reg <= toggled;
    end
  end

  // OUTPUTS
  assign vsync_pulse = vsync_pulse_reg;

endmodule
