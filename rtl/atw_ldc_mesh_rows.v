// Mesh row reads, the three-row ring and the column values of every cell in raster order.
`include "atw_ldc_defines.vh"

module atw_ldc_mesh_rows #(
    parameter AXI_DATA_WIDTH = 128
) (
    input clk,
    input rst_n,

    input [    `ATW_LDC_COORD_W-1:0] cfg_out_width,
    input [    `ATW_LDC_COORD_W-1:0] cfg_out_height,
    input [`ATW_LDC_GRID_LOG2_W-1:0] cfg_grid_log2,

    input frame_start,
    input flush,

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

    // Cells, each the left and right column values of the six fields
    output                                                     m_cell_valid,
    input                                                      m_cell_ready,
    output [4*(`ATW_LDC_GPOS_W+7)+8*(`ATW_LDC_OFFSET_W+7)-1:0] m_cell_data,
    output                                                     m_cell_poison,

    output rows_idle
);

  localparam integer GPOS_W = `ATW_LDC_GPOS_W;
  localparam integer OFFSET_W = `ATW_LDC_OFFSET_W;
  localparam integer PACKED_W = 2 * GPOS_W + 4 * OFFSET_W;  // point fields without reserved bits
  localparam integer CELL_W = 4 * (GPOS_W + 7) + 8 * (OFFSET_W + 7);  // two column values
  localparam integer ROW_W = `ATW_LDC_MESH_ROW_W;
  localparam integer BURST_W = `ATW_LDC_MESH_BURST_W;
  localparam integer COORD_W = `ATW_LDC_COORD_W;
  localparam integer RECORD_W = `ATW_LDC_POINT_W;
  localparam integer BURST_LIMIT = 16;  // mesh bursts in flight
  localparam integer OUTSTANDING_W = 5;
  localparam integer RING_DEPTH = 512;
  localparam integer RING_ADDRESS_W = 9;
  localparam integer ROW_BURSTS = 33;  // poison flags per ring slot
  localparam integer STAGE_DEPTH = 40;
  localparam integer STAGE_POINTER_W = 6;
  localparam integer CELL_DEPTH = 4;
  localparam integer CELL_LEVEL_W = 3;

  // Two points arrive per beat at 256 bits while the ring takes one per
  // clock, so every burst in flight may leave two points behind in the
  // staging buffer. Requests reserve that room before they are made.
  localparam [0:0] TWO_POINT_BEATS = (AXI_DATA_WIDTH == 256) ? 1'b1 : 1'b0;

  localparam [31:0] STAGE_LAST_VALUE = STAGE_DEPTH - 1;
  localparam [31:0] STAGE_FULL_VALUE = STAGE_DEPTH;
  localparam [31:0] BURST_LIMIT_VALUE = BURST_LIMIT;
  localparam [31:0] CELL_FULL_VALUE = CELL_DEPTH;
  localparam [STAGE_POINTER_W-1:0] STAGE_LAST = STAGE_LAST_VALUE[STAGE_POINTER_W-1:0];
  localparam [STAGE_POINTER_W:0] STAGE_FULL = STAGE_FULL_VALUE[STAGE_POINTER_W:0];
  localparam [OUTSTANDING_W-1:0] BURSTS_FULL = BURST_LIMIT_VALUE[OUTSTANDING_W-1:0];
  localparam [CELL_LEVEL_W-1:0] CELL_FULL = CELL_FULL_VALUE[CELL_LEVEL_W-1:0];

  // RECORD FIELDS
  // Reserved bits of the record are dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function [PACKED_W-1:0] pack_point;
    input [RECORD_W-1:0] record;
    begin
      pack_point = {
        record[`ATW_LDC_POINT_BY+:OFFSET_W],
        record[`ATW_LDC_POINT_BX+:OFFSET_W],
        record[`ATW_LDC_POINT_RY+:OFFSET_W],
        record[`ATW_LDC_POINT_RX+:OFFSET_W],
        record[`ATW_LDC_POINT_GY+:GPOS_W],
        record[`ATW_LDC_POINT_GX+:GPOS_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [RING_ADDRESS_W-1:0] slot_base;
    input [1:0] slot;
    begin
      case (slot)
        2'd1: slot_base = 9'd129;
        2'd2: slot_base = 9'd258;
        default: slot_base = 9'd0;
      endcase
    end
  endfunction

  function [1:0] slot_after;
    input [1:0] slot;
    begin
      slot_after = (slot == 2'd2) ? 2'd0 : slot + 2'd1;
    end
  endfunction

  // GEOMETRY
  reg  [COORD_W-1:0] last_column_reg;  // NX - 1
  reg  [COORD_W-1:0] last_row_reg;  // NY - 1
  reg  [BURST_W-1:0] last_burst_reg;
  reg  [COORD_W-1:0] last_line_reg;
  reg  [        5:0] cell_mask_reg;  // S - 1

  wire [COORD_W-1:0] width_less_one = cfg_out_width - 1'b1;
  wire [COORD_W-1:0] height_less_one = cfg_out_height - 1'b1;
  reg  [COORD_W-1:0] cells_x_less_one;
  reg  [COORD_W-1:0] cells_y_less_one;
  reg  [        5:0] cell_mask;

  always @(*) begin
    case (cfg_grid_log2)
      3'd5: begin
        cells_x_less_one = width_less_one >> 5;
        cells_y_less_one = height_less_one >> 5;
        cell_mask        = 6'h1F;
      end
      3'd6: begin
        cells_x_less_one = width_less_one >> 6;
        cells_y_less_one = height_less_one >> 6;
        cell_mask        = 6'h3F;
      end
      default: begin
        cells_x_less_one = width_less_one >> 4;
        cells_y_less_one = height_less_one >> 4;
        cell_mask        = 6'h0F;
      end
    endcase
  end

  wire [COORD_W-1:0] last_column = cells_x_less_one + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_column_reg <= {COORD_W{1'b0}};
      last_row_reg    <= {COORD_W{1'b0}};
      last_burst_reg  <= {BURST_W{1'b0}};
      last_line_reg   <= {COORD_W{1'b0}};
      cell_mask_reg   <= 6'h0F;
    end else begin
      last_column_reg <= last_column;
      last_row_reg    <= cells_y_less_one + 1'b1;
      last_burst_reg  <= last_column[ROW_W-1:2];
      last_line_reg   <= height_less_one;
      cell_mask_reg   <= cell_mask;
    end
  end

  // RING PORT
  wire [PACKED_W-1:0] stage_head_data;
  wire ring_write;
  wire walk_read;
  reg [RING_ADDRESS_W-1:0] ring_address;
  // The ring word keeps the record's width, and its top bits are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECORD_W-1:0] ring_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  atw_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RECORD_W)
  ) u_ring (
      .clk       (clk),
      .enable    (ring_write || walk_read),
      .write     (ring_write),
      .address   (ring_address),
      .write_data({{(RECORD_W - PACKED_W) {1'b0}}, stage_head_data}),
      .read_data (ring_read_data)
  );

  // WALK STATE
  reg walk_active_reg;
  reg [COORD_W-1:0] walk_line_reg;
  reg [ROW_W-1:0] walk_row_reg;
  reg [1:0] walk_slot_reg;
  reg [ROW_W-1:0] walk_column_reg;
  reg walk_lower_reg;  // reading row j + 1 of the column

  // REQUESTS
  reg req_valid_reg;
  reg [ROW_W-1:0] req_row_reg;
  reg [BURST_W-1:0] req_burst_reg;
  reg [ROW_W-1:0] next_row_reg;
  reg [BURST_W-1:0] next_burst_reg;
  reg [1:0] next_slot_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg [STAGE_POINTER_W:0] stage_count_reg;

  wire req_fire = req_valid_reg && mesh_req_ready;
  wire burst_done = mesh_data_valid && mesh_data_last;
  wire [OUTSTANDING_W-1:0] requested = outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, req_valid_reg};
  wire [STAGE_POINTER_W:0] bursts_after = {2'b00, requested} + 1'b1;
  wire [STAGE_POINTER_W+1:0] stage_growth = TWO_POINT_BEATS ? {bursts_after, 1'b0} :
      {(STAGE_POINTER_W + 2) {1'b0}};
  wire [STAGE_POINTER_W+1:0] stage_reserved = {1'b0, stage_count_reg} + stage_growth
      + {{STAGE_POINTER_W{1'b0}}, 2'd2};
  wire rows_remain = ({4'd0, next_row_reg} <= last_row_reg);
  wire row_allowed = ({1'b0, next_row_reg} <= {1'b0, walk_row_reg} + {{(ROW_W - 1) {1'b0}}, 2'd2});
  wire burst_room = (requested < BURSTS_FULL);
  wire stage_room = (stage_reserved <= {1'b0, STAGE_FULL});
  wire req_load = walk_active_reg && !flush && rows_remain && row_allowed && burst_room
      && stage_room && (!req_valid_reg || req_fire);
  wire next_row_end = (next_burst_reg == last_burst_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg   <= 1'b0;
      next_row_reg    <= {ROW_W{1'b0}};
      next_burst_reg  <= {BURST_W{1'b0}};
      next_slot_reg   <= 2'd0;
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (req_load) begin
        req_valid_reg <= 1'b1;
      end else if (req_fire) begin
        req_valid_reg <= 1'b0;
      end

      if (frame_start) begin
        next_row_reg   <= {ROW_W{1'b0}};
        next_burst_reg <= {BURST_W{1'b0}};
        next_slot_reg  <= 2'd0;
      end else if (req_load) begin
        if (next_row_end) begin
          next_row_reg   <= next_row_reg + 1'b1;
          next_burst_reg <= {BURST_W{1'b0}};
          next_slot_reg  <= slot_after(next_slot_reg);
        end else begin
          next_burst_reg <= next_burst_reg + 1'b1;
        end
      end

      // A request held when flush rises stays until fetch takes it, and every
      // burst taken returns, so the count runs on through the flush.
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, req_fire}
          - {{(OUTSTANDING_W - 1) {1'b0}}, burst_done};
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      req_row_reg   <= next_row_reg;
      req_burst_reg <= next_burst_reg;
    end
  end

  assign mesh_req_valid = req_valid_reg;
  assign mesh_req_row   = req_row_reg;
  assign mesh_req_burst = req_burst_reg;

  // ARRIVAL ORDER
  reg  [BURST_W-1:0] arrive_burst_reg;
  reg  [  ROW_W-1:0] arrive_column_reg;
  reg  [        1:0] arrive_slot_reg;
  reg  [  ROW_W-1:0] rows_arrived_reg;

  wire               beat_taken = mesh_data_valid && !flush;
  wire [  ROW_W-1:0] beat_columns;
  wire               arrive_row_end = burst_done && (arrive_burst_reg == last_burst_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_burst_reg  <= {BURST_W{1'b0}};
      arrive_column_reg <= {ROW_W{1'b0}};
      arrive_slot_reg   <= 2'd0;
      rows_arrived_reg  <= {ROW_W{1'b0}};
    end else if (frame_start) begin
      arrive_burst_reg  <= {BURST_W{1'b0}};
      arrive_column_reg <= {ROW_W{1'b0}};
      arrive_slot_reg   <= 2'd0;
      rows_arrived_reg  <= {ROW_W{1'b0}};
    end else if (beat_taken) begin
      if (arrive_row_end) begin
        arrive_burst_reg  <= {BURST_W{1'b0}};
        arrive_column_reg <= {ROW_W{1'b0}};
        arrive_slot_reg   <= slot_after(arrive_slot_reg);
        rows_arrived_reg  <= rows_arrived_reg + 1'b1;
      end else begin
        if (mesh_data_last) begin
          arrive_burst_reg <= arrive_burst_reg + 1'b1;
        end
        arrive_column_reg <= arrive_column_reg + beat_columns;
      end
    end
  end

  // POINTS OF A BEAT
  reg [PACKED_W-1:0] point_first;
  reg [PACKED_W-1:0] point_second;
  reg point_first_valid;
  reg point_second_valid;

  generate
    if (AXI_DATA_WIDTH == 256) begin : gen_two_points
      wire [ROW_W-1:0] second_column = arrive_column_reg + 1'b1;

      assign beat_columns = {{(ROW_W - 2) {1'b0}}, 2'd2};

      always @(*) begin
        point_first        = pack_point(mesh_data[0+:RECORD_W]);
        point_second       = pack_point(mesh_data[RECORD_W+:RECORD_W]);
        point_first_valid  = beat_taken && ({4'd0, arrive_column_reg} <= last_column_reg);
        point_second_valid = beat_taken && ({4'd0, second_column} <= last_column_reg);
      end
    end else if (AXI_DATA_WIDTH == 128) begin : gen_one_point
      assign beat_columns = {{(ROW_W - 1) {1'b0}}, 1'b1};

      always @(*) begin
        point_first        = pack_point(mesh_data);
        point_second       = {PACKED_W{1'b0}};
        point_first_valid  = beat_taken && ({4'd0, arrive_column_reg} <= last_column_reg);
        point_second_valid = 1'b0;
      end
    end else begin : gen_half_point
      reg                      odd_beat_reg;
      reg [AXI_DATA_WIDTH-1:0] low_half_reg;

      always @(posedge clk) begin
        if (!rst_n || frame_start) begin
          odd_beat_reg <= 1'b0;
        end else if (beat_taken) begin
          odd_beat_reg <= !odd_beat_reg;
        end
      end

      // Reserved bits of the mesh record are ignored.
      /* verilator lint_off UNUSEDSIGNAL */
      always @(posedge clk) begin
        if (beat_taken && !odd_beat_reg) begin
          low_half_reg <= mesh_data;
        end
      end
      /* verilator lint_on UNUSEDSIGNAL */

      assign beat_columns = {{(ROW_W - 1) {1'b0}}, odd_beat_reg};

      always @(*) begin
        point_first = pack_point({mesh_data, low_half_reg});
        point_second = {PACKED_W{1'b0}};
        point_first_valid  = beat_taken && odd_beat_reg
            && ({4'd0, arrive_column_reg} <= last_column_reg);
        point_second_valid = 1'b0;
      end
    end
  endgenerate

  // POISON FLAGS
  // One flag per burst of each ring slot. A flag is cleared when its burst is
  // requested and set by an error on any of the burst's beats. The walker
  // reads a row only after its last beat, so the flags are final by then.
  reg [3*ROW_BURSTS-1:0] poison_reg;

  wire [6:0] request_flag = {next_slot_reg, 5'd0} + {5'd0, next_slot_reg} + {1'b0, next_burst_reg};
  wire [6:0] arrive_flag = {arrive_slot_reg, 5'd0} + {5'd0, arrive_slot_reg}
      + {1'b0, arrive_burst_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= {(3 * ROW_BURSTS) {1'b0}};
    end else begin
      if (req_load) begin
        poison_reg[request_flag] <= 1'b0;
      end
      if (beat_taken && mesh_data_error) begin
        poison_reg[arrive_flag] <= 1'b1;
      end
    end
  end

  // STAGING BUFFER
  reg [PACKED_W-1:0] stage_data[0:STAGE_DEPTH-1];
  reg [STAGE_POINTER_W-1:0] stage_head_reg;
  reg [STAGE_POINTER_W-1:0] stage_tail_reg;

  wire [STAGE_POINTER_W-1:0] stage_tail_after = (stage_tail_reg == STAGE_LAST) ?
      {STAGE_POINTER_W{1'b0}} : stage_tail_reg + 1'b1;
  wire [STAGE_POINTER_W-1:0] stage_tail_second = (stage_tail_after == STAGE_LAST) ?
      {STAGE_POINTER_W{1'b0}} : stage_tail_after + 1'b1;
  wire [STAGE_POINTER_W-1:0] stage_head_after = (stage_head_reg == STAGE_LAST) ?
      {STAGE_POINTER_W{1'b0}} : stage_head_reg + 1'b1;
  wire [1:0] stage_pushes = {1'b0, point_first_valid} + {1'b0, point_second_valid};

  assign ring_write = (stage_count_reg != {(STAGE_POINTER_W + 1) {1'b0}}) && !flush;
  // Written as a compare per entry, because the depth is not a power of two
  // and a plain index could read past the last entry.
  reg     [PACKED_W-1:0] stage_head_word;
  integer                stage_entry;

  always @(*) begin
    stage_head_word = {PACKED_W{1'b0}};
    for (stage_entry = 0; stage_entry < STAGE_DEPTH; stage_entry = stage_entry + 1) begin
      if (stage_head_reg == stage_entry[STAGE_POINTER_W-1:0]) begin
        stage_head_word = stage_data[stage_entry];
      end
    end
  end

  assign stage_head_data = stage_head_word;

  always @(posedge clk) begin
    if (!rst_n || flush || frame_start) begin
      stage_head_reg  <= {STAGE_POINTER_W{1'b0}};
      stage_tail_reg  <= {STAGE_POINTER_W{1'b0}};
      stage_count_reg <= {(STAGE_POINTER_W + 1) {1'b0}};
    end else begin
      if (ring_write) begin
        stage_head_reg <= stage_head_after;
      end

      case (stage_pushes)
        2'd1: stage_tail_reg <= stage_tail_after;
        2'd2: stage_tail_reg <= stage_tail_second;
        default: stage_tail_reg <= stage_tail_reg;
      endcase

      stage_count_reg <= stage_count_reg + {{(STAGE_POINTER_W - 1) {1'b0}}, stage_pushes}
          - {{STAGE_POINTER_W{1'b0}}, ring_write};
    end
  end

  always @(posedge clk) begin
    if (point_first_valid) begin
      stage_data[stage_tail_reg] <= point_first;
    end
    if (point_second_valid) begin
      stage_data[stage_tail_after] <= point_second;
    end
  end

  // RING WRITES
  reg [ROW_W-1:0] write_column_reg;
  reg [      1:0] write_slot_reg;
  reg [ROW_W-1:0] rows_written_reg;

  always @(posedge clk) begin
    if (!rst_n || frame_start) begin
      write_column_reg <= {ROW_W{1'b0}};
      write_slot_reg   <= 2'd0;
      rows_written_reg <= {ROW_W{1'b0}};
    end else if (ring_write) begin
      if ({4'd0, write_column_reg} == last_column_reg) begin
        write_column_reg <= {ROW_W{1'b0}};
        write_slot_reg   <= slot_after(write_slot_reg);
        rows_written_reg <= rows_written_reg + 1'b1;
      end else begin
        write_column_reg <= write_column_reg + 1'b1;
      end
    end
  end

  // WALKER
  // Each output line reads columns 0 to NX - 1 of rows j and j + 1, and every
  // column after the first closes a cell. A cell takes its FIFO entry when
  // the first read of its column is made.
  reg [CELL_LEVEL_W-1:0] cell_reserved_reg;

  wire [ROW_W:0] rows_needed = {1'b0, walk_row_reg} + {{(ROW_W - 1) {1'b0}}, 2'd2};
  wire rows_in = ({1'b0, rows_arrived_reg} >= rows_needed)
      && ({1'b0, rows_written_reg} >= rows_needed);
  wire column_closes_cell = (walk_column_reg != {ROW_W{1'b0}});
  wire cell_room = (cell_reserved_reg != CELL_FULL);
  wire cell_pop = m_cell_valid && m_cell_ready;
  wire walk_column_end = ({4'd0, walk_column_reg} == last_column_reg);
  wire walk_cell_row_end = ((walk_line_reg[5:0] & cell_mask_reg) == cell_mask_reg);
  wire [1:0] read_slot = walk_lower_reg ? slot_after(walk_slot_reg) : walk_slot_reg;
  wire reserve = walk_read && !walk_lower_reg && column_closes_cell;

  assign walk_read = walk_active_reg && !flush && !ring_write && rows_in
      && (walk_lower_reg || !column_closes_cell || cell_room);

  always @(*) begin
    if (ring_write) begin
      ring_address = slot_base(write_slot_reg) + {1'b0, write_column_reg};
    end else begin
      ring_address = slot_base(read_slot) + {1'b0, walk_column_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active_reg <= 1'b0;
      walk_line_reg   <= {COORD_W{1'b0}};
      walk_row_reg    <= {ROW_W{1'b0}};
      walk_slot_reg   <= 2'd0;
      walk_column_reg <= {ROW_W{1'b0}};
      walk_lower_reg  <= 1'b0;
    end else if (frame_start) begin
      walk_active_reg <= 1'b1;
      walk_line_reg   <= {COORD_W{1'b0}};
      walk_row_reg    <= {ROW_W{1'b0}};
      walk_slot_reg   <= 2'd0;
      walk_column_reg <= {ROW_W{1'b0}};
      walk_lower_reg  <= 1'b0;
    end else if (walk_read) begin
      walk_lower_reg <= !walk_lower_reg;

      if (walk_lower_reg) begin
        if (walk_column_end) begin
          walk_column_reg <= {ROW_W{1'b0}};
          walk_line_reg   <= walk_line_reg + 1'b1;

          if (walk_line_reg == last_line_reg) begin
            walk_active_reg <= 1'b0;
          end

          if (walk_cell_row_end) begin
            walk_row_reg  <= walk_row_reg + 1'b1;
            walk_slot_reg <= slot_after(walk_slot_reg);
          end
        end else begin
          walk_column_reg <= walk_column_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || frame_start) begin
      cell_reserved_reg <= {CELL_LEVEL_W{1'b0}};
    end else begin
      cell_reserved_reg <= cell_reserved_reg + {{(CELL_LEVEL_W - 1) {1'b0}}, reserve}
          - {{(CELL_LEVEL_W - 1) {1'b0}}, cell_pop};
    end
  end

  // READ TAGS
  // Ring data is two cycles behind its read, and the tags follow it.
  wire [6:0] read_flag = {read_slot, 5'd0} + {5'd0, read_slot} + {1'b0, walk_column_reg[ROW_W-1:2]};

  reg [1:0] tag_valid_reg;
  reg [1:0] tag_lower_reg;
  reg [1:0] tag_closes_reg;
  reg [1:0] tag_poison_reg;
  reg [11:0] tag_fy_reg;  // fy of the output line, 6 bits a read

  wire [5:0] read_fy = walk_line_reg[5:0] & cell_mask_reg;

  // Written as a compare per flag, so a flag past the last burst reads 0.
  reg     read_poison;
  integer poison_entry;

  always @(*) begin
    read_poison = 1'b0;
    for (poison_entry = 0; poison_entry < 3 * ROW_BURSTS; poison_entry = poison_entry + 1) begin
      if (read_flag == poison_entry[6:0]) begin
        read_poison = poison_reg[poison_entry];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_valid_reg <= 2'b00;
    end else begin
      tag_valid_reg <= {tag_valid_reg[0], walk_read};
    end
  end

  always @(posedge clk) begin
    tag_lower_reg  <= {tag_lower_reg[0], walk_lower_reg};
    tag_closes_reg <= {tag_closes_reg[0], column_closes_cell};
    tag_poison_reg <= {tag_poison_reg[0], read_poison};
    tag_fy_reg     <= {tag_fy_reg[5:0], read_fy};
  end

  // COLUMN POINTS
  reg  [PACKED_W-1:0] upper_point_reg;
  reg                 upper_poison_reg;

  wire                read_arrives = tag_valid_reg[1];
  wire                column_arrives = read_arrives && tag_lower_reg[1];
  wire [PACKED_W-1:0] lower_point = ring_read_data[PACKED_W-1:0];
  wire                column_poison = upper_poison_reg || tag_poison_reg[1];

  always @(posedge clk) begin
    if (read_arrives && !tag_lower_reg[1]) begin
      upper_point_reg  <= ring_read_data[PACKED_W-1:0];
      upper_poison_reg <= tag_poison_reg[1];
    end
  end

  // COLUMN VALUES
  // (S - fy) F0 + fy F1 + S / 2 for each field of the column, F0 being the
  // upper point and F1 the lower. A column is read once per output line, so
  // the product runs at most once every two clocks and never per pixel.
  localparam integer FIELDS = 6;
  localparam integer GPOS_COLUMN_W = GPOS_W + 7;
  localparam integer OFFSET_COLUMN_W = OFFSET_W + 7;
  localparam integer COLUMN_SET_W = 2 * GPOS_COLUMN_W + 4 * OFFSET_COLUMN_W;

  reg                     column_valid_1_reg;
  reg                     column_closes_1_reg;
  reg                     column_poison_1_reg;
  reg                     column_valid_2_reg;
  reg                     column_closes_2_reg;
  reg                     column_poison_2_reg;
  reg                     column_valid_3_reg;
  reg                     column_closes_3_reg;
  reg                     column_poison_3_reg;
  reg                     column_valid_4_reg;
  reg                     column_closes_4_reg;
  reg                     column_poison_4_reg;
  reg  [             2:0] grid_log2_reg;
  wire [COLUMN_SET_W-1:0] column_value;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      column_valid_1_reg <= 1'b0;
      column_valid_2_reg <= 1'b0;
      column_valid_3_reg <= 1'b0;
      column_valid_4_reg <= 1'b0;
    end else begin
      column_valid_1_reg <= column_arrives;
      column_valid_2_reg <= column_valid_1_reg;
      column_valid_3_reg <= column_valid_2_reg;
      column_valid_4_reg <= column_valid_3_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grid_log2_reg <= 3'd4;
    end else begin
      grid_log2_reg <= cfg_grid_log2;
    end
  end

  always @(posedge clk) begin
    column_closes_1_reg <= tag_closes_reg[1];
    column_poison_1_reg <= column_poison;
    column_closes_2_reg <= column_closes_1_reg;
    column_poison_2_reg <= column_poison_1_reg;
    column_closes_3_reg <= column_closes_2_reg;
    column_poison_3_reg <= column_poison_2_reg;
    column_closes_4_reg <= column_closes_3_reg;
    column_poison_4_reg <= column_poison_3_reg;
  end

  genvar field;

  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : gen_field
      localparam integer FIELD_W = (field < 2) ? GPOS_W : OFFSET_W;
      localparam integer POINT_LSB = (field < 2) ? field * GPOS_W :
          2 * GPOS_W + (field - 2) * OFFSET_W;
      localparam integer COLUMN_W = FIELD_W + 7;
      localparam integer COLUMN_LSB = (field < 2) ? field * GPOS_COLUMN_W :
          2 * GPOS_COLUMN_W + (field - 2) * OFFSET_COLUMN_W;

      wire [ FIELD_W-1:0] upper = upper_point_reg[POINT_LSB+:FIELD_W];
      wire [ FIELD_W-1:0] lower = lower_point[POINT_LSB+:FIELD_W];

      // S / 2 is added here and becomes the S^2 / 2 of the final rounding.
      reg  [COLUMN_W-1:0] upper_scaled;

      always @(*) begin
        case (grid_log2_reg)
          3'd5: upper_scaled = {{2{upper[FIELD_W-1]}}, upper, 5'b10000};
          3'd6: upper_scaled = {upper[FIELD_W-1], upper, 6'b100000};
          default: upper_scaled = {{3{upper[FIELD_W-1]}}, upper, 4'b1000};
        endcase
      end

      // Stage 1: difference and scaled upper point
      // Each field keeps its own copy of fy. Synthesis would otherwise merge
      // the six into one register whose fan-out slows every product.
      (* keep *)
      reg [5:0] fy_1_reg;
      reg [COLUMN_W-1:0] base_1_reg;
      reg [FIELD_W:0] difference_1_reg;

      always @(posedge clk) begin
        fy_1_reg         <= tag_fy_reg[11:6];
        base_1_reg       <= upper_scaled;
        difference_1_reg <= {lower[FIELD_W-1], lower} - {upper[FIELD_W-1], upper};
      end

      // Stage 2: products of the two halves of the difference
      // Each product keeps its carry chain short. A single fy times
      // difference product, whole or split along fy, missed the clock.
      localparam integer LOW_W = (FIELD_W + 1) / 2;
      localparam integer HIGH_W = FIELD_W + 1 - LOW_W;
      localparam integer LOW_PRODUCT_W = LOW_W + 6;
      localparam integer HIGH_PRODUCT_W = HIGH_W + 6;  // also the step above LOW_W

      reg [COLUMN_W-1:0] base_2_reg;
      reg [LOW_PRODUCT_W-1:0] low_product_2_reg;
      reg [HIGH_PRODUCT_W-1:0] high_product_2_reg;

      wire [LOW_W-1:0] difference_low = difference_1_reg[LOW_W-1:0];
      wire signed [HIGH_W-1:0] difference_high = difference_1_reg[FIELD_W:LOW_W];
      wire signed [6:0] fy_signed = {1'b0, fy_1_reg};
      wire [LOW_PRODUCT_W-1:0] low_product = fy_1_reg * difference_low;
      wire signed [HIGH_PRODUCT_W-1:0] high_product = fy_signed * difference_high;

      always @(posedge clk) begin
        base_2_reg         <= base_1_reg;
        low_product_2_reg  <= low_product;
        high_product_2_reg <= high_product;
      end

      // Stage 3: vertical step
      // The high part is kept modulo 2^HIGH_PRODUCT_W, and the step fits.
      reg [COLUMN_W-1:0] base_3_reg;
      reg [COLUMN_W-1:0] step_3_reg;

      wire [HIGH_PRODUCT_W-1:0] step_high = high_product_2_reg
          + {{(HIGH_PRODUCT_W - 6) {1'b0}}, low_product_2_reg[LOW_PRODUCT_W-1:LOW_W]};

      always @(posedge clk) begin
        base_3_reg <= base_2_reg;
        step_3_reg <= {step_high, low_product_2_reg[LOW_W-1:0]};
      end

      // Stage 4: column value
      reg [COLUMN_W-1:0] column_4_reg;

      always @(posedge clk) begin
        column_4_reg <= base_3_reg + step_3_reg;
      end

      assign column_value[COLUMN_LSB+:COLUMN_W] = column_4_reg;
    end
  endgenerate

  // CELLS
  // Every column after the first of a line closes a cell with the one before.
  reg  [COLUMN_SET_W-1:0] left_column_reg;
  reg                     left_poison_reg;

  wire                    cell_push = column_valid_4_reg && column_closes_4_reg;

  always @(posedge clk) begin
    if (column_valid_4_reg) begin
      left_column_reg <= column_value;
      left_poison_reg <= column_poison_4_reg;
    end
  end

  // CELL FIFO
  // Cleared by flush through its reset.
  // Its s_ready and level are read only by the bound checker, because the
  // walker reserves every entry before the reads that fill it.
  wire cell_fifo_rst_n = rst_n && !flush;
  wire [CELL_W:0] cell_fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cell_fifo_ready;
  wire [CELL_LEVEL_W-1:0] cell_fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  atw_fifo #(
      .WIDTH(CELL_W + 1),
      .DEPTH(CELL_DEPTH)
  ) u_cell_fifo (
      .clk    (clk),
      .rst_n  (cell_fifo_rst_n),
      .s_valid(cell_push),
      .s_ready(cell_fifo_ready),
      .s_data ({left_poison_reg || column_poison_4_reg, column_value, left_column_reg}),
      .m_valid(m_cell_valid),
      .m_ready(m_cell_ready),
      .m_data (cell_fifo_data),
      .level  (cell_fifo_level)
  );

  assign m_cell_data = cell_fifo_data[CELL_W-1:0];
  assign m_cell_poison = cell_fifo_data[CELL_W];

  // IDLE
  assign rows_idle = !req_valid_reg && (outstanding_reg == {OUTSTANDING_W{1'b0}})
      && (stage_count_reg == {(STAGE_POINTER_W + 1) {1'b0}}) && !walk_active_reg
      && (tag_valid_reg == 2'b00) && !column_valid_1_reg && !column_valid_2_reg
      && !column_valid_3_reg && !column_valid_4_reg && !m_cell_valid
      && (cell_reserved_reg == {CELL_LEVEL_W{1'b0}});

endmodule
