// Brings the display line and vsync from the display clock into the engine clock.
module atw_display_sync #(
    parameter SYNC_STAGES = 2
) (
    input  wire        display_clk,
    input  wire        display_rst_n,
    input  wire        display_vsync,
    input  wire [11:0] display_line,
    input  wire        clk,
    input  wire        rst_n,
    output wire        line_vsync,
    output wire [11:0] line_number
);

  localparam LINE_W = 12;

  // DISPLAY SIDE STATE
  reg req_reg;
  reg req_next;
  reg pending_reg;  // an event waits behind the handshake
  reg pending_next;
  reg pending_vsync_reg;
  reg pending_vsync_next;
  reg last_valid_reg;
  reg [LINE_W-1:0] last_line_reg;

  // Bundled data, read by the engine side while the request is up
  reg hold_vsync_reg;
  reg [LINE_W-1:0] hold_line_reg;

  wire ack_sync;

  // Engine side
  reg ack_reg;
  reg line_vsync_reg;
  reg [LINE_W-1:0] line_number_reg;

  wire req_sync;

  // DISPLAY DOMAIN
  wire line_event = display_vsync || !last_valid_reg || (display_line != last_line_reg);
  wire handshake_idle = !req_reg && !ack_sync;
  wire start = handshake_idle && (line_event || pending_reg);
  wire accept = req_sync && !ack_reg;

  always @(*) begin
    req_next           = req_reg;
    pending_next       = pending_reg;
    pending_vsync_next = pending_vsync_reg;

    if (start) begin
      req_next           = 1'b1;
      pending_next       = 1'b0;
      pending_vsync_next = 1'b0;
    end else begin
      if (req_reg && ack_sync) begin
        req_next = 1'b0;
      end
      if (line_event) begin
        pending_next       = 1'b1;
        pending_vsync_next = pending_vsync_reg || display_vsync;
      end
    end
  end

  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      req_reg           <= 1'b0;
      pending_reg       <= 1'b0;
      pending_vsync_reg <= 1'b0;
      last_valid_reg    <= 1'b0;
    end else begin
      req_reg           <= req_next;
      pending_reg       <= pending_next;
      pending_vsync_reg <= pending_vsync_next;
      last_valid_reg    <= 1'b1;
    end
  end

  always @(posedge display_clk) begin
    last_line_reg <= display_line;
  end

  // The holding register keeps its value through display_rst_n, because the
  // engine side may still take a request that was up when the reset came.
  always @(posedge display_clk) begin
    if (display_rst_n && start) begin
      hold_vsync_reg <= display_vsync || pending_vsync_reg;
      hold_line_reg  <= display_line;
    end
  end

  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_ack_sync (
      .clk     (display_clk),
      .rst_n   (display_rst_n),
      .data_in (ack_reg),
      .data_out(ack_sync)
  );

  // ENGINE DOMAIN
  atw_sync #(
      .STAGES(SYNC_STAGES)
  ) u_req_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .data_in (req_reg),
      .data_out(req_sync)
  );

  // Only these two registers read the display domain's holding register.
  // Constraints limit that path to one clk period.
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg         <= 1'b0;
      line_vsync_reg  <= 1'b0;
      line_number_reg <= {LINE_W{1'b0}};
    end else begin
      ack_reg        <= req_sync;
      line_vsync_reg <= accept && hold_vsync_reg;
      if (accept) begin
        line_number_reg <= hold_line_reg;
      end
    end
  end

  // OUTPUTS
  assign line_vsync  = line_vsync_reg;
  assign line_number = line_number_reg;

endmodule
