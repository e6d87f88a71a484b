// Cover points of the read master: reads at their limit and interleaved read data.
module atw_fetch_cover_chk #(
    parameter int MAX_READ_BURSTS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic                             m_axi_rlast,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready
);

  localparam int ID_W = $clog2(MAX_READ_BURSTS) + 1;
  localparam int COUNT_W = $clog2(MAX_READ_BURSTS + 1) + 1;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_done = r_fire && m_axi_rlast;

  // READS IN FLIGHT
  // Counted from the AR handshake to the last R beat, as the slave sees them.
  logic [COUNT_W-1:0] in_flight_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + COUNT_W'(ar_fire) - COUNT_W'(r_done);
    end
  end

  // OPEN BURST
  logic            open_reg;
  logic [ID_W-1:0] open_id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (r_fire) begin
      open_reg <= !m_axi_rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      open_id_reg <= m_axi_rid;
    end
  end

  // COVER POINTS
  // reads at the limit
  c_read_bursts_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) int'(in_flight_reg) == MAX_READ_BURSTS);

  // interleaved read data
  c_read_data_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && open_reg && m_axi_rid != open_id_reg);

endmodule

bind atw_fetch atw_fetch_cover_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_fetch_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
