// Output FIFO into display_clk and the video stream master.
`include "atw_ldc_defines.vh"

module atw_ldc_out #(
    parameter DEPTH       = 64,  // FIFO entries, a power of two
    parameter SYNC_STAGES = 2
) (
    input  wire                      clk,
    input  wire                      fifo_rst_n,
    input  wire                      fifo_clear,
    input  wire                      flush,
    input  wire                      pixel_valid,
    output wire                      pixel_ready,
    input  wire [`ATW_LDC_RGB_W-1:0] pixel_data,
    input  wire                      pixel_sof,
    input  wire                      pixel_eol,
    input  wire                      pixel_eof,
    output wire                      out_frame_end,
    input  wire                      display_clk,
    input  wire                      display_rst_n,
    input  wire                      display_fifo_rst_n,
    input  wire                      display_fifo_clear,
    input  wire                      display_vsync,
    output wire                      m_axis_video_tvalid,
    input  wire                      m_axis_video_tready,
    output wire [`ATW_LDC_RGB_W-1:0] m_axis_video_tdata,
    output wire                      m_axis_video_tuser,
    output wire                      m_axis_video_tlast
);

  localparam RGB_W = `ATW_LDC_RGB_W;
  localparam ENTRY_W = RGB_W + 2;
  localparam ENTRY_SOF = RGB_W;
  localparam ENTRY_EOL = RGB_W + 1;

  // WRITE SIDE
  // Pixels go straight into the FIFO, so the write side never holds one.
  wire               write_ready;
  wire               write_valid = pixel_valid && !flush;
  wire               write_taken = write_valid && write_ready;
  wire [ENTRY_W-1:0] write_entry = {pixel_eol, pixel_sof, pixel_data};
  reg                frame_end_reg;

  always @(posedge clk) begin
    if (!fifo_rst_n) begin
      frame_end_reg <= 1'b0;
    end else begin
      frame_end_reg <= write_taken && pixel_eof;
    end
  end

  // CROSSING
  wire               head_valid;
  wire               head_ready;
  wire [ENTRY_W-1:0] head_entry;

  atw_ldc_async_fifo #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .write_clk  (clk),
      .write_rst_n(fifo_rst_n),
      .write_clear(fifo_clear),
      .s_valid    (write_valid),
      .s_ready    (write_ready),
      .s_data     (write_entry),
      .read_clk   (display_clk),
      .read_rst_n (display_fifo_rst_n),
      .read_clear (display_fifo_clear),
      .m_valid    (head_valid),
      .m_ready    (head_ready),
      .m_data     (head_entry)
  );

  // READ SIDE
  reg              tvalid_reg;
  reg              tvalid_next;
  reg  [RGB_W-1:0] tdata_reg;
  reg              tuser_reg;
  reg              tlast_reg;
  reg              discard_reg;  // dropping entries until a start of frame

  wire             head_sof = head_entry[ENTRY_SOF];
  wire             discarding = discard_reg || display_vsync;
  wire             head_dropped = discarding && !head_sof;
  wire             output_free = !tvalid_reg || m_axis_video_tready;
  wire             head_load = head_valid && output_free && !head_dropped;

  assign head_ready = head_dropped || output_free;

  always @(*) begin
    tvalid_next = tvalid_reg;
    if (head_load) begin
      tvalid_next = 1'b1;
    end else if (m_axis_video_tready) begin
      tvalid_next = 1'b0;
    end
  end

  // The stream follows display_rst_n alone. A reset of the FIFO's read end that comes from rst_n
  // only stops new loads, and a beat already presented waits for TREADY, because the consumer
  // is not in reset.
  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      tvalid_reg  <= 1'b0;
      discard_reg <= 1'b0;
    end else begin
      tvalid_reg  <= tvalid_next;
      discard_reg <= discarding && !head_load;
    end
  end

  always @(posedge display_clk) begin
    if (head_load) begin
      tdata_reg <= head_entry[RGB_W-1:0];
    end
  end

  always @(posedge display_clk) begin
    if (!display_rst_n) begin
      tuser_reg <= 1'b0;
      tlast_reg <= 1'b0;
    end else if (head_load) begin
      tuser_reg <= head_sof;
      tlast_reg <= head_entry[ENTRY_EOL];
    end
  end

  // OUTPUTS
  // Under flush every pixel is taken and dropped, whatever the FIFO level.
  assign pixel_ready         = fifo_rst_n && (flush || write_ready);
  assign out_frame_end       = frame_end_reg;
  assign m_axis_video_tvalid = display_rst_n && tvalid_reg;
  assign m_axis_video_tdata  = tdata_reg;
  assign m_axis_video_tuser  = tuser_reg;
  assign m_axis_video_tlast  = tlast_reg;

endmodule
