// Cover points of the lens corrector's control: commits at vsync, cuts and requests by state.
module atw_ldc_control_cover_chk #(
    parameter int MAX_READ_BURSTS = 32
) (
    input logic clk,
    input logic rst_n,

    // Registers and sequencer
    input logic       vsync_pulse,
    input logic       set_due,
    input logic       commit_accept,
    input logic       commit_reject,
    input logic       ctrl_write,
    input logic [2:0] ctrl_bits,
    input logic       abort_request,
    input logic       soft_reset_request,
    input logic       ev_frame_cut,
    input logic [2:0] sequencer_state,

    // AXI read
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready
);

  localparam int COUNT_W = $clog2(MAX_READ_BURSTS + 1) + 1;

  // CTRL FIELDS
  localparam int CTRL_ABORT = 1;
  localparam int CTRL_SOFT_RESET = 2;

  // SEQUENCER STATES
  // The encoding of the frame sequencer, which STATUS.STATE does not show in full.
  localparam logic [2:0] SEQUENCER_IDLE = 3'd0;
  localparam logic [2:0] SEQUENCER_APPLY = 3'd1;
  localparam logic [2:0] SEQUENCER_RUN = 3'd2;
  localparam logic [2:0] SEQUENCER_DRAIN = 3'd3;
  localparam logic [2:0] SEQUENCER_RESET = 3'd4;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  // Written together, the soft reset wins, so an abort write has the soft reset bit clear.
  wire abort_write = ctrl_write && ctrl_bits[CTRL_ABORT] && !ctrl_bits[CTRL_SOFT_RESET];
  wire soft_reset_write = ctrl_write && ctrl_bits[CTRL_SOFT_RESET];

  // READS IN FLIGHT
  // Counted at the ports, so that reads accepted before a drain are still seen.
  logic [COUNT_W-1:0] in_flight_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + COUNT_W'(ar_fire) - COUNT_W'(r_done);
    end
  end

  wire  all_reads = int'(in_flight_reg) == MAX_READ_BURSTS;

  // LAST CYCLE
  logic commit_accept_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_accept_reg <= 1'b0;
    end else begin
      commit_accept_reg <= commit_accept;
    end
  end

  // COVER POINTS
  // commit against vsync
  c_commit_in_vsync_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_accept && vsync_pulse);

  c_commit_before_vsync_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_accept_reg && vsync_pulse);

  c_vsync_with_set_due :
  cover property (@(posedge clk) disable iff (!rst_n) vsync_pulse && set_due);

  c_commit_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) commit_reject);

  // drains with every read in flight
  c_cut_with_all_reads :
  cover property (@(posedge clk) disable iff (!rst_n) ev_frame_cut && all_reads);

  c_abort_with_all_reads :
  cover property (@(posedge clk) disable iff (!rst_n) abort_request && all_reads);

  c_soft_reset_with_all_reads :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset_request && all_reads);

  // abort written in each sequencer state
  c_abort_in_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_write && sequencer_state == SEQUENCER_IDLE);

  c_abort_in_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_write && sequencer_state == SEQUENCER_APPLY);

  c_abort_in_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_write && sequencer_state == SEQUENCER_RUN);

  c_abort_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_write && sequencer_state == SEQUENCER_DRAIN);

  c_abort_in_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_write && sequencer_state == SEQUENCER_RESET);

  // soft reset written in each sequencer state
  c_soft_reset_in_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_reset_write && sequencer_state == SEQUENCER_IDLE);

  c_soft_reset_in_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_reset_write && sequencer_state == SEQUENCER_APPLY);

  c_soft_reset_in_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_reset_write && sequencer_state == SEQUENCER_RUN);

  c_soft_reset_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_reset_write && sequencer_state == SEQUENCER_DRAIN);

  c_soft_reset_in_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_reset_write && sequencer_state == SEQUENCER_RESET);

endmodule

bind atw_ldc_top atw_ldc_control_cover_chk #(
    .MAX_READ_BURSTS(MAX_READ_BURSTS)
) u_atw_ldc_control_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .vsync_pulse       (vsync_pulse),
    .set_due           (set_due),
    .commit_accept     (u_regs.commit_accept),
    .commit_reject     (u_regs.commit_reject),
    .ctrl_write        (u_regs.ctrl_write),
    .ctrl_bits         (u_regs.write_bits[2:0]),
    .abort_request     (abort_request),
    .soft_reset_request(soft_reset_request),
    .ev_frame_cut      (ev_frame_cut),
    .sequencer_state   (u_frame.seq_reg),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready)
);
