// Cover points of band control: pose and commit timing against the latch and vsync, and abort.
module atw_control_cover_chk #(
    parameter int ABORT_READS = 32
) (
    input logic clk,
    input logic rst_n,

    input logic latch,
    input logic pose_complete,
    input logic line_vsync,
    input logic commit_accept,
    input logic abort_request,

    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready
);

  localparam int COUNT_W = 8;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // READS IN FLIGHT
  // Counted at the ports, so that reads accepted before a flush are still seen.
  logic [COUNT_W-1:0] in_flight_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + COUNT_W'(ar_fire) - COUNT_W'(r_done);
    end
  end

  // COVER POINTS
  // pose in the latch cycle
  c_pose_in_latch_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) latch && pose_complete);

  // commit in the vsync cycle
  c_commit_in_vsync_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_accept && line_vsync);

  // abort under load
  c_abort_with_32_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_request && int'(in_flight_reg) >= ABORT_READS);

endmodule

bind atw_top atw_control_cover_chk u_atw_control_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .latch        (u_sched.latch),
    .pose_complete(u_sched.u_pose.complete),
    .line_vsync   (line_vsync),
    .commit_accept(u_regs.commit_accept),
    .abort_request(u_regs.abort_request),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
