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
  reg                    clk_owed_reg;  // a handshake must end before the clk side leaves reset
  reg                    clk_request_reg;  // rst_n passed to the display side
  reg                    clk_returning_reg;  // request dropped, acknowledge not yet fallen
  reg                    clk_settled_reg;  // rst_n high at the last clk edge
  reg  [SYNC_STAGES-1:0] clk_done_history_reg;  // clk_request_done at the last clk edges
  reg  [SYNC_STAGES-2:0] clk_reset_history_reg;  // rst_n low at the last clk edges
  reg                    clk_clear_window_reg;  // display request chain cleared lately
  wire [SYNC_STAGES-1:0] clk_reset_history_next;
  wire                   clk_request_next;
  wire                   clk_request_done;
  wire                   clk_request_gone;
  wire                   clk_request_ack;  // clk_request_seen back in clk
  wire                   clk_ack_sync_rst_n;
  wire                   display_request_seen;  // display_request_reg in clk
  wire                   display_clearing_seen;  // clk request chain cleared, seen in clk
  wire                   display_clear_window_seen;

  // DISPLAY SIDE
  reg                    display_owed_reg;
  reg                    display_request_reg;  // display_rst_n passed to the clk side
  reg                    display_returning_reg;
  reg                    display_settled_reg;
  reg  [SYNC_STAGES-1:0] display_done_history_reg;
  reg  [SYNC_STAGES-2:0] display_reset_history_reg;
  reg                    display_clear_window_reg;
  wire [SYNC_STAGES-1:0] display_reset_history_next;
  wire                   display_request_next;
  wire                   display_request_done;
  wire                   display_request_gone;
  wire                   display_request_ack;  // display_request_seen back in display_clk
  wire                   display_ack_sync_rst_n;
  wire                   clk_request_seen;  // clk_request_reg in display_clk
  wire                   clk_clearing_seen;
  wire                   clk_clear_window_seen;

  // HANDSHAKES
  // A request rises only while its acknowledge is low and stays up until the acknowledge is back,
  // the reset is over and the side has had one edge out of reset. A low acknowledge ends the
  // return only if the chain it comes from was not cleared within the synchronizer's depth, since
  // such a low is not the answer to the fall, or if that chain was seen cleared in a sample taken
  // after the fall, which leaves nothing sent before it. The second case ends a return while the
  // other side is held in reset, so both sides settle from any power-up state under both resets.
  assign clk_request_done = clk_request_reg && clk_request_ack && clk_settled_reg;
  assign clk_request_gone = !clk_request_ack &&
      (!display_clear_window_seen || (display_clearing_seen && !(|clk_done_history_reg)));
  assign clk_request_next = rst_n ? !clk_request_done &&
      (clk_request_reg || (clk_owed_reg && !clk_returning_reg && !clk_request_ack)) :
      clk_request_reg || (!clk_returning_reg && !clk_request_ack);

  always @(posedge clk) begin
    if (!rst_n) begin
      clk_owed_reg      <= 1'b1;
      clk_settled_reg   <= 1'b0;
      clk_request_reg   <= clk_request_next;
      clk_returning_reg <= clk_returning_reg && !clk_request_gone;
    end else begin
      clk_owed_reg      <= clk_owed_reg && !clk_request_done;
      clk_settled_reg   <= 1'b1;
      clk_request_reg   <= clk_request_next;
      clk_returning_reg <= clk_request_done || (clk_returning_reg && !clk_request_gone);
    end
  end

  assign display_request_done = display_request_reg && display_request_ack && display_settled_reg;
  assign display_request_gone = !display_request_ack &&
      (!clk_clear_window_seen || (clk_clearing_seen && !(|display_done_history_reg)));
  assign display_request_next = display_rst_n ? !display_request_done &&
      (display_request_reg ||
       (display_owed_reg && !display_returning_reg && !display_request_ack)) :
      display_request_reg || (!display_returning_reg && !display_request_ack);

  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      display_owed_reg      <= 1'b1;
      display_settled_reg   <= 1'b0;
      display_request_reg   <= display_request_next;
      display_returning_reg <= display_returning_reg && !display_request_gone;
    end else begin
      display_owed_reg <= display_owed_reg && !display_request_done;
      display_settled_reg <= 1'b1;
      display_request_reg <= display_request_next;
      display_returning_reg <= display_request_done ||
          (display_returning_reg && !display_request_gone);
    end
  end

  // CLEAR HISTORY
  // Whether a side's reset cleared the other side's request chain at its last edge, and at any of
  // its last SYNC_STAGES edges, crosses back beside that chain. These registers and their
  // synchronizers have no reset and settle from their inputs within SYNC_STAGES edges.
  assign clk_reset_history_next = {clk_reset_history_reg, !rst_n};
  assign display_reset_history_next = {display_reset_history_reg, !display_rst_n};

  always @(posedge clk) begin
    clk_done_history_reg  <= {clk_done_history_reg[SYNC_STAGES-2:0], clk_request_done};
    clk_reset_history_reg <= clk_reset_history_next[SYNC_STAGES-2:0];
    clk_clear_window_reg  <= |clk_reset_history_next;
  end

  always @(posedge display_clk) begin
    display_done_history_reg  <= {display_done_history_reg[SYNC_STAGES-2:0], display_request_done};
    display_reset_history_reg <= display_reset_history_next[SYNC_STAGES-2:0];
    display_clear_window_reg  <= |display_reset_history_next;
  end

  // CROSSINGS
  // An acknowledge chain is cleared at the edge its request rises and while the request is up in
  // reset, so a high left in it from an earlier handshake or from power-up is never taken as the
  // answer. A request chain is cleared while the receiving side is in reset.
  assign clk_ack_sync_rst_n = (rst_n || !clk_request_reg) && (clk_request_reg || !clk_request_next);
  assign display_ack_sync_rst_n = (display_rst_n || !display_request_reg) &&
      (display_request_reg || !display_request_next);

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
      .rst_n   (clk_ack_sync_rst_n),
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
      .rst_n   (display_ack_sync_rst_n),
      .data_in (display_request_seen),
      .data_out(display_request_ack)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_clk_clearing_sync (
      .clk     (display_clk),
      .rst_n   (1'b1),
      .data_in (clk_reset_history_reg[0]),
      .data_out(clk_clearing_seen)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_clk_clear_window_sync (
      .clk     (display_clk),
      .rst_n   (1'b1),
      .data_in (clk_clear_window_reg),
      .data_out(clk_clear_window_seen)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_display_clearing_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .data_in (display_reset_history_reg[0]),
      .data_out(display_clearing_seen)
  );

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_display_clear_window_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .data_in (display_clear_window_reg),
      .data_out(display_clear_window_seen)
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
