// Cover points of the lens corrector's read master: reads at their limit, read errors and cancels.
module atw_ldc_fetch_cover_chk #(
    parameter int MAX_READ_BURSTS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Mesh requests and fill cancels
    input logic mesh_req_valid,
    input logic mesh_req_ready,
    input logic cancel,
    input logic cancel_valid,
    input logic fill_complete,

    // AXI read
    input logic                             m_axi_arvalid,
    input logic                             m_axi_arready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic [                      1:0] m_axi_rresp,
    input logic                             m_axi_rlast,
    input logic                             m_axi_rvalid,
    input logic                             m_axi_rready
);

  localparam int ID_W = $clog2(MAX_READ_BURSTS) + 1;
  localparam int IDS = 1 << ID_W;  // every ID value, so the ID indexes without a check
  localparam int COUNT_W = $clog2(MAX_READ_BURSTS + 1) + 1;
  localparam logic [ID_W-1:0] MESH_ID = ID_W'(MAX_READ_BURSTS);
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_done = r_fire && m_axi_rlast;
  wire r_mesh = m_axi_rid == MESH_ID;
  wire r_error = m_axi_rresp == RESP_SLVERR || m_axi_rresp == RESP_DECERR;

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

  // BURST STATE PER ID
  // Whether a burst has taken a beat, and whether any of its beats failed.
  logic [IDS-1:0] started_reg;
  logic [IDS-1:0] failed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= '0;
      failed_reg  <= '0;
    end else if (r_fire) begin
      started_reg[m_axi_rid] <= !m_axi_rlast;
      failed_reg[m_axi_rid]  <= !m_axi_rlast && (failed_reg[m_axi_rid] || r_error);
    end
  end

  wire later_beat_first_error = r_fire && r_error && started_reg[m_axi_rid]
      && !failed_reg[m_axi_rid];

  // COVER POINTS
  // reads at the limit
  c_reads_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) int'(in_flight_reg) == MAX_READ_BURSTS);

  // interleaved read data
  c_read_data_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && open_reg && m_axi_rid != open_id_reg);

  // line read errors
  c_line_error_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && !r_mesh && m_axi_rresp == RESP_SLVERR);

  c_line_error_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && !r_mesh && m_axi_rresp == RESP_DECERR);

  c_line_error_on_later_beat :
  cover property (@(posedge clk) disable iff (!rst_n) later_beat_first_error && !r_mesh);

  // mesh read errors
  c_mesh_error_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && r_mesh && m_axi_rresp == RESP_SLVERR);

  c_mesh_error_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_fire && r_mesh && m_axi_rresp == RESP_DECERR);

  // drain
  c_fill_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) cancel);

  c_cancel_behind_fill_done :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_valid && fill_complete);

  c_mesh_request_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n) mesh_req_valid && mesh_req_ready && flush);

endmodule

bind atw_ldc_fetch atw_ldc_fetch_cover_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_ldc_fetch_cover_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .mesh_req_valid(mesh_req_valid),
    .mesh_req_ready(mesh_req_ready),
    .cancel        (cancel),
    .cancel_valid  (cancel_valid),
    .fill_complete (fill_complete),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready)
);
