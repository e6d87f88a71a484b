// Formal harness for the AR addresses of the corrector's fetch unit.
`include "atw_ldc_defines.vh"

module atw_ldc_fetch_formal #(
    parameter int AXI_DATA_WIDTH  = 256,
    parameter int AXI_ADDR_WIDTH  = 32,
    parameter int MAX_READ_BURSTS = 8
) (
    input logic clk,

    // Configuration, taken while the unit is idle
    input logic                             cfg_load,
    input logic [       AXI_ADDR_WIDTH-1:0] next_src_base,
    input logic [     `ATW_LDC_PITCH_W-1:0] next_src_pitch,
    input logic [     `ATW_LDC_COORD_W-1:0] next_src_width,
    input logic [     `ATW_LDC_COORD_W-1:0] next_src_height,
    input logic [       AXI_ADDR_WIDTH-1:0] next_mesh_base,
    input logic [     `ATW_LDC_PITCH_W-1:0] next_mesh_pitch,
    input logic [  `ATW_LDC_MESH_ROW_W-1:0] next_mesh_rows,
    input logic [`ATW_LDC_MESH_BURST_W-1:0] next_mesh_bursts,
    input logic                             flush,

    // Requests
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
  logic rst_n = 1'b0;
  logic bus_rst_n;
  logic fetch_rst_n;

  always @(posedge clk) rst_n <= 1'b1;

  assign bus_rst_n   = rst_n;
  assign fetch_rst_n = rst_n;

  // FETCH IN ITS ENVIRONMENT
  `include "atw_ldc_fetch_model.svh"

  // PROPERTIES
  // Every AR is one 64-byte line of a request the unit took, at the address
  // that the active set gives it: a fill at the row and column of the
  // request with its ID, a mesh burst at a row and burst of the mesh array.
  // The request lies within the rows and lines of its buffer, so the burst
  // lies in its row's own lines, and the row lies inside the buffer by
  // rules 2 and 3.
  always_comb begin
    if (fetch_rst_n && m_axi_arvalid) begin
      assert (m_axi_araddr[5:0] == 6'd0);
      assert (int'(m_axi_arid) <= MESH_ID);
      assert (m_axi_araddr == ar_expected);
      if (m_axi_arid != ID_W'(MESH_ID)) begin
        assert (fill_pending[ar_fill_id] && id_reads[ar_fill_id] == 0);
        assert (ar_stage.row == fill_row[ar_fill_id] && ar_stage.column == fill_column[ar_fill_id]);
        assert (ar_stage.base == src_base && ar_stage.pitch == src_pitch);
        assert (32'(ar_stage.row) < 32'(src_height));
        assert (32'(ar_stage.column) < (32'(src_width) + 15) >> 4);
      end else begin
        assert (ar_stage.base == mesh_base && ar_stage.pitch == mesh_pitch);
        assert (ar_stage.row < ROW_W'(mesh_rows) && ar_stage.column < COLUMN_W'(mesh_bursts));
      end
    end
  end

  // REACHABILITY
  logic last_line;

  assign last_line = ar_stage.row == ROW_W'(src_height - 1'b1)
      && 32'(ar_stage.column) == ((32'(src_width) + 15) >> 4) - 1;

  always_comb begin
    if (fetch_rst_n) begin
      cover (reads + COUNT_W'(m_axi_arvalid) == COUNT_W'(MAX_READ_BURSTS));
      cover (ar_fire && m_axi_arid != ID_W'(MESH_ID) && last_line
          && WIDE_W'(m_axi_araddr) + 64
             == WIDE_W'(src_base) + WIDE_W'(src_pitch) * WIDE_W'(src_height));
      cover (ar_fire && m_axi_arid == ID_W'(MESH_ID) && ar_stage.row == ROW_W'(mesh_rows - 1'b1)
          && ar_stage.column == COLUMN_W'(mesh_bursts - 1'b1));
      cover (flush && fill_done_valid && id_reads[fill_done_id] == 0);
    end
  end

endmodule
