// Equivalence miter of atw_setup_grid and its m08 mutant.
`include "atw_defines.vh"

`define SAME(name) (gold.name == gate.name)

module m08_miter #(
    parameter TCACHE_KB = 32
) (
    input wire clk,
    input wire rst_n,

    input wire [              11:0] cfg_out_width,
    input wire [              11:0] cfg_out_height,
    input wire [2*`ATW_COORD_W-1:0] cfg_src_width,
    input wire [2*`ATW_COORD_W-1:0] cfg_src_height,

    input wire                   s_tile_valid,
    input wire                   s_tile_eye,
    input wire [`ATW_BAND_W-1:0] s_tile_band,
    input wire [`ATW_TILE_W-1:0] s_tile_x,
    input wire                   s_tile_first_of_eye,
    input wire                   s_tile_last_of_band,
    input wire                   s_tile_poison,
    input wire [   `ATW_G_W-1:0] s_tile_g,
    input wire                   m_desc_ready
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam POINT_SLOTS = 32;
  localparam UNIONS = 5;
  localparam DESC_DEPTH = 8;

  // ORIGINAL OUTPUTS
  wire                   gold_s_tile_ready;
  wire                   gold_m_desc_valid;
  wire                   gold_m_desc_eye;
  wire [`ATW_BAND_W-1:0] gold_m_desc_band;
  wire [`ATW_TILE_W-1:0] gold_m_desc_tile_x;
  wire [            1:0] gold_m_desc_sub_x;
  wire [            1:0] gold_m_desc_sub_y;
  wire [            1:0] gold_m_desc_size;
  wire                   gold_m_desc_transparent;
  wire                   gold_m_desc_poison;
  wire                   gold_m_desc_first_of_eye;
  wire                   gold_m_desc_last_of_tile;
  wire                   gold_m_desc_last_of_band;
  wire [   `ATW_G_W-1:0] gold_m_desc_g;

  // MUTANT OUTPUTS
  wire                   gate_s_tile_ready;
  wire                   gate_m_desc_valid;
  wire                   gate_m_desc_eye;
  wire [`ATW_BAND_W-1:0] gate_m_desc_band;
  wire [`ATW_TILE_W-1:0] gate_m_desc_tile_x;
  wire [            1:0] gate_m_desc_sub_x;
  wire [            1:0] gate_m_desc_sub_y;
  wire [            1:0] gate_m_desc_size;
  wire                   gate_m_desc_transparent;
  wire                   gate_m_desc_poison;
  wire                   gate_m_desc_first_of_eye;
  wire                   gate_m_desc_last_of_tile;
  wire                   gate_m_desc_last_of_band;
  wire [   `ATW_G_W-1:0] gate_m_desc_g;

  // ORIGINAL
  atw_setup_grid #(
      .TCACHE_KB(TCACHE_KB)
  ) gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_out_width      (cfg_out_width),
      .cfg_out_height     (cfg_out_height),
      .cfg_src_width      (cfg_src_width),
      .cfg_src_height     (cfg_src_height),
      .s_tile_valid       (s_tile_valid),
      .s_tile_ready       (gold_s_tile_ready),
      .s_tile_eye         (s_tile_eye),
      .s_tile_band        (s_tile_band),
      .s_tile_x           (s_tile_x),
      .s_tile_first_of_eye(s_tile_first_of_eye),
      .s_tile_last_of_band(s_tile_last_of_band),
      .s_tile_poison      (s_tile_poison),
      .s_tile_g           (s_tile_g),
      .m_desc_valid       (gold_m_desc_valid),
      .m_desc_ready       (m_desc_ready),
      .m_desc_eye         (gold_m_desc_eye),
      .m_desc_band        (gold_m_desc_band),
      .m_desc_tile_x      (gold_m_desc_tile_x),
      .m_desc_sub_x       (gold_m_desc_sub_x),
      .m_desc_sub_y       (gold_m_desc_sub_y),
      .m_desc_size        (gold_m_desc_size),
      .m_desc_transparent (gold_m_desc_transparent),
      .m_desc_poison      (gold_m_desc_poison),
      .m_desc_first_of_eye(gold_m_desc_first_of_eye),
      .m_desc_last_of_tile(gold_m_desc_last_of_tile),
      .m_desc_last_of_band(gold_m_desc_last_of_band),
      .m_desc_g           (gold_m_desc_g)
  );

  // MUTANT
  atw_setup_grid_mutant #(
      .TCACHE_KB(TCACHE_KB)
  ) gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_out_width      (cfg_out_width),
      .cfg_out_height     (cfg_out_height),
      .cfg_src_width      (cfg_src_width),
      .cfg_src_height     (cfg_src_height),
      .s_tile_valid       (s_tile_valid),
      .s_tile_ready       (gate_s_tile_ready),
      .s_tile_eye         (s_tile_eye),
      .s_tile_band        (s_tile_band),
      .s_tile_x           (s_tile_x),
      .s_tile_first_of_eye(s_tile_first_of_eye),
      .s_tile_last_of_band(s_tile_last_of_band),
      .s_tile_poison      (s_tile_poison),
      .s_tile_g           (s_tile_g),
      .m_desc_valid       (gate_m_desc_valid),
      .m_desc_ready       (m_desc_ready),
      .m_desc_eye         (gate_m_desc_eye),
      .m_desc_band        (gate_m_desc_band),
      .m_desc_tile_x      (gate_m_desc_tile_x),
      .m_desc_sub_x       (gate_m_desc_sub_x),
      .m_desc_sub_y       (gate_m_desc_sub_y),
      .m_desc_size        (gate_m_desc_size),
      .m_desc_transparent (gate_m_desc_transparent),
      .m_desc_poison      (gate_m_desc_poison),
      .m_desc_first_of_eye(gate_m_desc_first_of_eye),
      .m_desc_last_of_tile(gate_m_desc_last_of_tile),
      .m_desc_last_of_band(gate_m_desc_last_of_band),
      .m_desc_g           (gate_m_desc_g)
  );

  // START STATE
  // Both copies power up in the same state, which is otherwise free, and reset may come at any
  // cycle or never.
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  // STATE CORRESPONDENCE
  wire tile_equal = `SAME(state_reg) && `SAME(ready_reg) && `SAME(eye_reg) && `SAME(band_reg) &&
      `SAME(tile_x_reg) && `SAME(first_of_eye_reg) && `SAME(last_of_band_reg) &&
      `SAME(poison_reg) && `SAME(g_reg);

  wire walk_equal = `SAME(grid_i_reg) && `SAME(grid_j_reg) && `SAME(grid_load_reg) &&
      `SAME(grid_active_reg) && `SAME(grid_high_reg) && `SAME(point_valid_reg) &&
      `SAME(row_u_reg) && `SAME(row_v_reg) && `SAME(row_w_reg) && `SAME(point_u_reg) &&
      `SAME(point_v_reg) && `SAME(point_w_reg) && `SAME(result_count_reg) && `SAME(low_u_reg) &&
      `SAME(low_v_reg) && `SAME(low_w_reg) && `SAME(high_base_u_reg) &&
      `SAME(high_base_v_reg) && `SAME(high_base_w_reg) && `SAME(high_step_u_reg) &&
      `SAME(high_step_v_reg) && `SAME(high_step_w_reg) && `SAME(new_row_reg);

  wire cells_equal = `SAME(point_front_reg) && `SAME(cell_reg) && `SAME(cell_issue_reg) &&
      `SAME(s1_valid_reg) && `SAME(s1_cell_reg) && `SAME(s1_off_frame_reg) &&
      `SAME(s1_all_front_reg) && `SAME(s1_any_front_reg) && `SAME(s1_x_min_a_reg) &&
      `SAME(s1_x_max_a_reg) && `SAME(s1_x_min_b_reg) && `SAME(s1_x_max_b_reg) &&
      `SAME(s1_y_min_a_reg) && `SAME(s1_y_max_a_reg) && `SAME(s1_y_min_b_reg) &&
      `SAME(s1_y_max_b_reg) && `SAME(s2_valid_reg) && `SAME(s2_cell_reg) &&
      `SAME(s2_off_frame_reg) && `SAME(s2_all_front_reg) && `SAME(s2_any_front_reg) &&
      `SAME(s2_x0_reg) && `SAME(s2_x1_reg) && `SAME(s2_y0_reg) && `SAME(s2_y1_reg) &&
      `SAME(s3_valid_reg) && `SAME(s3_cell_reg) && `SAME(s3_transparent_reg) &&
      `SAME(s3_x0_reg) && `SAME(s3_x1_reg) && `SAME(s3_y0_reg) && `SAME(s3_y1_reg) &&
      `SAME(cell_transparent_reg) && `SAME(union_any_reg) && `SAME(cells_done_reg) &&
      `SAME(union_fits_reg);

  wire emit_equal = `SAME(emit_quadrant_reg) && `SAME(emit_cell_reg) && `SAME(emit_split_reg);

  wire fifo_equal = `SAME(u_desc_fifo.write_pointer_reg) &&
      `SAME(u_desc_fifo.read_pointer_reg) && `SAME(u_desc_fifo.level_reg) &&
      `SAME(u_desc_fifo.s_ready_reg) && `SAME(u_desc_fifo.m_valid_reg);

  wire [POINT_SLOTS-1:0] points_equal;
  wire [     UNIONS-1:0] unions_equal;
  wire [ DESC_DEPTH-1:0] entries_equal;

  genvar index;
  generate
    for (index = 0; index < POINT_SLOTS; index = index + 1) begin : gen_point
      assign points_equal[index] = `SAME(point_x_reg[index]) && `SAME(point_y_reg[index]);
    end
    for (index = 0; index < UNIONS; index = index + 1) begin : gen_union
      assign unions_equal[index] = `SAME(union_x0_reg[index]) && `SAME(union_x1_reg[index]) &&
          `SAME(union_y0_reg[index]) && `SAME(union_y1_reg[index]);
    end
    for (index = 0; index < DESC_DEPTH; index = index + 1) begin : gen_entry
      assign entries_equal[index] = `SAME(u_desc_fifo.storage[index]);
    end
  endgenerate

  wire arrays_equal = (&points_equal) && (&unions_equal) && (&entries_equal);

  // The mutated reset value may differ only while the sequencer is idle, where it is not read.
  wire first_equal = (gold.state_reg == STATE_IDLE) || `SAME(emit_first_reg);

  wire state_equal = tile_equal && walk_equal && cells_equal && emit_equal && fifo_equal &&
      arrays_equal && first_equal;

  // PROJECTION CUT
  // The projection pipeline is the same module in both copies. Its outputs are free, and equal
  // in both as long as its inputs are, which is asserted below.
  wire project_inputs_equal = `SAME(u_project.enable) && `SAME(u_project.in_valid) &&
      `SAME(u_project.in_u) && `SAME(u_project.in_v) && `SAME(u_project.in_w);
  wire project_outputs_equal = `SAME(project_out_valid) && `SAME(project_out_front) &&
      `SAME(project_out_uq) && `SAME(project_out_vq);

  // PROPERTIES
  always @* begin
    if (first_reg) begin
      assume (state_equal);
    end
    assume (project_outputs_equal);

    assert (state_equal);
    assert (project_inputs_equal);

    assert (gold_s_tile_ready == gate_s_tile_ready);
    assert (gold_m_desc_valid == gate_m_desc_valid);
    assert (gold_m_desc_eye == gate_m_desc_eye);
    assert (gold_m_desc_band == gate_m_desc_band);
    assert (gold_m_desc_tile_x == gate_m_desc_tile_x);
    assert (gold_m_desc_sub_x == gate_m_desc_sub_x);
    assert (gold_m_desc_sub_y == gate_m_desc_sub_y);
    assert (gold_m_desc_size == gate_m_desc_size);
    assert (gold_m_desc_transparent == gate_m_desc_transparent);
    assert (gold_m_desc_poison == gate_m_desc_poison);
    assert (gold_m_desc_first_of_eye == gate_m_desc_first_of_eye);
    assert (gold_m_desc_last_of_tile == gate_m_desc_last_of_tile);
    assert (gold_m_desc_last_of_band == gate_m_desc_last_of_band);
    assert (gold_m_desc_g == gate_m_desc_g);
  end

endmodule

`undef SAME
