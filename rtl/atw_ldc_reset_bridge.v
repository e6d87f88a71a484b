// Pairs the clk and display_clk resets so that both ends of every crossing reset together.
module atw_ldc_reset_bridge #(
    parameter SYNC_STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    input  wire display_clk,
    input  wire display_rst_n,
    output wire clk_pair_rst_n,
    output wire clk_pair_clear,
    output wire display_pair_rst_n,
    output wire display_pair_clear,
    output wire display_reset_active
);

  // CLK SIDE
  reg  clk_owed_reg;  // a handshake must end before the clk side leaves reset
  reg  clk_request_reg;  // rst_n passed to the display side
  reg  clk_returning_reg;  // request dropped, acknowledge not yet fallen
  wire clk_request_ack;  // clk_request_seen back in clk
  wire display_request_seen;  // display_request_reg in clk

  // DISPLAY SIDE
  reg  display_owed_reg;
  reg  display_request_reg;  // display_rst_n passed to the clk side
  reg  display_returning_reg;
  wire display_request_ack;  // display_request_seen back in display_clk
  wire clk_request_seen;  // clk_request_reg in display_clk

  // HANDSHAKES
  // A request rises only while its acknowledge is low and stays up until the
  // acknowledge is back and the reset is over. A reset that finds the
  // acknowledge still high, from the last handshake or a stale one, leaves a
  // handshake owed, which starts as soon as the acknowledge falls. Only an
  // acknowledge of this side's own request holds it in reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      clk_owed_reg      <= 1'b1;
      clk_request_reg   <= clk_request_reg || !clk_request_ack;
      clk_returning_reg <= clk_returning_reg && clk_request_ack;
    end else begin
      clk_owed_reg      <= clk_owed_reg && !(clk_request_reg && clk_request_ack);
      clk_request_reg   <= !clk_request_ack && (clk_request_reg || clk_owed_reg);
      clk_returning_reg <= (clk_request_reg || clk_returning_reg) && clk_request_ack;
    end
  end

  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      display_owed_reg      <= 1'b1;
      display_request_reg   <= display_request_reg || !display_request_ack;
      display_returning_reg <= display_returning_reg && display_request_ack;
    end else begin
      display_owed_reg <= display_owed_reg && !(display_request_reg && display_request_ack);
      display_request_reg <= !display_request_ack && (display_request_reg || display_owed_reg);
      display_returning_reg <= (display_request_reg || display_returning_reg) &&
          display_request_ack;
    end
  end

  // CROSSINGS
  // A request chain clears in the receiving side's own reset, which settles
  // the loop at power-up. The acknowledge chains keep their value through
  // reset, because the request logic reads them then. A request seen again
  // after such a clear is stale, and the sender ignores its acknowledge.
  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_clk_request_sync (
      .clk     (display_clk),
      .rst_n   (display_rst_n),
      .data_in (clk_request_reg),
      .data_out(clk_request_seen)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_clk_request_ack_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .data_in (clk_request_seen),
      .data_out(clk_request_ack)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_display_request_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (display_request_reg),
      .data_out(display_request_seen)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_display_request_ack_sync (
      .clk     (display_clk),
      .rst_n   (1'b1),
      .data_in (display_request_seen),
      .data_out(display_request_ack)
  );

  // OUTPUTS
  // An end in reset keeps what it sends across until the far end's synchronizers are held in
  // reset too, which is the case once its own request is acknowledged or while it sees the other
  // side's request. Only then may it clear them, so the far end never samples the jump to zero.
  assign clk_pair_rst_n = rst_n && !clk_owed_reg && !clk_request_reg && !clk_returning_reg &&
      !display_request_seen;
  assign display_pair_rst_n = display_rst_n && !display_owed_reg && !display_request_reg &&
      !display_returning_reg && !clk_request_seen;
  assign clk_pair_clear = (clk_request_reg && clk_request_ack) || display_request_seen;
  assign display_pair_clear = (display_request_reg && display_request_ack) || clk_request_seen;
  assign display_reset_active = display_request_seen;

endmodule
