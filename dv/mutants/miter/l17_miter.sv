// Equivalence miter of atw_ldc_mesh_rows and its l17 mutant.
`include "atw_ldc_defines.vh"

module l17_miter #(
    parameter AXI_DATA_WIDTH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [`ATW_LDC_COORD_W-1:0] cfg_out_width,
    input wire [`ATW_LDC_COORD_W-1:0] cfg_out_height,
    input wire [`ATW_LDC_GRID_LOG2_W-1:0] cfg_grid_log2,
    input wire frame_start,
    input wire flush,
    input wire mesh_req_ready,
    input wire mesh_data_valid,
    input wire [AXI_DATA_WIDTH-1:0] mesh_data,
    input wire mesh_data_error,
    input wire mesh_data_last,
    input wire m_cell_ready
);

  localparam STAGE_DEPTH = 40;

  // ORIGINAL OUTPUTS
  wire gold_mesh_req_valid;
  wire [`ATW_LDC_MESH_ROW_W-1:0] gold_mesh_req_row;
  wire [`ATW_LDC_MESH_BURST_W-1:0] gold_mesh_req_burst;
  wire gold_m_cell_valid;
  wire [4*(`ATW_LDC_GPOS_W+7)+8*(`ATW_LDC_OFFSET_W+7)-1:0] gold_m_cell_data;
  wire gold_m_cell_poison;
  wire gold_rows_idle;

  // MUTANT OUTPUTS
  wire gate_mesh_req_valid;
  wire [`ATW_LDC_MESH_ROW_W-1:0] gate_mesh_req_row;
  wire [`ATW_LDC_MESH_BURST_W-1:0] gate_mesh_req_burst;
  wire gate_m_cell_valid;
  wire [4*(`ATW_LDC_GPOS_W+7)+8*(`ATW_LDC_OFFSET_W+7)-1:0] gate_m_cell_data;
  wire gate_m_cell_poison;
  wire gate_rows_idle;

  // ORIGINAL
  atw_ldc_mesh_rows #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_out_width(cfg_out_width),
      .cfg_out_height(cfg_out_height),
      .cfg_grid_log2(cfg_grid_log2),
      .frame_start(frame_start),
      .flush(flush),
      .mesh_req_valid(gold_mesh_req_valid),
      .mesh_req_ready(mesh_req_ready),
      .mesh_req_row(gold_mesh_req_row),
      .mesh_req_burst(gold_mesh_req_burst),
      .mesh_data_valid(mesh_data_valid),
      .mesh_data(mesh_data),
      .mesh_data_error(mesh_data_error),
      .mesh_data_last(mesh_data_last),
      .m_cell_valid(gold_m_cell_valid),
      .m_cell_ready(m_cell_ready),
      .m_cell_data(gold_m_cell_data),
      .m_cell_poison(gold_m_cell_poison),
      .rows_idle(gold_rows_idle)
  );

  // MUTANT
  atw_ldc_mesh_rows_mutant #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_out_width(cfg_out_width),
      .cfg_out_height(cfg_out_height),
      .cfg_grid_log2(cfg_grid_log2),
      .frame_start(frame_start),
      .flush(flush),
      .mesh_req_valid(gate_mesh_req_valid),
      .mesh_req_ready(mesh_req_ready),
      .mesh_req_row(gate_mesh_req_row),
      .mesh_req_burst(gate_mesh_req_burst),
      .mesh_data_valid(mesh_data_valid),
      .mesh_data(mesh_data),
      .mesh_data_error(mesh_data_error),
      .mesh_data_last(mesh_data_last),
      .m_cell_valid(gate_m_cell_valid),
      .m_cell_ready(m_cell_ready),
      .m_cell_data(gate_m_cell_data),
      .m_cell_poison(gate_m_cell_poison),
      .rows_idle(gate_rows_idle)
  );

  // START STATE
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  // STATE CORRESPONDENCE
  wire [STAGE_DEPTH-1:0] stage_equal;

  genvar entry;
  generate
    for (entry = 0; entry < STAGE_DEPTH; entry = entry + 1) begin : gen_entry
      assign stage_equal[entry] = (gold.stage_data[entry] == gate.stage_data[entry]);
    end
  endgenerate

  wire registers_equal = (gold.last_column_reg == gate.last_column_reg) &&
      (gold.last_row_reg == gate.last_row_reg) &&
      (gold.last_burst_reg == gate.last_burst_reg) &&
      (gold.last_line_reg == gate.last_line_reg) &&
      (gold.cell_mask_reg == gate.cell_mask_reg) &&
      (gold.walk_active_reg == gate.walk_active_reg) &&
      (gold.walk_line_reg == gate.walk_line_reg) &&
      (gold.walk_row_reg == gate.walk_row_reg) &&
      (gold.walk_slot_reg == gate.walk_slot_reg) &&
      (gold.walk_column_reg == gate.walk_column_reg) &&
      (gold.walk_lower_reg == gate.walk_lower_reg) &&
      (gold.req_valid_reg == gate.req_valid_reg) &&
      (gold.req_row_reg == gate.req_row_reg) &&
      (gold.req_burst_reg == gate.req_burst_reg) &&
      (gold.next_row_reg == gate.next_row_reg) &&
      (gold.next_burst_reg == gate.next_burst_reg) &&
      (gold.next_slot_reg == gate.next_slot_reg) &&
      (gold.outstanding_reg == gate.outstanding_reg) &&
      (gold.stage_count_reg == gate.stage_count_reg) &&
      (gold.arrive_burst_reg == gate.arrive_burst_reg) &&
      (gold.arrive_column_reg == gate.arrive_column_reg) &&
      (gold.arrive_slot_reg == gate.arrive_slot_reg) &&
      (gold.rows_arrived_reg == gate.rows_arrived_reg) &&
      (gold.gen_half_point.odd_beat_reg == gate.gen_half_point.odd_beat_reg) &&
      (gold.gen_half_point.low_half_reg == gate.gen_half_point.low_half_reg) &&
      (gold.poison_reg == gate.poison_reg) &&
      (gold.stage_head_reg == gate.stage_head_reg) &&
      (gold.stage_tail_reg == gate.stage_tail_reg) &&
      (gold.write_column_reg == gate.write_column_reg) &&
      (gold.write_slot_reg == gate.write_slot_reg) &&
      (gold.rows_written_reg == gate.rows_written_reg) &&
      (gold.cell_reserved_reg == gate.cell_reserved_reg) &&
      (gold.tag_valid_reg == gate.tag_valid_reg) &&
      (gold.tag_lower_reg == gate.tag_lower_reg) &&
      (gold.tag_closes_reg == gate.tag_closes_reg) &&
      (gold.tag_poison_reg == gate.tag_poison_reg) &&
      (gold.upper_point_reg == gate.upper_point_reg) &&
      (gold.upper_poison_reg == gate.upper_poison_reg) &&
      (gold.left_column_reg == gate.left_column_reg) &&
      (gold.left_poison_reg == gate.left_poison_reg) &&
      (gold.tag_fy_reg == gate.tag_fy_reg) &&
      (gold.grid_log2_reg == gate.grid_log2_reg) &&
      (gold.column_valid_1_reg == gate.column_valid_1_reg) &&
      (gold.column_closes_1_reg == gate.column_closes_1_reg) &&
      (gold.column_poison_1_reg == gate.column_poison_1_reg) &&
      (gold.column_valid_2_reg == gate.column_valid_2_reg) &&
      (gold.column_closes_2_reg == gate.column_closes_2_reg) &&
      (gold.column_poison_2_reg == gate.column_poison_2_reg) &&
      (gold.column_valid_3_reg == gate.column_valid_3_reg) &&
      (gold.column_closes_3_reg == gate.column_closes_3_reg) &&
      (gold.column_poison_3_reg == gate.column_poison_3_reg) &&
      (gold.column_valid_4_reg == gate.column_valid_4_reg) &&
      (gold.column_closes_4_reg == gate.column_closes_4_reg) &&
      (gold.column_poison_4_reg == gate.column_poison_4_reg) &&
      (gold.gen_field[0].column_4_reg == gate.gen_field[0].column_4_reg) &&
      (gold.gen_field[1].column_4_reg == gate.gen_field[1].column_4_reg) &&
      (gold.gen_field[2].column_4_reg == gate.gen_field[2].column_4_reg) &&
      (gold.gen_field[3].column_4_reg == gate.gen_field[3].column_4_reg) &&
      (gold.gen_field[4].column_4_reg == gate.gen_field[4].column_4_reg) &&
      (gold.gen_field[5].column_4_reg == gate.gen_field[5].column_4_reg) &&
      (gold.gen_field[0].fy_1_reg == gate.gen_field[0].fy_1_reg) &&
      (gold.gen_field[0].base_1_reg == gate.gen_field[0].base_1_reg) &&
      (gold.gen_field[0].difference_1_reg == gate.gen_field[0].difference_1_reg) &&
      (gold.gen_field[0].base_2_reg == gate.gen_field[0].base_2_reg) &&
      (gold.gen_field[0].low_product_2_reg == gate.gen_field[0].low_product_2_reg) &&
      (gold.gen_field[0].high_product_2_reg == gate.gen_field[0].high_product_2_reg) &&
      (gold.gen_field[0].base_3_reg == gate.gen_field[0].base_3_reg) &&
      (gold.gen_field[0].step_3_reg == gate.gen_field[0].step_3_reg) &&
      (gold.gen_field[1].fy_1_reg == gate.gen_field[1].fy_1_reg) &&
      (gold.gen_field[1].base_1_reg == gate.gen_field[1].base_1_reg) &&
      (gold.gen_field[1].difference_1_reg == gate.gen_field[1].difference_1_reg) &&
      (gold.gen_field[1].base_2_reg == gate.gen_field[1].base_2_reg) &&
      (gold.gen_field[1].low_product_2_reg == gate.gen_field[1].low_product_2_reg) &&
      (gold.gen_field[1].high_product_2_reg == gate.gen_field[1].high_product_2_reg) &&
      (gold.gen_field[1].base_3_reg == gate.gen_field[1].base_3_reg) &&
      (gold.gen_field[1].step_3_reg == gate.gen_field[1].step_3_reg) &&
      (gold.gen_field[2].fy_1_reg == gate.gen_field[2].fy_1_reg) &&
      (gold.gen_field[2].base_1_reg == gate.gen_field[2].base_1_reg) &&
      (gold.gen_field[2].difference_1_reg == gate.gen_field[2].difference_1_reg) &&
      (gold.gen_field[2].base_2_reg == gate.gen_field[2].base_2_reg) &&
      (gold.gen_field[2].low_product_2_reg == gate.gen_field[2].low_product_2_reg) &&
      (gold.gen_field[2].high_product_2_reg == gate.gen_field[2].high_product_2_reg) &&
      (gold.gen_field[2].base_3_reg == gate.gen_field[2].base_3_reg) &&
      (gold.gen_field[2].step_3_reg == gate.gen_field[2].step_3_reg) &&
      (gold.gen_field[3].fy_1_reg == gate.gen_field[3].fy_1_reg) &&
      (gold.gen_field[3].base_1_reg == gate.gen_field[3].base_1_reg) &&
      (gold.gen_field[3].difference_1_reg == gate.gen_field[3].difference_1_reg) &&
      (gold.gen_field[3].base_2_reg == gate.gen_field[3].base_2_reg) &&
      (gold.gen_field[3].low_product_2_reg == gate.gen_field[3].low_product_2_reg) &&
      (gold.gen_field[3].high_product_2_reg == gate.gen_field[3].high_product_2_reg) &&
      (gold.gen_field[3].base_3_reg == gate.gen_field[3].base_3_reg) &&
      (gold.gen_field[3].step_3_reg == gate.gen_field[3].step_3_reg) &&
      (gold.gen_field[4].fy_1_reg == gate.gen_field[4].fy_1_reg) &&
      (gold.gen_field[4].base_1_reg == gate.gen_field[4].base_1_reg) &&
      (gold.gen_field[4].difference_1_reg == gate.gen_field[4].difference_1_reg) &&
      (gold.gen_field[4].base_2_reg == gate.gen_field[4].base_2_reg) &&
      (gold.gen_field[4].low_product_2_reg == gate.gen_field[4].low_product_2_reg) &&
      (gold.gen_field[4].high_product_2_reg == gate.gen_field[4].high_product_2_reg) &&
      (gold.gen_field[4].base_3_reg == gate.gen_field[4].base_3_reg) &&
      (gold.gen_field[4].step_3_reg == gate.gen_field[4].step_3_reg) &&
      (gold.gen_field[5].fy_1_reg == gate.gen_field[5].fy_1_reg) &&
      (gold.gen_field[5].base_1_reg == gate.gen_field[5].base_1_reg) &&
      (gold.gen_field[5].difference_1_reg == gate.gen_field[5].difference_1_reg) &&
      (gold.gen_field[5].base_2_reg == gate.gen_field[5].base_2_reg) &&
      (gold.gen_field[5].low_product_2_reg == gate.gen_field[5].low_product_2_reg) &&
      (gold.gen_field[5].high_product_2_reg == gate.gen_field[5].high_product_2_reg) &&
      (gold.gen_field[5].base_3_reg == gate.gen_field[5].base_3_reg) &&
      (gold.gen_field[5].step_3_reg == gate.gen_field[5].step_3_reg);

  wire state_equal = registers_equal && (&stage_equal);

  // RING AND FIFO CUTS
  // The ring RAM and the cell FIFO are the same modules in both copies. Their outputs are free,
  // and equal in both as long as their inputs are, which is asserted below.
  wire cut_inputs_equal = (gold.u_ring.enable == gate.u_ring.enable) &&
      (gold.u_ring.write == gate.u_ring.write) &&
      (gold.u_ring.address == gate.u_ring.address) &&
      (gold.u_ring.write_data == gate.u_ring.write_data) &&
      (gold.u_cell_fifo.rst_n == gate.u_cell_fifo.rst_n) &&
      (gold.u_cell_fifo.s_valid == gate.u_cell_fifo.s_valid) &&
      (gold.u_cell_fifo.s_data == gate.u_cell_fifo.s_data) &&
      (gold.u_cell_fifo.m_ready == gate.u_cell_fifo.m_ready);
  wire cut_outputs_equal = (gold.u_ring.read_data == gate.u_ring.read_data) &&
      (gold.u_cell_fifo.s_ready == gate.u_cell_fifo.s_ready) &&
      (gold.u_cell_fifo.m_valid == gate.u_cell_fifo.m_valid) &&
      (gold.u_cell_fifo.m_data == gate.u_cell_fifo.m_data) &&
      (gold.u_cell_fifo.level == gate.u_cell_fifo.level);

  // PROPERTIES
  always @* begin
    if (first_reg) begin
      assume (state_equal);
    end
    assume (cut_outputs_equal);

    assert (state_equal);
    assert (cut_inputs_equal);

    assert (gold_mesh_req_valid == gate_mesh_req_valid);
    assert (gold_mesh_req_row == gate_mesh_req_row);
    assert (gold_mesh_req_burst == gate_mesh_req_burst);
    assert (gold_m_cell_valid == gate_m_cell_valid);
    assert (gold_m_cell_data == gate_m_cell_data);
    assert (gold_m_cell_poison == gate_m_cell_poison);
    assert (gold_rows_idle == gate_rows_idle);
  end

endmodule
