// Bound checker for atw_ldc_mesh handshakes, mesh reads, buffers, cell order and output order.
module atw_ldc_mesh_chk #(
    parameter int AXI_DATA_WIDTH = 128
) (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] cfg_out_width,
    input logic [11:0] cfg_out_height,
    input logic [ 2:0] cfg_grid_log2,
    input logic        frame_start,
    input logic        flush,

    input logic        scan_valid,
    input logic        scan_ready,
    input logic [11:0] scan_x,
    input logic [11:0] scan_y,
    input logic        scan_sof,
    input logic        scan_eol,
    input logic        scan_eof,

    input logic       mesh_req_valid,
    input logic       mesh_req_ready,
    input logic [7:0] mesh_req_row,
    input logic [5:0] mesh_req_burst,
    input logic       mesh_data_valid,
    input logic       mesh_data_last,

    input logic        coord_valid,
    input logic        coord_ready,
    input logic [74:0] coord_u,
    input logic [74:0] coord_v,
    input logic        coord_sof,
    input logic        coord_eol,
    input logic        coord_eof,
    input logic        coord_poison,
    input logic        mesh_idle,

    input logic       take,
    input logic       cell_pop,
    input logic       cell_valid,
    input logic [4:0] credit_reg,
    input logic       sum_valid_reg,
    input logic       out_fifo_ready,
    input logic [6:0] stage_count_reg,
    input logic       cell_push,
    input logic       cell_fifo_ready,
    input logic       ring_write,
    input logic       walk_read,

    input logic       column_valid_1,
    input logic       column_closes_1,
    input logic       column_valid_2,
    input logic       column_closes_2,
    input logic       column_valid_3,
    input logic       column_closes_3,
    input logic       column_valid_4,
    input logic       column_closes_4,
    input logic [5:0] fy_gx,
    input logic [5:0] fy_gy,
    input logic [5:0] fy_rx,
    input logic [5:0] fy_ry,
    input logic [5:0] fy_bx,
    input logic [5:0] fy_by,
    input logic [2:0] cell_reserved,
    input logic [2:0] cell_fifo_level
);

  localparam int BEATS = 512 / AXI_DATA_WIDTH;
  localparam int BURST_LIMIT = 16;
  localparam int STAGE_DEPTH = 40;
  localparam int OUT_DEPTH = 16;

  // GEOMETRY
  int spacing;
  int points_x;
  int points_y;
  int bursts_per_row;

  int spacing_log2;

  always_comb begin
    spacing_log2 = (cfg_grid_log2 == 3'd5 || cfg_grid_log2 == 3'd6) ? int'(cfg_grid_log2) : 4;
    spacing = 1 << spacing_log2;
    points_x = (int'(cfg_out_width) + spacing - 1) / spacing + 1;
    points_y = (int'(cfg_out_height) + spacing - 1) / spacing + 1;
    bursts_per_row = (points_x + 3) / 4;
  end

  logic req_fire;
  logic burst_done;
  logic coord_pop;

  assign req_fire   = mesh_req_valid && mesh_req_ready;
  assign burst_done = mesh_data_valid && mesh_data_last;
  assign coord_pop  = coord_valid && coord_ready;

  // OUTSTANDING BURSTS
  int outstanding;
  int beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
      beat        <= 0;
    end else begin
      outstanding <= outstanding + int'(req_fire) - int'(burst_done);
      if (mesh_data_valid) begin
        beat <= mesh_data_last ? 0 : beat + 1;
      end
    end
  end

  // REQUEST ORDER
  int expected_row;
  int expected_burst;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      expected_row   <= 0;
      expected_burst <= 0;
    end else if (req_fire) begin
      if (expected_burst == bursts_per_row - 1) begin
        expected_row   <= expected_row + 1;
        expected_burst <= 0;
      end else begin
        expected_burst <= expected_burst + 1;
      end
    end
  end

  // OUTPUT ORDER
  int out_x;
  int out_y;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start || flush) begin
      out_x <= 0;
      out_y <= 0;
    end else if (coord_pop) begin
      if (out_x == int'(cfg_out_width) - 1) begin
        out_x <= 0;
        out_y <= out_y + 1;
      end else begin
        out_x <= out_x + 1;
      end
    end
  end

  // COLUMN AND CELL ORDER
  // Columns enter the vertical stage as the walker reads them, every column of
  // every output line, and pixels take the cells in the same order.
  int column_index;
  int column_line;
  int cell_index;
  int cell_line;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start || flush) begin
      column_index <= 0;
      column_line  <= 0;
      cell_index   <= 0;
      cell_line    <= 0;
    end else begin
      if (column_valid_1) begin
        if (column_index == points_x - 1) begin
          column_index <= 0;
          column_line  <= column_line + 1;
        end else begin
          column_index <= column_index + 1;
        end
      end
      if (cell_pop) begin
        if (cell_index == points_x - 2) begin
          cell_index <= 0;
          cell_line  <= cell_line + 1;
        end else begin
          cell_index <= cell_index + 1;
        end
      end
    end
  end

  // Every field holds its own copy of fy, and each must be the line's.
  logic [35:0] fy_copies;
  logic fy_copies_match;

  assign fy_copies = {fy_by, fy_bx, fy_ry, fy_rx, fy_gy, fy_gx};

  always_comb begin
    fy_copies_match = 1'b1;
    for (int field = 0; field < 6; field++) begin
      if (int'(fy_copies[6*field+:6]) != column_line % spacing) begin
        fy_copies_match = 1'b0;
      end
    end
  end

  int columns_closing;

  assign columns_closing = int'(column_valid_1 && column_closes_1)
      + int'(column_valid_2 && column_closes_2) + int'(column_valid_3 && column_closes_3)
      + int'(column_valid_4 && column_closes_4);

  // PREVIOUS CYCLE
  // Copies of the last sample
  logic [26:0] scan_beat;
  logic [13:0] request;
  logic [153:0] coordinate;

  assign scan_beat  = {scan_x, scan_y, scan_sof, scan_eol, scan_eof};
  assign request    = {mesh_req_row, mesh_req_burst};
  assign coordinate = {coord_u, coord_v, coord_sof, coord_eol, coord_eof, coord_poison};

  logic scan_wait_reg;
  logic request_wait_reg;
  logic coord_wait_reg;
  logic [26:0] scan_beat_reg;
  logic [13:0] request_reg;
  logic [153:0] coordinate_reg;

  always_ff @(posedge clk) begin
    scan_beat_reg  <= scan_beat;
    request_reg    <= request;
    coordinate_reg <= coordinate;
    if (!rst_n) begin
      scan_wait_reg    <= 1'b0;
      request_wait_reg <= 1'b0;
      coord_wait_reg   <= 1'b0;
    end else begin
      scan_wait_reg    <= scan_valid && !scan_ready;
      request_wait_reg <= mesh_req_valid && !mesh_req_ready;
      coord_wait_reg   <= coord_valid && !coord_ready;
    end
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !mesh_req_valid && !coord_valid && mesh_idle)
  else $error("atw_ldc_mesh: request, coordinate or busy flag in reset");

  // HANDSHAKES
  a_scan_held :
  assert property (@(posedge clk) disable iff (!rst_n) scan_wait_reg |->
      flush || (scan_valid && scan_beat == scan_beat_reg))
  else $error("atw_ldc_mesh: scan pixel dropped or changed before scan_ready");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) request_wait_reg |->
      mesh_req_valid && request == request_reg)
  else $error("atw_ldc_mesh: mesh request dropped or changed before mesh_req_ready");

  a_coord_held :
  assert property (@(posedge clk) disable iff (!rst_n) coord_wait_reg |->
      flush || (coord_valid && coordinate == coordinate_reg))
  else $error("atw_ldc_mesh: coordinate dropped or changed before coord_ready");

  // FLUSH
  a_no_request_from_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush && (!mesh_req_valid || req_fire) |=>
      !mesh_req_valid)
  else $error("atw_ldc_mesh: new mesh request during flush");

  a_scan_drained_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> scan_ready)
  else $error("atw_ldc_mesh: scan not accepted during flush");

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_idle |->
      outstanding == 0 && !mesh_req_valid && !coord_valid)
  else $error("atw_ldc_mesh: idle with %0d bursts outstanding or output pending", outstanding);

  // MESH READS
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding >= 0 &&
      outstanding <= BURST_LIMIT)
  else $error("atw_ldc_mesh: %0d mesh bursts outstanding", outstanding);

  a_beat_only_when_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_data_valid |-> outstanding != 0)
  else $error("atw_ldc_mesh: mesh beat with no burst outstanding");

  a_last_beat_position :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_data_valid |->
      mesh_data_last == (beat == BEATS - 1))
  else $error("atw_ldc_mesh: mesh_data_last at beat %0d", beat);

  a_request_in_mesh :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_req_valid |->
      int'(mesh_req_row) < points_y && int'(mesh_req_burst) < bursts_per_row)
  else
    $error(
        "atw_ldc_mesh: request row %0d burst %0d outside the mesh", mesh_req_row, mesh_req_burst
    );

  a_request_order :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |->
      int'(mesh_req_row) == expected_row && int'(mesh_req_burst) == expected_burst)
  else
    $error(
        "atw_ldc_mesh: request row %0d burst %0d, expected %0d %0d",
        mesh_req_row,
        mesh_req_burst,
        expected_row,
        expected_burst
    );

  // BUFFERS
  a_staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stage_count_reg) <= STAGE_DEPTH)
  else $error("atw_ldc_mesh: staging buffer holds %0d points", stage_count_reg);

  a_ring_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_write && walk_read))
  else $error("atw_ldc_mesh: ring read and write in one cycle");

  a_cell_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) cell_push |-> cell_fifo_ready)
  else $error("atw_ldc_mesh: cell pushed into a full FIFO");

  a_column_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) column_valid_1 |->
      column_closes_1 == (column_index != 0) && column_line < int'(cfg_out_height))
  else
    $error(
        "atw_ldc_mesh: column %0d of line %0d closes %0b",
        column_index,
        column_line,
        column_closes_1
    );

  a_column_fy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) column_valid_1 |-> fy_copies_match)
  else $error("atw_ldc_mesh: fy copies %h at line %0d", fy_copies, column_line);

  a_column_stage_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      int'(cell_fifo_level) + columns_closing <= int'(cell_reserved))
  else
    $error(
        "atw_ldc_mesh: %0d cells queued and %0d in the column stage, %0d reserved",
        cell_fifo_level,
        columns_closing,
        cell_reserved
    );

  a_column_stage_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=>
      !column_valid_1 && !column_valid_2 && !column_valid_3 && !column_valid_4)
  else $error("atw_ldc_mesh: column stage holds a column after flush");

  a_column_value_follows_step :
  assert property (@(posedge clk) disable iff (!rst_n || flush) column_valid_3 |=> column_valid_4)
  else $error("atw_ldc_mesh: column lost between the step and the column value");

  a_cell_matches_pixel :
  assert property (@(posedge clk) disable iff (!rst_n || flush) cell_pop |->
      int'(scan_y) == cell_line && (int'(scan_x) >> spacing_log2) == cell_index)
  else
    $error(
        "atw_ldc_mesh: pixel (%0d, %0d) took cell %0d of line %0d",
        scan_x,
        scan_y,
        cell_index,
        cell_line
    );

  a_cell_pop_has_cell :
  assert property (@(posedge clk) disable iff (!rst_n) cell_pop |-> cell_valid)
  else $error("atw_ldc_mesh: pixel entered a cell before its corners");

  a_output_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sum_valid_reg |-> out_fifo_ready)
  else $error("atw_ldc_mesh: coordinate pushed into a full output FIFO");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit_reg) <= OUT_DEPTH)
  else $error("atw_ldc_mesh: %0d pixels in flight", credit_reg);

  a_take_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !flush && scan_valid)
  else $error("atw_ldc_mesh: pixel taken outside a frame");

  // OUTPUT ORDER
  a_raster_flags :
  assert property (@(posedge clk) disable iff (!rst_n || flush) coord_pop |->
      coord_sof == (out_x == 0 && out_y == 0) &&
      coord_eol == (out_x == int'(cfg_out_width) - 1) &&
      coord_eof == (out_x == int'(cfg_out_width) - 1 && out_y == int'(cfg_out_height) - 1))
  else
    $error(
        "atw_ldc_mesh: flags sof %0b eol %0b eof %0b at (%0d, %0d)",
        coord_sof,
        coord_eol,
        coord_eof,
        out_x,
        out_y
    );

  a_no_pixel_past_frame :
  assert property (@(posedge clk) disable iff (!rst_n || flush) coord_pop |->
      out_y < int'(cfg_out_height))
  else $error("atw_ldc_mesh: coordinate after the last pixel of the frame");

endmodule

bind atw_ldc_mesh atw_ldc_mesh_chk #(
    .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
) u_atw_ldc_mesh_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_out_width  (cfg_out_width),
    .cfg_out_height (cfg_out_height),
    .cfg_grid_log2  (cfg_grid_log2),
    .frame_start    (frame_start),
    .flush          (flush),
    .scan_valid     (scan_valid),
    .scan_ready     (scan_ready),
    .scan_x         (scan_x),
    .scan_y         (scan_y),
    .scan_sof       (scan_sof),
    .scan_eol       (scan_eol),
    .scan_eof       (scan_eof),
    .mesh_req_valid (mesh_req_valid),
    .mesh_req_ready (mesh_req_ready),
    .mesh_req_row   (mesh_req_row),
    .mesh_req_burst (mesh_req_burst),
    .mesh_data_valid(mesh_data_valid),
    .mesh_data_last (mesh_data_last),
    .coord_valid    (coord_valid),
    .coord_ready    (coord_ready),
    .coord_u        (coord_u),
    .coord_v        (coord_v),
    .coord_sof      (coord_sof),
    .coord_eol      (coord_eol),
    .coord_eof      (coord_eof),
    .coord_poison   (coord_poison),
    .mesh_idle      (mesh_idle),
    .take           (take),
    .cell_pop       (cell_pop),
    .cell_valid     (cell_valid),
    .credit_reg     (credit_reg),
    .sum_valid_reg  (sum_valid_reg),
    .out_fifo_ready (out_fifo_ready),
    .stage_count_reg(u_rows.stage_count_reg),
    .cell_push      (u_rows.cell_push),
    .cell_fifo_ready(u_rows.cell_fifo_ready),
    .ring_write     (u_rows.ring_write),
    .walk_read      (u_rows.walk_read),
    .column_valid_1 (u_rows.column_valid_1_reg),
    .column_closes_1(u_rows.column_closes_1_reg),
    .column_valid_2 (u_rows.column_valid_2_reg),
    .column_closes_2(u_rows.column_closes_2_reg),
    .column_valid_3 (u_rows.column_valid_3_reg),
    .column_closes_3(u_rows.column_closes_3_reg),
    .column_valid_4 (u_rows.column_valid_4_reg),
    .column_closes_4(u_rows.column_closes_4_reg),
    .fy_gx          (u_rows.gen_field[0].fy_1_reg),
    .fy_gy          (u_rows.gen_field[1].fy_1_reg),
    .fy_rx          (u_rows.gen_field[2].fy_1_reg),
    .fy_ry          (u_rows.gen_field[3].fy_1_reg),
    .fy_bx          (u_rows.gen_field[4].fy_1_reg),
    .fy_by          (u_rows.gen_field[5].fy_1_reg),
    .cell_reserved  (u_rows.cell_reserved_reg),
    .cell_fifo_level(u_rows.cell_fifo_level)
);
