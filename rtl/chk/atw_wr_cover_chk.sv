// Cover points of the write master: both tile buffers waiting on W and bands overlapping on B.
`include "atw_defines.vh"

module atw_wr_cover_chk #(
    parameter int DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [            1:0] buffer_busy,
    input logic                   aw_fire,
    input logic [`ATW_BAND_W-1:0] aw_band,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready
);

  localparam int POINTER_W = $clog2(DEPTH);

  wire                    b_fire = m_axi_bvalid && m_axi_bready;

  // BANDS OF THE BURSTS AWAITING B
  // Responses come back in AW order, so the band of each B is the head of this queue.
  logic [`ATW_BAND_W-1:0] band_reg                              [DEPTH];
  logic [  POINTER_W-1:0] head_reg;
  logic [  POINTER_W-1:0] tail_reg;
  logic [    POINTER_W:0] count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= '0;
      tail_reg  <= '0;
      count_reg <= '0;
    end else begin
      if (aw_fire) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (b_fire) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + (POINTER_W + 1)'(aw_fire) - (POINTER_W + 1)'(b_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      band_reg[tail_reg] <= aw_band;
    end
  end

  // The B closes its band while the next queued burst already belongs to a later band.
  wire [POINTER_W-1:0] next_index = head_reg + 1'b1;
  wire band_closed_behind_next = b_fire && count_reg >= 2
      && band_reg[head_reg] != band_reg[next_index];

  // COVER POINTS
  // both buffers full
  c_tile_buffers_full_w_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      buffer_busy == 2'b11 && m_axi_wvalid && !m_axi_wready);

  // band overlap on B
  c_last_b_after_next_aw :
  cover property (@(posedge clk) disable iff (!rst_n) band_closed_behind_next);

endmodule

bind atw_wr atw_wr_cover_chk u_atw_wr_cover_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .buffer_busy (u_assemble.busy_reg),
    .aw_fire     (m_axi_awvalid && m_axi_awready),
    .aw_band     (u_axi.aw_band_reg),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);
