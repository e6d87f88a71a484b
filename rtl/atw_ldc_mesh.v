// Mesh unit: per-pixel source coordinates of R, G and B from the distortion mesh.
`include "atw_ldc_defines.vh"

module atw_ldc_mesh #(
    parameter AXI_DATA_WIDTH = 128
) (
    input clk,
    input rst_n,

    input [    `ATW_LDC_COORD_W-1:0] cfg_out_width,
    input [    `ATW_LDC_COORD_W-1:0] cfg_out_height,
    input [`ATW_LDC_GRID_LOG2_W-1:0] cfg_grid_log2,

    input frame_start,
    input flush,

    // Scan
    input                         scan_valid,
    output                        scan_ready,
    // Only x within the cell is taken from the scan. The cells arrive in raster
    // order from the row walker, with fy already applied to their columns.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [`ATW_LDC_COORD_W-1:0] scan_x,
    input  [`ATW_LDC_COORD_W-1:0] scan_y,
    /* verilator lint_on UNUSEDSIGNAL */
    input                         scan_sof,
    input                         scan_eol,
    input                         scan_eof,

    // Mesh reads
    output                             mesh_req_valid,
    input                              mesh_req_ready,
    output [  `ATW_LDC_MESH_ROW_W-1:0] mesh_req_row,
    output [`ATW_LDC_MESH_BURST_W-1:0] mesh_req_burst,
    input                              mesh_data_valid,
    // Reserved bits of the mesh record are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [       AXI_DATA_WIDTH-1:0] mesh_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input                              mesh_data_error,
    input                              mesh_data_last,

    // Source coordinates
    output                                        coord_valid,
    input                                         coord_ready,
    output [`ATW_LDC_CHANNELS*`ATW_LDC_POS_W-1:0] coord_u,
    output [`ATW_LDC_CHANNELS*`ATW_LDC_POS_W-1:0] coord_v,
    output                                        coord_sof,
    output                                        coord_eol,
    output                                        coord_eof,
    output                                        coord_poison,

    output mesh_idle
);

  localparam integer GPOS_W = `ATW_LDC_GPOS_W;
  localparam integer OFFSET_W = `ATW_LDC_OFFSET_W;
  localparam integer POS_W = `ATW_LDC_POS_W;
  localparam integer GPOS_COLUMN_W = GPOS_W + 7;
  localparam integer OFFSET_COLUMN_W = OFFSET_W + 7;
  localparam integer COLUMN_SET_W = 2 * GPOS_COLUMN_W + 4 * OFFSET_COLUMN_W;
  localparam integer CELL_W = 2 * COLUMN_SET_W;
  localparam integer COORD3_W = `ATW_LDC_CHANNELS * POS_W;
  localparam integer LERP_STAGES = 7;
  localparam integer OUT_DEPTH = 16;  // covers the pipeline, so it never stalls
  localparam integer CREDIT_W = 5;
  localparam integer OUT_ENTRY_W = 2 * COORD3_W + 4;

  localparam [31:0] OUT_DEPTH_VALUE = OUT_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_FULL = OUT_DEPTH_VALUE[CREDIT_W-1:0];

  // Column value layout
  localparam integer COLUMN_GX = 0;
  localparam integer COLUMN_GY = GPOS_COLUMN_W;
  localparam integer COLUMN_RX = 2 * GPOS_COLUMN_W;
  localparam integer COLUMN_RY = 2 * GPOS_COLUMN_W + OFFSET_COLUMN_W;
  localparam integer COLUMN_BX = 2 * GPOS_COLUMN_W + 2 * OFFSET_COLUMN_W;
  localparam integer COLUMN_BY = 2 * GPOS_COLUMN_W + 3 * OFFSET_COLUMN_W;

  // ROWS AND CELLS
  wire              cell_valid;
  wire              cell_pop;
  wire [CELL_W-1:0] cell_data;
  wire              cell_poison;
  wire              rows_idle;

  atw_ldc_mesh_rows #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH)
  ) u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_out_width  (cfg_out_width),
      .cfg_out_height (cfg_out_height),
      .cfg_grid_log2  (cfg_grid_log2),
      .frame_start    (frame_start),
      .flush          (flush),
      .mesh_req_valid (mesh_req_valid),
      .mesh_req_ready (mesh_req_ready),
      .mesh_req_row   (mesh_req_row),
      .mesh_req_burst (mesh_req_burst),
      .mesh_data_valid(mesh_data_valid),
      .mesh_data      (mesh_data),
      .mesh_data_error(mesh_data_error),
      .mesh_data_last (mesh_data_last),
      .m_cell_valid   (cell_valid),
      .m_cell_ready   (cell_pop),
      .m_cell_data    (cell_data),
      .m_cell_poison  (cell_poison),
      .rows_idle      (rows_idle)
  );

  // SCAN INTAKE
  // A pixel that enters a cell takes that cell's columns from the cell FIFO,
  // so it waits for them. Credits count pixels in the pipeline and the output
  // FIFO, so that a pixel is taken only when its output entry is free.
  reg running_reg;
  reg cell_entry_reg;  // the next pixel has fx = 0
  reg [CREDIT_W-1:0] credit_reg;
  reg [5:0] cell_mask_reg;
  reg [2:0] grid_log2_reg;

  wire take_ok = running_reg && (credit_reg != CREDIT_FULL) && (!cell_entry_reg || cell_valid);
  wire take = scan_valid && take_ok && !flush;
  wire coord_pop;

  assign scan_ready = flush || take_ok;
  assign cell_pop   = take && cell_entry_reg;

  reg [5:0] cell_mask_next;

  always @(*) begin
    case (cfg_grid_log2)
      3'd5: cell_mask_next = 6'h1F;
      3'd6: cell_mask_next = 6'h3F;
      default: cell_mask_next = 6'h0F;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg    <= 1'b0;
      cell_entry_reg <= 1'b1;
      credit_reg     <= {CREDIT_W{1'b0}};
      cell_mask_reg  <= 6'h0F;
      grid_log2_reg  <= 3'd4;
    end else begin
      cell_mask_reg <= cell_mask_next;
      grid_log2_reg <= cfg_grid_log2;

      if (flush) begin
        running_reg <= 1'b0;
      end else if (frame_start) begin
        running_reg <= 1'b1;
      end else if (take && scan_eof) begin
        running_reg <= 1'b0;
      end

      if (flush || frame_start) begin
        cell_entry_reg <= 1'b1;
      end else if (take) begin
        cell_entry_reg <= scan_eol || ((scan_x[5:0] & cell_mask_reg) == cell_mask_reg);
      end

      if (flush) begin
        credit_reg <= {CREDIT_W{1'b0}};
      end else begin
        credit_reg <= credit_reg + {{(CREDIT_W - 1) {1'b0}}, take}
            - {{(CREDIT_W - 1) {1'b0}}, coord_pop};
      end
    end
  end

  // PIXEL STAGE
  reg              pixel_valid_reg;
  reg [       5:0] pixel_fx_reg;
  reg [       3:0] pixel_flags_reg;  // poison, eof, eol, sof
  reg [CELL_W-1:0] columns_reg;
  reg              columns_poison_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pixel_valid_reg <= 1'b0;
    end else begin
      pixel_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (cell_pop) begin
      columns_reg        <= cell_data;
      columns_poison_reg <= cell_poison;
    end
    if (take) begin
      pixel_fx_reg <= scan_x[5:0] & cell_mask_reg;
    end
  end

  // The poison of a new cell is read from the FIFO, not from columns_reg,
  // which loads in the same edge.
  always @(posedge clk) begin
    if (take) begin
      pixel_flags_reg <= {
        cell_entry_reg ? cell_poison : columns_poison_reg, scan_eof, scan_eol, scan_sof
      };
    end
  end

  // FIELD INTERPOLATION
  wire [COLUMN_SET_W-1:0] left = columns_reg[0+:COLUMN_SET_W];
  wire [COLUMN_SET_W-1:0] right = columns_reg[COLUMN_SET_W+:COLUMN_SET_W];

  wire [GPOS_W-1:0] gx;
  wire [GPOS_W-1:0] gy;
  wire [OFFSET_W-1:0] rx;
  wire [OFFSET_W-1:0] ry;
  wire [OFFSET_W-1:0] bx;
  wire [OFFSET_W-1:0] by;

  atw_ldc_mesh_lerp #(
      .FIELD_W(GPOS_W)
  ) u_lerp_gx (
      .clk      (clk),
      .grid_log2(grid_log2_reg),
      .fx       (pixel_fx_reg),
      .column0  (left[COLUMN_GX+:GPOS_COLUMN_W]),
      .column1  (right[COLUMN_GX+:GPOS_COLUMN_W]),
      .value    (gx)
  );

  atw_ldc_mesh_lerp #(
      .FIELD_W(GPOS_W)
  ) u_lerp_gy (
      .clk      (clk),
      .grid_log2(grid_log2_reg),
      .fx       (pixel_fx_reg),
      .column0  (left[COLUMN_GY+:GPOS_COLUMN_W]),
      .column1  (right[COLUMN_GY+:GPOS_COLUMN_W]),
      .value    (gy)
  );

  atw_ldc_mesh_lerp #(
      .FIELD_W(OFFSET_W)
  ) u_lerp_rx (
      .clk      (clk),
      .grid_log2(grid_log2_reg),
      .fx       (pixel_fx_reg),
      .column0  (left[COLUMN_RX+:OFFSET_COLUMN_W]),
      .column1  (right[COLUMN_RX+:OFFSET_COLUMN_W]),
      .value    (rx)
  );

  atw_ldc_mesh_lerp #(
      .FIELD_W(OFFSET_W)
  ) u_lerp_ry (
      .clk      (clk),
      .grid_log2(grid_log2_reg),
      .fx       (pixel_fx_reg),
      .column0  (left[COLUMN_RY+:OFFSET_COLUMN_W]),
      .column1  (right[COLUMN_RY+:OFFSET_COLUMN_W]),
      .value    (ry)
  );

  atw_ldc_mesh_lerp #(
      .FIELD_W(OFFSET_W)
  ) u_lerp_bx (
      .clk      (clk),
      .grid_log2(grid_log2_reg),
      .fx       (pixel_fx_reg),
      .column0  (left[COLUMN_BX+:OFFSET_COLUMN_W]),
      .column1  (right[COLUMN_BX+:OFFSET_COLUMN_W]),
      .value    (bx)
  );

  atw_ldc_mesh_lerp #(
      .FIELD_W(OFFSET_W)
  ) u_lerp_by (
      .clk      (clk),
      .grid_log2(grid_log2_reg),
      .fx       (pixel_fx_reg),
      .column0  (left[COLUMN_BY+:OFFSET_COLUMN_W]),
      .column1  (right[COLUMN_BY+:OFFSET_COLUMN_W]),
      .value    (by)
  );

  // PIXEL FLAGS DELAY
  reg     [LERP_STAGES-1:0] delay_valid_reg;
  reg     [            3:0] delay_flags_reg [0:LERP_STAGES-1];
  integer                   stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      delay_valid_reg <= {LERP_STAGES{1'b0}};
    end else begin
      delay_valid_reg <= {delay_valid_reg[LERP_STAGES-2:0], pixel_valid_reg};
    end
  end

  always @(posedge clk) begin
    delay_flags_reg[0] <= pixel_flags_reg;
    for (stage = 1; stage < LERP_STAGES; stage = stage + 1) begin
      delay_flags_reg[stage] <= delay_flags_reg[stage-1];
    end
  end

  // CHANNEL SUMS
  reg              sum_valid_reg;
  reg  [POS_W-1:0] u_red_reg;
  reg  [POS_W-1:0] v_red_reg;
  reg  [POS_W-1:0] u_green_reg;
  reg  [POS_W-1:0] v_green_reg;
  reg  [POS_W-1:0] u_blue_reg;
  reg  [POS_W-1:0] v_blue_reg;
  reg  [      3:0] sum_flags_reg;

  wire [POS_W-1:0] gx_wide = {gx[GPOS_W-1], gx};
  wire [POS_W-1:0] gy_wide = {gy[GPOS_W-1], gy};
  wire [POS_W-1:0] rx_wide = {{(POS_W - OFFSET_W) {rx[OFFSET_W-1]}}, rx};
  wire [POS_W-1:0] ry_wide = {{(POS_W - OFFSET_W) {ry[OFFSET_W-1]}}, ry};
  wire [POS_W-1:0] bx_wide = {{(POS_W - OFFSET_W) {bx[OFFSET_W-1]}}, bx};
  wire [POS_W-1:0] by_wide = {{(POS_W - OFFSET_W) {by[OFFSET_W-1]}}, by};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= delay_valid_reg[LERP_STAGES-1];
    end
  end

  always @(posedge clk) begin
    u_red_reg     <= gx_wide + rx_wide;
    v_red_reg     <= gy_wide + ry_wide;
    u_green_reg   <= gx_wide;
    v_green_reg   <= gy_wide;
    u_blue_reg    <= gx_wide + bx_wide;
    v_blue_reg    <= gy_wide + by_wide;
    sum_flags_reg <= delay_flags_reg[LERP_STAGES-1];
  end

  // OUTPUT FIFO
  // Cleared by flush through its reset. Its level is read only by the bound
  // checker, and its s_ready is always high here because of the credits.
  wire                           out_fifo_rst_n = rst_n && !flush;
  wire                           out_valid;
  wire [        OUT_ENTRY_W-1:0] out_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           out_fifo_ready;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  atw_fifo #(
      .WIDTH(OUT_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(out_fifo_rst_n),
      .s_valid(sum_valid_reg),
      .s_ready(out_fifo_ready),
      .s_data({
        sum_flags_reg, v_blue_reg, v_green_reg, v_red_reg, u_blue_reg, u_green_reg, u_red_reg
      }),
      .m_valid(out_valid),
      .m_ready(coord_ready),
      .m_data(out_entry),
      .level(out_fifo_level)
  );

  assign coord_pop    = out_valid && coord_ready;
  assign coord_valid  = out_valid;
  assign coord_u      = out_entry[0+:COORD3_W];
  assign coord_v      = out_entry[COORD3_W+:COORD3_W];
  assign coord_sof    = out_entry[2*COORD3_W];
  assign coord_eol    = out_entry[2*COORD3_W+1];
  assign coord_eof    = out_entry[2*COORD3_W+2];
  assign coord_poison = out_entry[2*COORD3_W+3];

  // IDLE
  reg mesh_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mesh_idle_reg <= 1'b1;
    end else begin
      mesh_idle_reg <= rows_idle && !running_reg && (credit_reg == {CREDIT_W{1'b0}});
    end
  end

  assign mesh_idle = mesh_idle_reg;

endmodule
