// Equivalence miter of atw_ldc_fetch and its l26 mutant.
`include "atw_ldc_defines.vh"

module l26_miter #(
    parameter AXI_DATA_WIDTH  = 64,
    parameter AXI_ADDR_WIDTH  = 40,
    parameter MAX_READ_BURSTS = 8,
    parameter FILL_ID_W       = $clog2(MAX_READ_BURSTS)  // derived
) (
    input wire clk,
    input wire rst_n,
    input wire [AXI_ADDR_WIDTH-1:0] cfg_src_base,
    input wire [`ATW_LDC_PITCH_W-1:0] cfg_src_pitch,
    input wire [AXI_ADDR_WIDTH-1:0] cfg_mesh_base,
    input wire [`ATW_LDC_PITCH_W-1:0] cfg_mesh_pitch,
    input wire flush,
    input wire mesh_req_valid,
    input wire [`ATW_LDC_MESH_ROW_W-1:0] mesh_req_row,
    input wire [`ATW_LDC_MESH_BURST_W-1:0] mesh_req_burst,
    input wire fill_req_valid,
    input wire [FILL_ID_W-1:0] fill_req_id,
    input wire [`ATW_LDC_LINE_ROW_W-1:0] fill_req_row,
    input wire [`ATW_LDC_LINE_COLUMN_W-1:0] fill_req_column,
    input wire m_axi_arready,
    input wire [FILL_ID_W:0] m_axi_rid,
    input wire [AXI_DATA_WIDTH-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid
);

  localparam ID_COUNT = MAX_READ_BURSTS + 1;

  // ORIGINAL OUTPUTS
  wire gold_mesh_req_ready;
  wire gold_mesh_data_valid;
  wire [AXI_DATA_WIDTH-1:0] gold_mesh_data;
  wire gold_mesh_data_error;
  wire gold_mesh_data_last;
  wire gold_fill_req_ready;
  wire gold_fill_beat_valid;
  wire [FILL_ID_W-1:0] gold_fill_beat_id;
  wire [`ATW_LDC_BEAT_W-1:0] gold_fill_beat_index;
  wire [AXI_DATA_WIDTH-1:0] gold_fill_beat_data;
  wire gold_fill_done_valid;
  wire [FILL_ID_W-1:0] gold_fill_done_id;
  wire gold_fill_done_error;
  wire [FILL_ID_W:0] gold_m_axi_arid;
  wire [AXI_ADDR_WIDTH-1:0] gold_m_axi_araddr;
  wire [7:0] gold_m_axi_arlen;
  wire [2:0] gold_m_axi_arsize;
  wire [1:0] gold_m_axi_arburst;
  wire [3:0] gold_m_axi_arcache;
  wire [2:0] gold_m_axi_arprot;
  wire gold_m_axi_arvalid;
  wire gold_m_axi_rready;
  wire gold_ev_read_error;
  wire gold_ev_read_error_mesh;
  wire [AXI_ADDR_WIDTH-1:0] gold_ev_read_error_address;
  wire gold_ev_fill_issued;
  wire gold_ev_mesh_issued;
  wire gold_fetch_idle;

  // MUTANT OUTPUTS
  wire gate_mesh_req_ready;
  wire gate_mesh_data_valid;
  wire [AXI_DATA_WIDTH-1:0] gate_mesh_data;
  wire gate_mesh_data_error;
  wire gate_mesh_data_last;
  wire gate_fill_req_ready;
  wire gate_fill_beat_valid;
  wire [FILL_ID_W-1:0] gate_fill_beat_id;
  wire [`ATW_LDC_BEAT_W-1:0] gate_fill_beat_index;
  wire [AXI_DATA_WIDTH-1:0] gate_fill_beat_data;
  wire gate_fill_done_valid;
  wire [FILL_ID_W-1:0] gate_fill_done_id;
  wire gate_fill_done_error;
  wire [FILL_ID_W:0] gate_m_axi_arid;
  wire [AXI_ADDR_WIDTH-1:0] gate_m_axi_araddr;
  wire [7:0] gate_m_axi_arlen;
  wire [2:0] gate_m_axi_arsize;
  wire [1:0] gate_m_axi_arburst;
  wire [3:0] gate_m_axi_arcache;
  wire [2:0] gate_m_axi_arprot;
  wire gate_m_axi_arvalid;
  wire gate_m_axi_rready;
  wire gate_ev_read_error;
  wire gate_ev_read_error_mesh;
  wire [AXI_ADDR_WIDTH-1:0] gate_ev_read_error_address;
  wire gate_ev_fill_issued;
  wire gate_ev_mesh_issued;
  wire gate_fetch_idle;

  // ORIGINAL
  atw_ldc_fetch #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_src_base(cfg_src_base),
      .cfg_src_pitch(cfg_src_pitch),
      .cfg_mesh_base(cfg_mesh_base),
      .cfg_mesh_pitch(cfg_mesh_pitch),
      .flush(flush),
      .mesh_req_valid(mesh_req_valid),
      .mesh_req_ready(gold_mesh_req_ready),
      .mesh_req_row(mesh_req_row),
      .mesh_req_burst(mesh_req_burst),
      .mesh_data_valid(gold_mesh_data_valid),
      .mesh_data(gold_mesh_data),
      .mesh_data_error(gold_mesh_data_error),
      .mesh_data_last(gold_mesh_data_last),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(gold_fill_req_ready),
      .fill_req_id(fill_req_id),
      .fill_req_row(fill_req_row),
      .fill_req_column(fill_req_column),
      .fill_beat_valid(gold_fill_beat_valid),
      .fill_beat_id(gold_fill_beat_id),
      .fill_beat_index(gold_fill_beat_index),
      .fill_beat_data(gold_fill_beat_data),
      .fill_done_valid(gold_fill_done_valid),
      .fill_done_id(gold_fill_done_id),
      .fill_done_error(gold_fill_done_error),
      .m_axi_arid(gold_m_axi_arid),
      .m_axi_araddr(gold_m_axi_araddr),
      .m_axi_arlen(gold_m_axi_arlen),
      .m_axi_arsize(gold_m_axi_arsize),
      .m_axi_arburst(gold_m_axi_arburst),
      .m_axi_arcache(gold_m_axi_arcache),
      .m_axi_arprot(gold_m_axi_arprot),
      .m_axi_arvalid(gold_m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(gold_m_axi_rready),
      .ev_read_error(gold_ev_read_error),
      .ev_read_error_mesh(gold_ev_read_error_mesh),
      .ev_read_error_address(gold_ev_read_error_address),
      .ev_fill_issued(gold_ev_fill_issued),
      .ev_mesh_issued(gold_ev_mesh_issued),
      .fetch_idle(gold_fetch_idle)
  );

  // MUTANT
  atw_ldc_fetch_mutant #(
      .AXI_DATA_WIDTH (AXI_DATA_WIDTH),
      .AXI_ADDR_WIDTH (AXI_ADDR_WIDTH),
      .MAX_READ_BURSTS(MAX_READ_BURSTS)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_src_base(cfg_src_base),
      .cfg_src_pitch(cfg_src_pitch),
      .cfg_mesh_base(cfg_mesh_base),
      .cfg_mesh_pitch(cfg_mesh_pitch),
      .flush(flush),
      .mesh_req_valid(mesh_req_valid),
      .mesh_req_ready(gate_mesh_req_ready),
      .mesh_req_row(mesh_req_row),
      .mesh_req_burst(mesh_req_burst),
      .mesh_data_valid(gate_mesh_data_valid),
      .mesh_data(gate_mesh_data),
      .mesh_data_error(gate_mesh_data_error),
      .mesh_data_last(gate_mesh_data_last),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(gate_fill_req_ready),
      .fill_req_id(fill_req_id),
      .fill_req_row(fill_req_row),
      .fill_req_column(fill_req_column),
      .fill_beat_valid(gate_fill_beat_valid),
      .fill_beat_id(gate_fill_beat_id),
      .fill_beat_index(gate_fill_beat_index),
      .fill_beat_data(gate_fill_beat_data),
      .fill_done_valid(gate_fill_done_valid),
      .fill_done_id(gate_fill_done_id),
      .fill_done_error(gate_fill_done_error),
      .m_axi_arid(gate_m_axi_arid),
      .m_axi_araddr(gate_m_axi_araddr),
      .m_axi_arlen(gate_m_axi_arlen),
      .m_axi_arsize(gate_m_axi_arsize),
      .m_axi_arburst(gate_m_axi_arburst),
      .m_axi_arcache(gate_m_axi_arcache),
      .m_axi_arprot(gate_m_axi_arprot),
      .m_axi_arvalid(gate_m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(gate_m_axi_rready),
      .ev_read_error(gate_ev_read_error),
      .ev_read_error_mesh(gate_ev_read_error_mesh),
      .ev_read_error_address(gate_ev_read_error_address),
      .ev_fill_issued(gate_ev_fill_issued),
      .ev_mesh_issued(gate_ev_mesh_issued),
      .fetch_idle(gate_fetch_idle)
  );

  // START STATE
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  // STATE CORRESPONDENCE
  wire [MAX_READ_BURSTS-1:0] addresses_equal;
  wire [ID_COUNT-1:0] beats_equal;

  genvar burst;
  generate
    for (burst = 0; burst < MAX_READ_BURSTS; burst = burst + 1) begin : gen_burst
      assign addresses_equal[burst] =
          (gold.fill_address_reg[burst] == gate.fill_address_reg[burst]) &&
          (gold.mesh_address_reg[burst] == gate.mesh_address_reg[burst]);
    end
    for (burst = 0; burst < ID_COUNT; burst = burst + 1) begin : gen_id
      assign beats_equal[burst] = (gold.beat_count_reg[burst] == gate.beat_count_reg[burst]) &&
          (gold.error_seen_reg[burst] == gate.error_seen_reg[burst]);
    end
  endgenerate

  wire registers_equal = (gold.ar_valid_reg == gate.ar_valid_reg) &&
      (gold.outstanding_reg == gate.outstanding_reg) &&
      (gold.slot_free_reg == gate.slot_free_reg) &&
      (gold.select_valid_reg == gate.select_valid_reg) &&
      (gold.select_mesh_reg == gate.select_mesh_reg) &&
      (gold.select_id_reg == gate.select_id_reg) &&
      (gold.select_row_reg == gate.select_row_reg) &&
      (gold.select_column_reg == gate.select_column_reg) &&
      (gold.select_base_reg == gate.select_base_reg) &&
      (gold.select_pitch_reg == gate.select_pitch_reg) &&
      (gold.product_valid_reg == gate.product_valid_reg) &&
      (gold.product_mesh_reg == gate.product_mesh_reg) &&
      (gold.product_id_reg == gate.product_id_reg) &&
      (gold.product_low_reg == gate.product_low_reg) &&
      (gold.product_high_reg == gate.product_high_reg) &&
      (gold.product_column_reg == gate.product_column_reg) &&
      (gold.product_base_reg == gate.product_base_reg) &&
      (gold.offset_valid_reg == gate.offset_valid_reg) &&
      (gold.offset_mesh_reg == gate.offset_mesh_reg) &&
      (gold.offset_id_reg == gate.offset_id_reg) &&
      (gold.offset_reg == gate.offset_reg) &&
      (gold.offset_base_reg == gate.offset_base_reg) &&
      (gold.low_valid_reg == gate.low_valid_reg) &&
      (gold.low_mesh_reg == gate.low_mesh_reg) &&
      (gold.low_id_reg == gate.low_id_reg) &&
      (gold.gen_high_address.low_sum_reg == gate.gen_high_address.low_sum_reg) &&
      (gold.gen_high_address.low_base_high_reg == gate.gen_high_address.low_base_high_reg) &&
      (gold.ar_id_reg == gate.ar_id_reg) &&
      (gold.ar_addr_reg == gate.ar_addr_reg) &&
      (gold.mesh_write_reg == gate.mesh_write_reg) &&
      (gold.mesh_read_reg == gate.mesh_read_reg) &&
      (gold.rready_reg == gate.rready_reg) &&
      (gold.fill_beat_valid_reg == gate.fill_beat_valid_reg) &&
      (gold.mesh_data_valid_reg == gate.mesh_data_valid_reg) &&
      (gold.beat_id_reg == gate.beat_id_reg) &&
      (gold.beat_index_reg == gate.beat_index_reg) &&
      (gold.beat_data_reg == gate.beat_data_reg) &&
      (gold.beat_error_reg == gate.beat_error_reg) &&
      (gold.beat_last_reg == gate.beat_last_reg) &&
      (gold.done_valid_reg == gate.done_valid_reg) &&
      (gold.done_id_reg == gate.done_id_reg) &&
      (gold.done_error_reg == gate.done_error_reg) &&
      (gold.ev_read_error_reg == gate.ev_read_error_reg) &&
      (gold.ev_read_error_mesh_reg == gate.ev_read_error_mesh_reg) &&
      (gold.ev_read_error_address_reg == gate.ev_read_error_address_reg) &&
      (gold.ev_fill_issued_reg == gate.ev_fill_issued_reg) &&
      (gold.ev_mesh_issued_reg == gate.ev_mesh_issued_reg);

  wire state_equal = registers_equal && (&addresses_equal) && (&beats_equal);

  // QUEUE CUTS
  // The queues are the same module in both copies. Their outputs are free, and equal in both
  // as long as their inputs are, which is asserted below.
  wire queue_inputs_equal = (gold.u_fill_queue.rst_n == gate.u_fill_queue.rst_n) &&
      (gold.u_fill_queue.s_valid == gate.u_fill_queue.s_valid) &&
      (gold.u_fill_queue.s_data == gate.u_fill_queue.s_data) &&
      (gold.u_fill_queue.m_ready == gate.u_fill_queue.m_ready) &&
      (gold.u_cancel_queue.rst_n == gate.u_cancel_queue.rst_n) &&
      (gold.u_cancel_queue.s_valid == gate.u_cancel_queue.s_valid) &&
      (gold.u_cancel_queue.s_data == gate.u_cancel_queue.s_data) &&
      (gold.u_cancel_queue.m_ready == gate.u_cancel_queue.m_ready);
  wire queue_outputs_equal = (gold.u_fill_queue.s_ready == gate.u_fill_queue.s_ready) &&
      (gold.u_fill_queue.m_valid == gate.u_fill_queue.m_valid) &&
      (gold.u_fill_queue.m_data == gate.u_fill_queue.m_data) &&
      (gold.u_fill_queue.level == gate.u_fill_queue.level) &&
      (gold.u_cancel_queue.s_ready == gate.u_cancel_queue.s_ready) &&
      (gold.u_cancel_queue.m_valid == gate.u_cancel_queue.m_valid) &&
      (gold.u_cancel_queue.m_data == gate.u_cancel_queue.m_data) &&
      (gold.u_cancel_queue.level == gate.u_cancel_queue.level);

  // PROPERTIES
  always @* begin
    if (first_reg) begin
      assume (state_equal);
    end
    assume (queue_outputs_equal);

    // AXI returns R beats only for issued IDs, and the fetch unit issues 0 to MAX_READ_BURSTS.
    if (m_axi_rvalid) begin
      assume (m_axi_rid < ID_COUNT);
    end

    assert (state_equal);
    assert (queue_inputs_equal);

    assert (gold_mesh_req_ready == gate_mesh_req_ready);
    assert (gold_mesh_data_valid == gate_mesh_data_valid);
    assert (gold_mesh_data == gate_mesh_data);
    assert (gold_mesh_data_error == gate_mesh_data_error);
    assert (gold_mesh_data_last == gate_mesh_data_last);
    assert (gold_fill_req_ready == gate_fill_req_ready);
    assert (gold_fill_beat_valid == gate_fill_beat_valid);
    assert (gold_fill_beat_id == gate_fill_beat_id);
    assert (gold_fill_beat_index == gate_fill_beat_index);
    assert (gold_fill_beat_data == gate_fill_beat_data);
    assert (gold_fill_done_valid == gate_fill_done_valid);
    assert (gold_fill_done_id == gate_fill_done_id);
    assert (gold_fill_done_error == gate_fill_done_error);
    assert (gold_m_axi_arid == gate_m_axi_arid);
    assert (gold_m_axi_araddr == gate_m_axi_araddr);
    assert (gold_m_axi_arlen == gate_m_axi_arlen);
    assert (gold_m_axi_arsize == gate_m_axi_arsize);
    assert (gold_m_axi_arburst == gate_m_axi_arburst);
    assert (gold_m_axi_arcache == gate_m_axi_arcache);
    assert (gold_m_axi_arprot == gate_m_axi_arprot);
    assert (gold_m_axi_arvalid == gate_m_axi_arvalid);
    assert (gold_m_axi_rready == gate_m_axi_rready);
    assert (gold_ev_read_error == gate_ev_read_error);
    assert (gold_ev_read_error_mesh == gate_ev_read_error_mesh);
    assert (gold_ev_read_error_address == gate_ev_read_error_address);
    assert (gold_ev_fill_issued == gate_ev_fill_issued);
    assert (gold_ev_mesh_issued == gate_ev_mesh_issued);
    assert (gold_fetch_idle == gate_fetch_idle);
  end

endmodule
