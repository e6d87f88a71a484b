// Formal harness for ABORT_DONE against the corrector's reads, with the frame sequencer and fetch.
`include "atw_ldc_defines.vh"

module atw_ldc_abort_formal #(
    parameter int AXI_DATA_WIDTH  = 256,
    parameter int AXI_ADDR_WIDTH  = 32,
    parameter int MAX_READ_BURSTS = 8
) (
    input logic clk,

    // Sequencer inputs
    input logic                        vsync_pulse,
    input logic                        display_reset_active,
    input logic                        ctrl_enable,
    input logic                        abort_request,
    input logic                        soft_reset_request,
    input logic                        set_due,
    input logic [`ATW_LDC_COORD_W-1:0] cfg_out_width,
    input logic [`ATW_LDC_COORD_W-1:0] cfg_out_height,
    input logic                        scan_ready,
    input logic                        out_frame_end,

    // Idle reports of the units left out
    input logic mesh_idle,
    input logic cache_idle,
    input logic filter_idle,

    // Configuration, taken while fetch is idle
    input logic                             cfg_load,
    input logic [       AXI_ADDR_WIDTH-1:0] next_src_base,
    input logic [     `ATW_LDC_PITCH_W-1:0] next_src_pitch,
    input logic [     `ATW_LDC_COORD_W-1:0] next_src_width,
    input logic [     `ATW_LDC_COORD_W-1:0] next_src_height,
    input logic [       AXI_ADDR_WIDTH-1:0] next_mesh_base,
    input logic [     `ATW_LDC_PITCH_W-1:0] next_mesh_pitch,
    input logic [  `ATW_LDC_MESH_ROW_W-1:0] next_mesh_rows,
    input logic [`ATW_LDC_MESH_BURST_W-1:0] next_mesh_bursts,

    // Requests from the mesh unit and the cache
    input logic                               mesh_req_valid,
    input logic [    `ATW_LDC_MESH_ROW_W-1:0] mesh_req_row,
    input logic [  `ATW_LDC_MESH_BURST_W-1:0] mesh_req_burst,
    input logic                               fill_req_valid,
    input logic [$clog2(MAX_READ_BURSTS)-1:0] fill_req_id,
    input logic [    `ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    input logic [ `ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,

    // AXI read slave
    input logic                             m_axi_arready,
    input logic [$clog2(MAX_READ_BURSTS):0] m_axi_rid,
    input logic [       AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input logic [                      1:0] m_axi_rresp,
    input logic                             m_axi_rvalid,

    // Operands of the width lemma
    input logic [   `ATW_LDC_LINE_ROW_W-1:0] lemma_row,
    input logic [      `ATW_LDC_PITCH_W-1:0] lemma_pitch,
    input logic [`ATW_LDC_LINE_COLUMN_W-1:0] lemma_column
);

  // RESET
  // rst_n is asserted once, at power-up. Fetch also takes the sequencer's
  // soft reset, while the bus keeps its own state.
  logic rst_n = 1'b0;
  logic bus_rst_n;
  logic fetch_rst_n;
  logic unit_rst_n;
  logic flush;

  always @(posedge clk) rst_n <= 1'b1;

  assign bus_rst_n   = rst_n;
  assign fetch_rst_n = unit_rst_n;

  // FETCH IN ITS ENVIRONMENT
  `include "atw_ldc_fetch_model.svh"

  // FRAME SEQUENCER
  logic                        set_apply;
  logic                        frame_start;
  logic                        dir_clear;
  logic [                 1:0] frame_state;
  logic                        ev_frame_done;
  logic                        ev_frame_cut;
  logic                        ev_abort_done;
  logic                        ev_soft_reset;
  logic                        scan_valid;
  logic [`ATW_LDC_COORD_W-1:0] scan_x;
  logic [`ATW_LDC_COORD_W-1:0] scan_y;
  logic                        scan_sof;
  logic                        scan_eol;
  logic                        scan_eof;

  atw_ldc_frame u_frame (
      .clk                 (clk),
      .rst_n               (rst_n),
      .vsync_pulse         (vsync_pulse),
      .display_reset_active(display_reset_active),
      .ctrl_enable         (ctrl_enable),
      .abort_request       (abort_request),
      .soft_reset_request  (soft_reset_request),
      .set_due             (set_due),
      .cfg_out_width       (cfg_out_width),
      .cfg_out_height      (cfg_out_height),
      .mesh_idle           (mesh_idle),
      .cache_idle          (cache_idle),
      .fetch_idle          (fetch_idle),
      .filter_idle         (filter_idle),
      .out_frame_end       (out_frame_end),
      .set_apply           (set_apply),
      .frame_start         (frame_start),
      .dir_clear           (dir_clear),
      .flush               (flush),
      .unit_rst_n          (unit_rst_n),
      .frame_state         (frame_state),
      .ev_frame_done       (ev_frame_done),
      .ev_frame_cut        (ev_frame_cut),
      .ev_abort_done       (ev_abort_done),
      .ev_soft_reset       (ev_soft_reset),
      .scan_valid          (scan_valid),
      .scan_ready          (scan_ready),
      .scan_x              (scan_x),
      .scan_y              (scan_y),
      .scan_sof            (scan_sof),
      .scan_eol            (scan_eol),
      .scan_eof            (scan_eof)
  );

  // IDLE RULES
  // A unit that reports itself idle holds nothing, so the mesh unit offers
  // no mesh request and the cache no fill request in a cycle in which it
  // reports idle.
  always_comb begin
    if (mesh_idle) assume (!mesh_req_valid);
    if (cache_idle) assume (!fill_req_valid);
  end

  // PROPERTIES
  // ABORT_DONE and its interrupt bit rise in the register unit in the cycle
  // after ev_abort_done. In both cycles no read is outstanding or presented
  // on AR. In the first, fetch reports itself idle and holds no fill request
  // without its fill done, and one of the two cycles before it had flush
  // with every unit reporting idle, the cache included (the second when a
  // soft reset came in between).
  logic       abort_done_shown;
  logic [1:0] drain_end_seen;

  always_ff @(posedge clk) begin
    abort_done_shown <= rst_n && ev_abort_done;
    drain_end_seen <= {
      drain_end_seen[0], flush && mesh_idle && cache_idle && fetch_idle && filter_idle
    };
  end

  always_comb begin
    if (rst_n && (ev_abort_done || abort_done_shown)) begin
      assert (reads == 0 && !m_axi_arvalid);
    end
    if (rst_n && ev_abort_done) begin
      assert (fetch_idle && fill_pending == 0);
      assert (drain_end_seen != 2'b00);
    end
  end

  // INDUCTION INVARIANTS
  // The sequencer holds the units in soft reset only in the cycle after a
  // drain has ended, when nothing is in flight.
  localparam logic [2:0] SEQ_DRAIN = 3'd3;
  localparam logic [2:0] SEQ_RESET = 3'd4;

  always_comb begin
    if (rst_n) begin
      assert ((u_frame.seq_reg == SEQ_RESET) == !u_frame.soft_reset_n_reg);
      assert (flush == (u_frame.seq_reg == SEQ_DRAIN || u_frame.seq_reg == SEQ_RESET));
      if (u_frame.seq_reg == SEQ_RESET) begin
        assert (drain_end_seen[0] && reads == 0 && !m_axi_arvalid && fill_pending == 0);
      end
    end
  end

  // REACHABILITY
  // Reads in flight and fills cancelled while an abort is under way
  logic               aborting;
  logic [COUNT_W-1:0] aborted_reads;
  logic               aborted_cancel;

  always_ff @(posedge clk) begin
    if (!rst_n || ev_abort_done) begin
      aborting       <= 1'b0;
      aborted_reads  <= '0;
      aborted_cancel <= 1'b0;
    end else begin
      if (abort_request) aborting <= 1'b1;
      if ((aborting || abort_request) && reads > aborted_reads) aborted_reads <= reads;
      if (aborting && u_fetch.cancel) aborted_cancel <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (ev_abort_done && aborted_reads != 0);
      cover (ev_abort_done && int'(aborted_reads) == MAX_READ_BURSTS);
      cover (ev_abort_done && aborted_cancel);
    end
  end

endmodule
